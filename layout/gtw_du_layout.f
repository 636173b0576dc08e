rtl/gtw_pkg.sv
rtl/gtw_du_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_fifo.sv
rtl/gtw_port_rx.sv
rtl/gtw_lane_classifier.sv
rtl/gtw_lane_queues.sv
rtl/gtw_bank_xbar.sv
rtl/gtw_wm_tracker.sv
rtl/gtw_window_ctrl.sv
rtl/gtw_du_lc_table_pkg.sv
rtl/gtw_du_user_hash.sv
rtl/gtw_du_register_bank.sv
rtl/gtw_du_divider.sv
rtl/gtw_du_estimator.sv
rtl/gtw_du_regs.sv
rtl/gtw_du_top.sv
layout/gtw_du_layout_top.sv

rtl/gtw_pkg.sv
rtl/gtw_hh_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_fifo.sv
rtl/gtw_port_rx.sv
rtl/gtw_lane_classifier.sv
rtl/gtw_lane_queues.sv
rtl/gtw_bank_xbar.sv
rtl/gtw_wm_tracker.sv
rtl/gtw_window_ctrl.sv
rtl/gtw_hh_sketch_bank.sv
rtl/gtw_hh_reporter.sv
rtl/gtw_hh_regs.sv
rtl/gtw_hh_top.sv
formal/gtw_hh_formal_top.sv

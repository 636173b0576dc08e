rtl/gtw_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_fifo.sv
rtl/gtw_port_rx.sv
rtl/gtw_lane_classifier.sv
rtl/gtw_lane_queues.sv
rtl/gtw_bank_xbar.sv
rtl/gtw_counter_bank.sv
rtl/gtw_wm_tracker.sv
rtl/gtw_window_ctrl.sv
rtl/gtw_flush_scanner.sv
rtl/gtw_side_ring.sv
rtl/gtw_out_merger.sv
rtl/gtw_regs.sv
rtl/gtw_top.sv
layout/gtw_layout_top.sv

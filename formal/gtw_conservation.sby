[tasks]
prove
total
cover

[options]
prove: mode prove
prove: depth 1
total: mode prove
total: depth 1
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_counter_bank.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_flush_scanner.sv gtw_side_ring.sv gtw_out_merger.sv gtw_regs.sv gtw_top.sv gtw_formal_top.sv gtw_conservation_fv.sv --top gtw_conservation_fv --no-implicit-memories
total: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_counter_bank.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_flush_scanner.sv gtw_side_ring.sv gtw_out_merger.sv gtw_regs.sv gtw_top.sv gtw_formal_top.sv gtw_conservation_fv.sv --top gtw_conservation_fv --no-implicit-memories -G CHECK_TOTAL=1
cover: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_counter_bank.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_flush_scanner.sv gtw_side_ring.sv gtw_out_merger.sv gtw_regs.sv gtw_top.sv gtw_formal_top.sv gtw_conservation_fv.sv --top gtw_conservation_fv --no-implicit-memories -G CHECK_TOTAL=1
prep -top gtw_conservation_fv

[files]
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
formal/gtw_formal_top.sv
formal/gtw_conservation_fv.sv

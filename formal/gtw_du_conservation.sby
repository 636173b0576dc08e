[tasks]
prove
marks
sums
total
windows
cover

[options]
prove: mode prove
prove: depth 1
marks: mode prove
marks: depth 1
sums: mode prove
sums: depth 1
total: mode prove
total: depth 1
windows: mode prove
windows: depth 1
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=0
marks: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=1
sums: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=2
total: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=3
windows: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=4
cover: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_conservation_fv.sv --top gtw_du_conservation_fv --no-implicit-memories -G PROVE=3
prep -top gtw_du_conservation_fv

[files]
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
formal/gtw_du_formal_top.sv
formal/gtw_du_conservation_fv.sv

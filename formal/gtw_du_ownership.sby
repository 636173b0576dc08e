[tasks]
prove
cover
top
cover_top

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30
top: mode prove
top: depth 1
cover_top: mode cover
cover_top: depth 38
cover_top: vcd off
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
top: smtbmc bitwuzla
cover_top: smtbmc yices

[script]
prove: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_du_register_bank.sv gtw_du_ownership_fv.sv --top gtw_du_ownership_fv --no-implicit-memories
cover: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_du_register_bank.sv gtw_du_ownership_fv.sv --top gtw_du_ownership_fv --no-implicit-memories
prove: prep -top gtw_du_ownership_fv
cover: prep -top gtw_du_ownership_fv
top: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_ownership_top_fv.sv --top gtw_du_ownership_top_fv --no-implicit-memories
cover_top: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_port_rx.sv gtw_lane_classifier.sv gtw_lane_queues.sv gtw_bank_xbar.sv gtw_wm_tracker.sv gtw_window_ctrl.sv gtw_du_lc_table_pkg.sv gtw_du_user_hash.sv gtw_du_register_bank.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_regs.sv gtw_du_top.sv gtw_du_formal_top.sv gtw_du_ownership_top_fv.sv --top gtw_du_ownership_top_fv --no-implicit-memories
top: prep -top gtw_du_ownership_top_fv
cover_top: prep -top gtw_du_ownership_top_fv
# The covers need no assertions, which only slow the search
cover: chformal -assert -remove
cover_top: chformal -assert -remove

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
formal/gtw_du_ownership_fv.sv
formal/gtw_du_ownership_top_fv.sv

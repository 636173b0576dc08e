[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 70
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_fifo.sv gtw_du_divider.sv gtw_du_estimator.sv gtw_du_walk_fv.sv --top gtw_du_walk_fv --no-implicit-memories
prep -top gtw_du_walk_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_du_pkg.sv
rtl/gtw_du_lc_table_pkg.sv
rtl/gtw_fifo.sv
rtl/gtw_du_divider.sv
rtl/gtw_du_estimator.sv
formal/gtw_du_walk_fv.sv

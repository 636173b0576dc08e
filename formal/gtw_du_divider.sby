[tasks]
exact
ones
long
full
cover

[options]
exact: mode prove
exact: depth 1
ones: mode prove
ones: depth 1
long: mode prove
long: depth 1
full: mode prove
full: depth 1
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
exact: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_du_divider.sv gtw_du_divider_fv.sv --top gtw_du_divider_fv -G SIZE=0
ones: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_du_divider.sv gtw_du_divider_fv.sv --top gtw_du_divider_fv -G SIZE=1
long: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_du_divider.sv gtw_du_divider_fv.sv --top gtw_du_divider_fv -G SIZE=2
full: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_du_divider.sv gtw_du_divider_fv.sv --top gtw_du_divider_fv -G SIZE=3
cover: read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_du_lc_table_pkg.sv gtw_du_divider.sv gtw_du_divider_fv.sv --top gtw_du_divider_fv -G SIZE=0
prep -top gtw_du_divider_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_du_pkg.sv
rtl/gtw_du_lc_table_pkg.sv
rtl/gtw_du_divider.sv
formal/gtw_du_divider_fv.sv

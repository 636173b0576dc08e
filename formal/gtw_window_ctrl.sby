[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang gtw_pkg.sv gtw_window_ctrl.sv gtw_window_ctrl_fv.sv --top gtw_window_ctrl_fv
prep -top gtw_window_ctrl_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_window_ctrl.sv
formal/gtw_window_ctrl_fv.sv

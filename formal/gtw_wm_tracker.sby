[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang gtw_pkg.sv gtw_wm_tracker.sv gtw_wm_tracker_fv.sv --top gtw_wm_tracker_fv
prep -top gtw_wm_tracker_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_wm_tracker.sv
formal/gtw_wm_tracker_fv.sv

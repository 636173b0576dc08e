[tasks]
prove
bound
cover
cover_bound

[options]
prove: mode prove
prove: depth 1
bound: mode prove
bound: depth 1
cover: mode cover
cover: depth 60
cover: vcd off
cover_bound: mode cover
cover_bound: depth 70
cover_bound: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_hh_reporter.sv gtw_hh_reporter_fv.sv --top gtw_hh_reporter_fv
bound: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_hh_reporter.sv gtw_hh_reporter_fv.sv --top gtw_hh_reporter_fv -G CHECK_BOUND=1
cover: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_hh_reporter.sv gtw_hh_reporter_fv.sv --top gtw_hh_reporter_fv
cover_bound: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_hh_reporter.sv gtw_hh_reporter_fv.sv --top gtw_hh_reporter_fv -G CHECK_BOUND=1
prep -top gtw_hh_reporter_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_hh_pkg.sv
rtl/gtw_hh_reporter.sv
formal/gtw_hh_reporter_fv.sv

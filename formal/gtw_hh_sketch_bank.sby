[tasks]
prove
clears
cover
cover_clears

[options]
prove: mode prove
prove: depth 1
clears: mode prove
clears: depth 1
cover: mode cover
cover: depth 20
cover_clears: mode cover
cover_clears: depth 20
timeout 600

[engines]
prove: smtbmc bitwuzla
clears: smtbmc bitwuzla
cover: smtbmc yices
cover_clears: smtbmc yices

[script]
prove: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_ram_1r1w.sv gtw_hh_sketch_bank.sv gtw_hh_sketch_bank_fv.sv --top gtw_hh_sketch_bank_fv --no-implicit-memories
cover: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_ram_1r1w.sv gtw_hh_sketch_bank.sv gtw_hh_sketch_bank_fv.sv --top gtw_hh_sketch_bank_fv --no-implicit-memories
clears: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_ram_1r1w.sv gtw_hh_sketch_bank.sv gtw_hh_sketch_bank_fv.sv --top gtw_hh_sketch_bank_fv --no-implicit-memories -G REPORT_CLEARS=1
cover_clears: read_slang gtw_pkg.sv gtw_hh_pkg.sv gtw_ram_1r1w.sv gtw_hh_sketch_bank.sv gtw_hh_sketch_bank_fv.sv --top gtw_hh_sketch_bank_fv --no-implicit-memories -G REPORT_CLEARS=1
prep -top gtw_hh_sketch_bank_fv
# The covers need no assertions, which only slow the search
cover: chformal -assert -remove
cover_clears: chformal -assert -remove

[files]
rtl/gtw_pkg.sv
rtl/gtw_hh_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_hh_sketch_bank.sv
formal/gtw_hh_sketch_bank_fv.sv

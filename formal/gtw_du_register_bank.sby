[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang gtw_pkg.sv gtw_du_pkg.sv gtw_ram_1r1w.sv gtw_du_register_bank.sv gtw_du_register_bank_fv.sv --top gtw_du_register_bank_fv --no-implicit-memories
prep -top gtw_du_register_bank_fv
# The covers need no assertions, which only slow the search
cover: chformal -assert -remove

[files]
rtl/gtw_pkg.sv
rtl/gtw_du_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_du_register_bank.sv
formal/gtw_du_register_bank_fv.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_counter_bank.sv gtw_counter_bank_fv.sv --top gtw_counter_bank_fv --no-implicit-memories
prep -top gtw_counter_bank_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_counter_bank.sv
formal/gtw_counter_bank_fv.sv

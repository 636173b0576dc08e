[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories
prep -top gtw_side_ring_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_fifo.sv
rtl/gtw_side_ring.sv
formal/gtw_side_ring_fv.sv

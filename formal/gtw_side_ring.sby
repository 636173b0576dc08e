[tasks]
prove
stages
ring
output
step
ghost
busy
cover

[options]
prove: mode prove
prove: depth 1
stages: mode prove
stages: depth 1
ring: mode prove
ring: depth 1
output: mode prove
output: depth 1
step: mode prove
step: depth 1
ghost: mode prove
ghost: depth 1
busy: mode prove
busy: depth 1
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=5
stages: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=0
ring: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=1
output: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=2
step: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=3
ghost: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=4
busy: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories -G PROVE=6
cover: read_slang gtw_pkg.sv gtw_ram_1r1w.sv gtw_fifo.sv gtw_side_ring.sv gtw_side_ring_fv.sv --top gtw_side_ring_fv --no-implicit-memories
# The one-cycle step holds whatever the unit moves, so its moves are cut free
step: proc
step: cutpoint w:offered_late_now w:offered_spill_now w:dropped_late_now w:dropped_spill_now w:corrected_now w:granted_late_now w:granted_spill_now w:read_now
prep -top gtw_side_ring_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_ram_1r1w.sv
rtl/gtw_fifo.sv
rtl/gtw_side_ring.sv
formal/gtw_side_ring_fv.sv

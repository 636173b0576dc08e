[tasks]
lanes2
lanes4
cover_lanes2
cover_lanes4

[options]
lanes2: mode prove
lanes2: depth 1
lanes4: mode prove
lanes4: depth 1
cover_lanes2: mode cover
cover_lanes2: depth 8
cover_lanes4: mode cover
cover_lanes4: depth 12
timeout 600

[engines]
smtbmc yices

[script]
lanes2: read_slang gtw_pkg.sv gtw_bank_xbar.sv gtw_bank_xbar_fv.sv --top gtw_bank_xbar_fv -G NUM_LANES=2
cover_lanes2: read_slang gtw_pkg.sv gtw_bank_xbar.sv gtw_bank_xbar_fv.sv --top gtw_bank_xbar_fv -G NUM_LANES=2
lanes4: read_slang gtw_pkg.sv gtw_bank_xbar.sv gtw_bank_xbar_fv.sv --top gtw_bank_xbar_fv -G NUM_LANES=4
cover_lanes4: read_slang gtw_pkg.sv gtw_bank_xbar.sv gtw_bank_xbar_fv.sv --top gtw_bank_xbar_fv -G NUM_LANES=4
prep -top gtw_bank_xbar_fv

[files]
rtl/gtw_pkg.sv
rtl/gtw_bank_xbar.sv
formal/gtw_bank_xbar_fv.sv

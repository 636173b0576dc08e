# Equivalence of the bank and its copy with mutant H21. The RAM rows are left as black boxes, so
# their read data are the same free inputs to both, and every other cell must match.
read_slang @ROOT@/rtl/gtw_pkg.sv @ROOT@/rtl/gtw_hh_pkg.sv @ROOT@/rtl/gtw_ram_1r1w.sv @ROOT@/rtl/gtw_hh_sketch_bank.sv --top gtw_hh_sketch_bank -D SYNTHESIS --keep-hierarchy
hierarchy -top gtw_hh_sketch_bank
blackbox gtw_ram_1r1w*
proc; opt_clean; memory_map; opt_clean
rename gtw_hh_sketch_bank gold
design -stash gold
read_slang @ROOT@/rtl/gtw_pkg.sv @ROOT@/rtl/gtw_hh_pkg.sv @ROOT@/rtl/gtw_ram_1r1w.sv @MUTANT@ --top gtw_hh_sketch_bank -D SYNTHESIS --keep-hierarchy
hierarchy -top gtw_hh_sketch_bank
blackbox gtw_ram_1r1w*
proc; opt_clean; memory_map; opt_clean
rename gtw_hh_sketch_bank gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert

# Equivalence of the estimator and its copy with mutant D27, which resets the last-word tag of
# stage 2 high. The tag differs for two cycles after a reset, while every valid flag is low, so
# it is left unmatched and every other signal must match.
read_slang @ROOT@/rtl/gtw_pkg.sv @ROOT@/rtl/gtw_du_pkg.sv @ROOT@/rtl/gtw_du_lc_table_pkg.sv @ROOT@/rtl/gtw_fifo.sv @ROOT@/rtl/gtw_du_divider.sv @ROOT@/rtl/gtw_du_estimator.sv --top gtw_du_estimator -D SYNTHESIS
hierarchy -top gtw_du_estimator
proc; flatten; opt_clean; memory_map; opt_clean
rename gtw_du_estimator gold
design -stash gold
read_slang @ROOT@/rtl/gtw_pkg.sv @ROOT@/rtl/gtw_du_pkg.sv @ROOT@/rtl/gtw_du_lc_table_pkg.sv @ROOT@/rtl/gtw_fifo.sv @ROOT@/rtl/gtw_du_divider.sv @MUTANT@ --top gtw_du_estimator -D SYNTHESIS
hierarchy -top gtw_du_estimator
proc; flatten; opt_clean; memory_map; opt_clean
rename gtw_du_estimator gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
write_file unmatched.txt << EOT
last2_r
last3_r
EOT
equiv_make -blacklist unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 4
equiv_status -assert

# Equivalence of the estimator and its copy with mutant D17, which resets the first-word tag of
# stage 1 high. The tag and the sums it selects differ for three cycles after a reset, while
# every valid flag is low, so they are left unmatched and every other signal must match.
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
first1_r
first2_r
first3_r
z_sum
v_sum
g_slot[0].u_divider.i_z
g_slot[0].u_divider.i_v
g_slot[1].u_divider.i_z
g_slot[1].u_divider.i_v
g_slot[2].u_divider.i_z
g_slot[2].u_divider.i_v
g_slot[3].u_divider.i_z
g_slot[3].u_divider.i_v
g_slot[4].u_divider.i_z
g_slot[4].u_divider.i_v
g_slot[5].u_divider.i_z
g_slot[5].u_divider.i_v
g_slot[6].u_divider.i_z
g_slot[6].u_divider.i_v
g_slot[7].u_divider.i_z
g_slot[7].u_divider.i_v
g_slot[8].u_divider.i_z
g_slot[8].u_divider.i_v
EOT
equiv_make -blacklist unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 4
equiv_status -assert

# Synthesis script for gatesyn

# Read one setting from the environment
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth: $name is not set"
  }
  return $::env($name)
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc_file [setting SYNTH_SDC]
set out_dir [setting SYNTH_OUT_DIR]
set platform_dir [setting SYNTH_PLATFORM_DIR]

# Read libraries, the macro last because the first sets the units
puts "synth: reading libraries"
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use [setting SYNTH_DONT_USE]
read_lef [setting SYNTH_LEFS]
flow_source $platform_dir/setRC.tcl

# Collect sources from the file list
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_channel

puts "synth: reading [llength $sources] sources for $top"
set rtl_options [list -top $top]
foreach define [setting SYNTH_DEFINES] {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $sources

# Refuse flop arrays above the macro threshold, which the wrapper should have mapped
set_memory_limit [setting SYNTH_FLOP_MAX_BITS]
set_reset_inputs [setting SYNTH_RESET]
set_design_rules -same_polarity
set_thread_count [setting SYNTH_THREADS]

puts "synth: constraints from $sdc_file"
read_sdc $sdc_file

# Build the netlist for 0.89 of the period, because the full-size block is not laid out and its
# wires are only estimated. The clock stays as the SDC gives it. The report adds the unused share
# back, judges slack against the whole period and requires at least 300 ps.
set_layout_estimate -figures {aim 0.89}

puts "synth: building netlist"
synthesize -effort [setting SYNTH_EFFORT]

# Write reports and netlist
puts "synth: writing reports to $out_dir"
report_results > $out_dir/results.txt
report_checks -path_count 20 -digits 1 > $out_dir/paths.txt
report_checks -path_count 100000 -format end -digits 1 > $out_dir/endpoints.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
write_netlist $out_dir/$top.v
puts "synth: done"

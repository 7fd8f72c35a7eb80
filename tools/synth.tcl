# SETTINGS FROM MAKE
set top $env(SYN_TOP)
set file_list $env(SYN_FILE_LIST)
set constraints $env(SYN_SDC)
set out_dir $env(SYN_DIR)
set defines $env(SYN_DEFINES)
set libraries $env(SYN_LIBS)
set dont_use $env(SYN_DONT_USE)
set parameters {}
if {[info exists env(SYN_PARAMS)]} {
  set parameters $env(SYN_PARAMS)
}
file mkdir $out_dir

# LIBRARIES
# Cells come first, because the first file sets the units, and macros last.
foreach library $libraries {
  read_liberty $library
}
set_dont_use $dont_use

# SOURCES
# The file list holds +incdir+ folders and source files, one a line.
set includes {}
set sources {}
set list_channel [open $file_list r]
foreach word [split [read $list_channel]] {
  if {$word eq ""} {
    continue
  }
  if {[regexp {^\+incdir\+(.+?)\+?$} $word -> folder]} {
    lappend includes -include $folder
  } else {
    lappend sources $word
  }
}
close $list_channel

set define_options {}
foreach define $defines {
  lappend define_options -define $define
}

set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}

set_reset_inputs rst_ni
read_rtl -top $top {*}$includes {*}$define_options {*}$parameter_options {*}$sources
link_design $top
read_sdc $constraints

# BUILD
synthesize -stages $out_dir/stages

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.txt

puts "synthesis of $top"
puts "  area: [string trim [read [set area_channel [open $out_dir/area.txt r]]]]"
close $area_channel
puts "  worst setup slack: [format %.1f [worst_slack -max]] ps"
puts "  total negative setup slack: [format %.1f [total_negative_slack -max]] ps"
puts "  reports in $out_dir"

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# PARASITICS
# Timing uses the parasitics that the final step extracted from the routed
# wires. Without them there is no sign-off figure.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "signoff: no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/signoff.txt w]
proc figure { name value } {
  global report
  puts $report "$name $value"
  puts "signoff: $name $value"
}

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  figure setup_slack_ps_$corner [format %.1f [worst_slack -max -corner $corner]]
  figure hold_slack_ps_$corner [format %.1f [worst_slack -min -corner $corner]]
}

# PORT DELAYS
# Every input and output must have both a minimum and a maximum delay.
set port_check $::env(REPORTS_DIR)/signoff_port_delays.txt
check_setup -verbose -no_input_delay -no_output_delay > $port_check
set channel [open $port_check r]
set port_lines 0
foreach line [split [read $channel] "\n"] {
  if { [string trim $line] ne "" } {
    incr port_lines
  }
}
close $channel
figure port_delay_warnings $port_lines

# ROUTING
# A signal net with two or more pins needs wires.
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
figure nets_routed $routed
figure nets_unrouted $unrouted

# INSTANCES
set macros 0
set physical 0
set logic 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]] } {
    incr physical
  } else {
    incr logic
  }
}
figure cells_placed $logic
figure macros_placed $macros

set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
figure die_area_um2 [format %.0f [expr { double([$die dx]) * [$die dy] / ($microns * $microns) }]]
close $report

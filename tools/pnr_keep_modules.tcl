set_opt_config -keep_module_ports 1

# UNREAD MODULE OUTPUTS
# A kept module may drive an output that its parent never reads. The floorplan
# step would remove that logic as dead and leave the port undriven, so the
# module no longer matches its RTL. The cells at the end of such logic are
# marked dont_touch, which keeps them and the logic behind them.
set unread_drivers {}
foreach inst [[ord::get_db_block] getInsts] {
  set outputs 0
  set read 0
  foreach iterm [$inst getITerms] {
    if { [$iterm getIoType] ne "OUTPUT" || [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    incr outputs
    set net [$iterm getNet]
    if { $net ne "NULL" && ([llength [$net getITerms]] > 1 || [llength [$net getBTerms]] > 0) } {
      set read 1
    }
  }
  if { $outputs > 0 && !$read } {
    lappend unread_drivers [$inst getName]
  }
}
if { [llength $unread_drivers] > 0 } {
  set_dont_touch [get_cells $unread_drivers]
}
puts "pnr_keep_modules: [llength $unread_drivers] cells at unread module outputs kept"

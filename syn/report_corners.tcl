# Routed-layout figures per corner, written to REPORTS_DIR/corners.txt
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set fh [open $::env(REPORTS_DIR)/corners.txt w]

# Worst slack by corner
foreach corner $::env(CORNERS) {
  puts $fh "setup_$corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $fh "hold_$corner [format %.2f [worst_slack -min -corner $corner]]"
}

# Signal nets with two or more pins and no wire
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $fh "unrouted_nets $open_nets"
close $fh

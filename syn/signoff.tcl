# ============================================================================
# signoff.tcl : routed layout checks at both corners
# ============================================================================
# Run from the layout's results folder with the flow's variables in the
# environment. Prints one line per check and exits 1 on any miss.

set results $::env(RESULTS_DIR)

# ============================================================================
# Design
# ============================================================================
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach file $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $file
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ============================================================================
# Checks
# ============================================================================
set failed 0

proc check {name value pass} {
  global failed
  puts [format "signoff %-24s %12s %s" $name $value [expr {$pass ? "pass" : "FAIL"}]]
  if {!$pass} {
    set failed 1
  }
}

foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  check "setup slack $corner (ps)" [format %.1f $setup] [expr {$setup >= 0}]
  check "hold slack $corner (ps)" [format %.1f $hold] [expr {$hold >= 0}]
}

# every signal net with two or more pins carries wires
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
check "unrouted nets" $unrouted [expr {$unrouted == 0}]

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  check "router DRC report" missing 0
} else {
  set handle [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  check "router DRC violations" $violations [expr {$violations == 0}]
}

# ============================================================================
# Worst ends
# ============================================================================
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end
}
report_checks -path_delay max -corner [lindex $::env(CORNERS) 0] -fields {fanout}

exit $failed

# Routed layout checks, run by the router in the flow's environment
# Writes one figure a line to LAYOUT_CHECK_FILE, for the pass rule of make pnr.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(LAYOUT_CHECK_FILE) w]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
puts $out "wiring_faults [check_wiring]"

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    with_output_to_variable text {
      report_checks -path_delay $delay -scenes $corner -format slack_only -digits 1
    }

    # Take the worst group, or leave the figure unparsed if no group was reported
    set slack unparsed
    foreach line [split $text "\n"] {
      if {[regexp {^\S+\s+(-?[0-9]+\.[0-9]+)$} [string trim $line] -> group_slack]} {
        if {$slack eq "unparsed" || $group_slack < $slack} {
          set slack $group_slack
        }
      }
    }
    puts $out "${kind}_$corner $slack"
  }
}
close $out

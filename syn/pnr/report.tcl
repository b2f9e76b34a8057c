# LAYOUT SUMMARY
# Writes one line to summary.tsv: signal nets left without wires, then the
# worst setup and hold slack in ns at each corner, on the extracted parasitics.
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

set fields [list $unrouted]
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  foreach path {max min} {
    set slack [sta::worst_slack_scene $scene $path]
    if {abs($slack) > 1e-6} {
      # No constrained path
      lappend fields none
    } else {
      lappend fields [format %.3f [expr {$slack * 1e9}]]
    }
  }
}

set summary [open $::env(REPORTS_DIR)/summary.tsv w]
puts $summary [join $fields \t]
close $summary

# PIN EDGES CLEAR OF MACROS
# The macro placer puts macros against the core edge, and the channel left
# between such a macro and the die edge holds too few tracks for a row of
# pins, so global routing overflows there. Pins are kept off every stretch
# of die edge that a macro lies along.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set reach [expr {100 * $dbu}]
set halo [expr {40 * $dbu}]
set excludes {}

proc svr_interval {low high dbu} {
  return [format "%.1f-%.1f" [expr {double($low) / $dbu}] [expr {double($high) / $dbu}]]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x_span [svr_interval [expr {max([$box xMin] - $halo, [$die xMin])}] \
    [expr {min([$box xMax] + $halo, [$die xMax])}] $dbu]
  set y_span [svr_interval [expr {max([$box yMin] - $halo, [$die yMin])}] \
    [expr {min([$box yMax] + $halo, [$die yMax])}] $dbu]
  if {[$box yMax] > [$die yMax] - $reach} { lappend excludes -exclude top:$x_span }
  if {[$box yMin] < [$die yMin] + $reach} { lappend excludes -exclude bottom:$x_span }
  if {[$box xMin] < [$die xMin] + $reach} { lappend excludes -exclude left:$y_span }
  if {[$box xMax] > [$die xMax] - $reach} { lappend excludes -exclude right:$y_span }
}

puts "io.tcl: pins kept off [expr {[llength $excludes] / 2}] stretches of die edge"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]

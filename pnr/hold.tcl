# =============================================================================
# hold.tcl : hold repair of wide port buses after clock tree synthesis
# =============================================================================

# Hold at a port is padded on the side that the port budgets name, and a
# bus of several thousand bits that meets a register through little logic
# needs more hold buffers than the default share that repair may insert.
# HOLD_BUFFER_CELLS, when set, names barred cells that this repair may use
if {[info exists ::env(HOLD_BUFFER_CELLS)] && $::env(HOLD_BUFFER_CELLS) ne ""} {
  unset_dont_use $::env(HOLD_BUFFER_CELLS)
}

# One repair adds at most as many buffers as the design has cells. A layout
# whose every output needs a chain of them (the compensator's stages at BC)
# sets HOLD_REPAIR_ROUNDS, and the repair runs again until hold is met or a
# round gains nothing. A layout that needs still more ends its repair with a
# warning and goes on, so that its sign-off shows the hold it misses.
proc worst_hold_slack {} {
  set worst 1e30
  foreach corner $::env(CORNERS) {
    set slack [sta::worst_slack_scene [sta::find_corner $corner] min]
    set worst [expr {min($worst, $slack * 1e12)}]
  }
  return $worst
}

set rounds [expr {[info exists ::env(HOLD_REPAIR_ROUNDS)] ? $::env(HOLD_REPAIR_ROUNDS) : 1}]
set hold_slack [worst_hold_slack]
for {set round 1} {$round <= $rounds} {incr round} {
  if {$round > 1 && $hold_slack >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
  repair_timing -hold \
    -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
    -warn_on_max_buffer_count \
    -verbose
  set previous $hold_slack
  set hold_slack [worst_hold_slack]
  puts [format "hold repair round %d: worst hold slack %.1f ps" $round $hold_slack]
  if {$hold_slack <= $previous} {
    break
  }
}
detailed_placement
check_placement -verbose

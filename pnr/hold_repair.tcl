# =============================================================================
# hold_repair.tcl : hold repair of the input paths after the clock tree
# =============================================================================

# Under the port budgets an input may change right at the clock edge, while
# the registers see the edge only after the delay of the tree, so every path
# from an input needs about that much delay of its own. The flow's repair
# stops at a fifth of the cells in buffers, which such a unit passes, so it
# is run again here with room for a delay chain on each input path. One run
# may add at most as many buffers as the design has cells, and a glue unit
# whose registers nearly all take inputs needs several for each, so it runs
# in rounds until hold is met or a round gains nothing.
proc worst_hold_slack {} {
  set worst 1e30
  foreach corner $::env(CORNERS) {
    set slack [sta::worst_slack_scene [sta::find_corner $corner] min]
    set worst [expr {min($worst, $slack * 1e12)}]
  }
  return $worst
}

set hold_slack [worst_hold_slack]
for {set round 1} {$round <= $::env(HOLD_REPAIR_ROUNDS)} {incr round} {
  if {$hold_slack >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
  if {[catch {
    repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
      -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
  } message]} {
    puts "hold repair round $round stopped: $message"
  }
  set previous $hold_slack
  set hold_slack [worst_hold_slack]
  puts [format "hold repair round %d: worst hold slack %.1f ps" $round $hold_slack]
  if {$hold_slack <= $previous} {
    break
  }
}

detailed_placement
check_placement -verbose

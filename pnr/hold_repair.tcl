# =============================================================================
# hold_repair.tcl : hold repair of the input paths after the clock tree
# =============================================================================

# Under the port budgets an input may change right at the clock edge, while
# the registers see the edge only after the delay of the tree, so every path
# from an input needs about that much delay of its own. The flow's repair
# stops at a fifth of the cells in buffers, which such a unit passes, so it
# is run again here with room for a delay chain on each input path. A glue
# unit whose registers nearly all take inputs needs several buffers for each.

# A unit that still needs more stops here with a message, and its hold
# figures at sign-off show what is left
if {[catch {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
} message]} {
  puts "hold repair stopped: $message"
}

detailed_placement
check_placement -verbose

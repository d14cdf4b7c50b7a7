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

# A layout that needs still more ends its repair with a warning and goes on,
# so that its sign-off shows the hold it misses.
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -warn_on_max_buffer_count \
  -verbose
detailed_placement
check_placement -verbose

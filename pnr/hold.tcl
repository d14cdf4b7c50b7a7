# =============================================================================
# hold.tcl : hold repair of wide input buses after clock tree synthesis
# =============================================================================

# Inputs are taken to change at the clock edge on the layout's clock pin,
# while the registers behind them are clocked later by the layout's own tree.
# Every input bit that reaches a register through little logic is therefore
# padded by about the delay of that tree, which on a wide bus takes more hold
# buffers than the default share that repair may insert.
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose
detailed_placement
check_placement -verbose

# =============================================================================
# retime.tcl : sign-off timing of a routed layout under new constraints
# =============================================================================

# The routed design, the constraints given as RETIME_SDC (copied into the
# results as 6_retime.sdc) and the parasitics extracted at the end of the
# layout. Nothing is placed, routed or repaired again.
source $::env(SCRIPTS_DIR)/load.tcl

# Routed design and extraction
foreach name {6_final.odb 6_final.spef 6_retime.sdc} {
  if {![file exists $::env(RESULTS_DIR)/$name]} {
    error "retime: no $::env(RESULTS_DIR)/$name"
  }
}
load_design 6_final.odb 6_retime.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Timing is brought up to date here, so that the library warnings of the
# first update go to the log and not into the report of port delays
report_worst_slack -max
report_worst_slack -min

# Figures and reports of the layout's own sign-off
source $::env(POST_FINAL_REPORT_TCL)

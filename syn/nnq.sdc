# =============================================================================
# nnq.sdc : timing constraints for both blocks and their units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

# ASAP7 libraries count in picoseconds and femtofarads
set clk_period              1875.0
set clk_setup_uncertainty     40.0
set clk_hold_uncertainty      10.0

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $clk_hold_uncertainty  [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The sending flop and its route take 10% to 40% of the period
set in_max_share     0.40
set in_min_share     0.10

# The receiver needs 40% of the period for its route and setup, and the data
# must hold for 5% of the period after the edge
set out_max_share    0.40
set out_min_share   -0.05

set in_max          [expr {$in_max_share  * $clk_period}]
set in_min          [expr {$in_min_share  * $clk_period}]
set out_max         [expr {$out_max_share * $clk_period}]
set out_min         [expr {$out_min_share * $clk_period}]

set data_inputs     [all_inputs -no_clocks]
set data_outputs    [all_outputs]

set_input_delay  -clock clk -max $in_max  $data_inputs
set_input_delay  -clock clk -min $in_min  $data_inputs
set_output_delay -clock clk -max $out_max $data_outputs
set_output_delay -clock clk -min $out_min $data_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load         4.0 $data_outputs

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# At either top level, rst_n only reaches the clear pins of the reset
# synchronizer. It is asserted at any time and its release is re-timed by the
# synchronizer's two flops, so no path from the port is timed. A unit built alone sees the
# synchronizer's output on rst_n, which is timed like any other input.
if {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) in {nnq_top nnq_cdc_top}} {
  set_false_path -from [get_ports rst_n]
}

# The reset tree is buffered only at placement. Before that, recovery and
# removal to the clear pins are left out, and data pins alone are timed.
set async_pins [all_registers -async_pins]
if {[info exists ::env(NNQ_RESET_UNBUFFERED)] && $::env(NNQ_RESET_UNBUFFERED)
    && [llength $async_pins]} {
  set_false_path -to $async_pins
}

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

# Every unit and slice is laid out alone under these budgets, so a path that
# crosses from one layout to the next is timed in two parts: the sender from
# its flop to its output port, the receiver from its input port to its flop.
# The parts compose when the two budgets together leave the period, less the
# setup uncertainty counted once, plus the wiring between the layouts and the
# clock skew between them:
#   out_max + in_max >= period - setup uncertainty + wire + skew
# Both budgets are set equal, which leaves each side 842.5 ps.
set border_wire            100.0
set border_skew             50.0
set border_max [expr {($clk_period - $clk_setup_uncertainty + $border_wire + $border_skew) / 2.0}]

set in_max          $border_max
set out_max         $border_max

# Hold composes the same way: the sender holds its outputs for -out_min past
# the edge plus the hold uncertainty, and the receiver takes its inputs as
# changing no earlier than in_min after it, which leaves the skew between the
# layouts covered when
#   -out_min + hold uncertainty - in_min >= skew
# A receiver clocks its flops through its own tree, so an in_min below that
# tree's latency makes it pad every input path. The padding is placed on the
# sender instead, where each net needs it once and its tree latency already
# counts toward it.
set in_min_share     0.10
set in_min          [expr {$in_min_share * $clk_period}]
set out_min         [expr {$clk_hold_uncertainty - $border_skew - $in_min}]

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
# synchronizer's two flops, so no path from the port is timed. The
# synchronizer is laid out alone and takes the same port as rst_ni.
set top_designs {nnq_top nnq_cdc_top}
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "nnq_top"}]
if {$design in $top_designs} {
  set_false_path -from [get_ports rst_n]
} elseif {$design eq "nnq_reset_sync"} {
  set_false_path -from [get_ports rst_ni]
}

# The synchronized reset leaves the synchronizer from a flop and fans out to
# every other layout through a buffer tree of the top level, far longer than
# a wire between neighbours. Its release gets a budget of its own that
# composes in the same way, with the tree in place of the wire:
#   reset_out_max + reset_in_max >= period - setup uncertainty + tree + skew
# The synchronizer keeps 735 ps from its flop to the port and every other
# layout 690 ps for its own tree to the clear pins. The synchronizer needs the
# larger share because its output must also hold for out_min at BC, and a
# chain of hold buffers is about 2.4 times slower at WC. The top glue takes
# the synchronized reset on a port named after the synchronizer's output.
set reset_tree             400.0
set reset_out_max         1100.0
set reset_in_max [expr {$clk_period - $clk_setup_uncertainty + $reset_tree + $border_skew - $reset_out_max}]

if {$design eq "nnq_reset_sync"} {
  set_output_delay -clock clk -max $reset_out_max [get_ports rst_no]
} elseif {$design in {nnq_top_glue nnq_cdc_top_glue}} {
  set_input_delay -clock clk -max $reset_in_max [get_ports -quiet *_rst_no_*]
} elseif {$design ni $top_designs} {
  set_input_delay -clock clk -max $reset_in_max [get_ports -quiet rst_n]
}

# The reset tree is buffered only at placement. Before that, recovery and
# removal to the clear pins are left out, and data pins alone are timed.
set async_pins [all_registers -async_pins]
if {[info exists ::env(NNQ_RESET_UNBUFFERED)] && $::env(NNQ_RESET_UNBUFFERED)
    && [llength $async_pins]} {
  set_false_path -to $async_pins
}

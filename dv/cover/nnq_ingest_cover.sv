// =============================================================================
// nnq_ingest_cover.sv : cover points of the skew set swap
// =============================================================================

module nnq_ingest_cover (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic activated,
    input logic pending,
    input logic due,
    input logic swap,
    input logic set_sel
);

  // A computation abandoned by a later activation
  logic restarted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= 1'b0;
    end else if (activated) begin
      restarted_q <= pending;
    end else if (swap) begin
      restarted_q <= 1'b0;
    end
  end

  c_swap_to_set_1 :
  cover property (@(posedge clk) disable iff (!rst_n) swap && !set_sel);
  c_swap_to_set_0 :
  cover property (@(posedge clk) disable iff (!rst_n) swap && set_sel);
  c_swap_after_restart :
  cover property (@(posedge clk) disable iff (!rst_n) swap && restarted_q);
  c_swap_in_gap :
  cover property (@(posedge clk) disable iff (!rst_n) swap && !adc_valid);
  c_activation_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n) activated && due);

endmodule

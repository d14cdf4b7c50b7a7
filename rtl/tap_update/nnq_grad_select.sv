// =============================================================================
// nnq_grad_select.sv : gradient sample window selector
// =============================================================================

module nnq_grad_select
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned WinLen = S + NNQ_HIST_BF
) (
    input logic clk,

    input logic          [NNQ_LANES-1:0][WinLen-1:0][NNQ_BFI_W-1:0] window_i,
    input nnq_grad_pos_t                                            grad_pos_i,
    input logic                                                     phase_i,

    output logic [NNQ_LANES-1:0][G-1:0][NNQ_NUM_TAPS-1:0][NNQ_BFI_W-1:0] samples_o
);

  localparam int unsigned ShiftLen = WinLen - 1;
  localparam logic [NNQ_POS_W-1:0] PosLast = NNQ_POS_W'(P - 1);

  // ---------------------------------------------------------------------------
  // Sample phase
  // ---------------------------------------------------------------------------

  // The shifted window and the decoded position are registered here, in
  // place of the last stage of the window delay in the tap update, to take
  // the phase select off the path to the gradient slices.
  logic [NNQ_LANES-1:0][ShiftLen-1:0][NNQ_BFI_W-1:0] shifted;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NNQ_LANES; lane++) begin
      for (int i = 0; i < ShiftLen; i++) begin
        shifted[lane][i] <= phase_i ? window_i[lane][i+1] : window_i[lane][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol position
  // ---------------------------------------------------------------------------

  // Tap k of slot j takes window entry 2 pos + d + 14 - k. The position is
  // decoded to one-hot and the slot built as an AND-OR over every position,
  // which keeps every read inside the window.
  logic [G-1:0][P-1:0] pos_decode;
  logic [G-1:0][P-1:0] pos_hot;

  always_comb begin
    for (int j = 0; j < G; j++) begin
      for (int p = 0; p < P; p++) begin
        pos_decode[j][p] = (grad_pos_i[j] == NNQ_POS_W'(p)) || (p == P - 1 && grad_pos_i[j] > PosLast);
      end
    end
  end

  always_ff @(posedge clk) begin
    pos_hot <= pos_decode;
  end

  always_comb begin
    samples_o = '0;
    for (int j = 0; j < G; j++) begin
      for (int p = 0; p < P; p++) begin
        for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
          for (int lane = 0; lane < NNQ_LANES; lane++) begin
            samples_o[lane][j][k] |= {NNQ_BFI_W{pos_hot[j][p]}}
                                  & shifted[lane][2*p+NNQ_NUM_TAPS-1-k];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (G >= 1 && G <= NNQ_GRAD_MAX && G <= P)
    else $fatal(1, "GRAD_SYMS %0d out of range for %0d symbols", G, P);
    assert (2 * (P - 1) + NNQ_NUM_TAPS - 1 < ShiftLen)
    else $fatal(1, "gradient window exceeds the sample window");
  end

  always_comb begin
    for (int j = 0; j < G; j++) begin
      if (!$isunknown(grad_pos_i[j])) begin
        a_one_position : assert final ($onehot(pos_decode[j]));
      end
    end
  end
`endif

endmodule

// =============================================================================
// nnq_bf_tree.sv : product sum, rounding and saturation for one component
// =============================================================================

module nnq_bf_tree
  import nnq_pkg::*;
#(
    parameter  int unsigned TERMS     = 60,
    parameter  int unsigned TERM_W    = 18,
    parameter  int unsigned NEG_TERMS = 0,
    localparam int unsigned ROWS      = TERMS + 1,
    localparam int unsigned SUM_W     = TERM_W + $clog2(ROWS)
) (
    input  logic                                  clk,
    input  logic        [  TERMS-1:0][TERM_W-1:0] terms_i,
    output logic signed [NNQ_Y_W-1:0]             y_o
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------

  localparam int unsigned SHIFTED_W = SUM_W - NNQ_Y_SHIFT;

  // Rounding bias, plus the +1 of every term that arrives inverted
  localparam logic [SUM_W-1:0] BIAS = SUM_W'((1 << (NNQ_Y_SHIFT - 1)) + NEG_TERMS);

  localparam logic signed [SHIFTED_W-1:0] Y_MAX = SHIFTED_W'((1 << (NNQ_Y_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] Y_MIN = -SHIFTED_W'(1 << (NNQ_Y_W - 1));

  // ---------------------------------------------------------------------------
  // Stage 1: compress to sum and carry
  // ---------------------------------------------------------------------------

  // Nine 3:2 levels take the 61 rows to two
  logic [ROWS-1:0][SUM_W-1:0] rows;
  logic [     1:0][SUM_W-1:0] pair;
  logic [     1:0][SUM_W-1:0] pair_q;

  always_comb begin
    rows[0] = BIAS;
    for (int t = 0; t < TERMS; t++) begin
      rows[t+1] = SUM_W'($signed(terms_i[t]));
    end
  end

  nnq_bf_csa #(
      .ROWS_IN (ROWS),
      .ROWS_OUT(2),
      .WIDTH   (SUM_W)
  ) u_csa (
      .rows_i(rows),
      .rows_o(pair)
  );

  always_ff @(posedge clk) begin
    pair_q <= pair;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: carry-propagate add
  // ---------------------------------------------------------------------------

  // The bias is already in the sum, so rounding is the shift alone
  logic signed [SHIFTED_W-1:0] shifted_q;

  always_ff @(posedge clk) begin
    shifted_q <= SHIFTED_W'((pair_q[0] + pair_q[1]) >> NNQ_Y_SHIFT);
  end

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------

  // Registered in the butterfly, outside the slice
  always_comb begin
    if (shifted_q > Y_MAX) begin
      y_o = Y_MAX[NNQ_Y_W-1:0];
    end else if (shifted_q < Y_MIN) begin
      y_o = Y_MIN[NNQ_Y_W-1:0];
    end else begin
      y_o = shifted_q[NNQ_Y_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NEG_TERMS <= TERMS)
    else $fatal(1, "more inverted terms than terms");
    assert (ROWS <= (1 << (SUM_W - TERM_W)))
    else $fatal(1, "sum width %0d cannot hold %0d rows", SUM_W, ROWS);
  end
`endif

endmodule

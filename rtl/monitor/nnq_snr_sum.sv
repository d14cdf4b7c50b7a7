// =============================================================================
// nnq_snr_sum.sv : two-stage sum of unsigned terms
// =============================================================================

module nnq_snr_sum #(
    parameter int unsigned TERMS  = 96,
    parameter int unsigned TERM_W = 8,
    parameter int unsigned SUM_W  = TERM_W + $clog2(TERMS + 1)
) (
    input  logic                         clk,
    input  logic [TERMS-1:0][TERM_W-1:0] terms_i,
    output logic [SUM_W-1:0]             sum_o
);

  // ---------------------------------------------------------------------------
  // Stage 1: compress to sum and carry
  // ---------------------------------------------------------------------------

  logic [TERMS-1:0][SUM_W-1:0] rows;
  logic [      1:0][SUM_W-1:0] pair;
  logic [      1:0][SUM_W-1:0] pair_q;

  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      rows[t] = SUM_W'(terms_i[t]);
    end
  end

  nnq_bf_csa #(
      .ROWS_IN (TERMS),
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

  always_ff @(posedge clk) begin
    sum_o <= pair_q[0] + pair_q[1];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (TERMS >= 2)
    else $fatal(1, "a sum needs at least two terms");
    assert (longint'(TERMS) * ((longint'(1) << TERM_W) - 1) < (longint'(1) << SUM_W))
    else $fatal(1, "sum width %0d cannot hold %0d terms", SUM_W, TERMS);
  end
`endif

endmodule

// =============================================================================
// nnq_bps_cost.sv : sub-block costs of a group of test phases
// =============================================================================

module nnq_bps_cost
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    parameter  int unsigned FIRST   = 0,
    parameter  int unsigned TESTS   = 16,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned B       = CFG.SUBBLOCK,
    localparam int unsigned NUM_SUB = P / B,
    localparam int unsigned SCALE_W = 8,
    localparam int unsigned COST_W  = 2 * (NNQ_Y_W + 1) + $clog2(2 * B),
    localparam int unsigned CORR_W  = NNQ_Y_W + 2 + $clog2(2 * B)
) (
    input  logic                                        clk,
    input  nnq_y_t [      P-1:0]                        y_i,
    // The scale and its triple are registered outside, one clock behind y_i
    input  logic   [SCALE_W-1:0]                        scale_i,
    input  logic   [SCALE_W+1:0]                        scale3_i,
    output logic   [NUM_SUB-1:0][TESTS-1:0][COST_W-1:0] cost_o,
    output logic   [NUM_SUB-1:0][TESTS-1:0][CORR_W-1:0] corr_re_o,
    output logic   [NUM_SUB-1:0][TESTS-1:0][CORR_W-1:0] corr_im_o
);

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------

  localparam int unsigned AllTests = 16;

  // Rotation table entries C and S at index (i - 8) * 16 mod 1024
  localparam int TestCos[AllTests] = '{
      723,
      791,
      851,
      902,
      945,
      979,
      1003,
      1018,
      1023,
      1018,
      1003,
      979,
      945,
      902,
      851,
      791
  };

  localparam int TestSin[AllTests] = '{
      -723,
      -649,
      -568,
      -482,
      -391,
      -297,
      -200,
      -100,
      0,
      100,
      200,
      297,
      391,
      482,
      568,
      649
  };

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned ProdW = NNQ_Y_W + 12;
  localparam int unsigned RoundShift = 10;
  localparam int unsigned DistW = NNQ_Y_W + 1;
  localparam int unsigned Terms = 2 * B;
  localparam int unsigned SumLevels = $clog2(Terms);
  localparam int unsigned CostLat = 3 + SumLevels;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef logic signed [DistW-1:0] dist_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  // Level index -3, -1, 1 or 3 of the nearest point
  localparam int unsigned LevelW = 3;
  typedef logic signed [LevelW-1:0] level_t;

  typedef struct packed {
    level_t re;
    level_t im;
  } level_pair_t;

  typedef struct packed {
    dist_t re;
    dist_t im;
  } dist_pair_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  function automatic logic signed [NNQ_Y_W-1:0] round_sat(logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] rounded;
    rounded = (value + ProdW'(1 <<< (RoundShift - 1))) >>> RoundShift;
    if (rounded > ProdW'(YMax)) begin
      return NNQ_Y_W'(YMax);
    end else if (rounded < ProdW'(YMin)) begin
      return NNQ_Y_W'(YMin);
    end
    return NNQ_Y_W'(rounded);
  endfunction

  // 2v less the nearest of -3QS, -QS, QS, 3QS, a tie taking the larger point.
  // The result lies in -1024 .. 1022 for every scale.
  function automatic dist_t distance(logic signed [NNQ_Y_W-1:0] value, logic [SCALE_W-1:0] scale,
                                     logic [SCALE_W+1:0] scale3);
    logic signed [DistW:0] point;
    logic signed [DistW:0] point3;
    logic signed [DistW:0] result;
    point  = signed'((DistW + 1)'(scale));
    point3 = signed'((DistW + 1)'(scale3));
    result = (DistW + 1)'(value) <<< 1;
    if ((DistW + 1)'(value) >= point) begin
      result = result - point3;
    end else if (value >= 0) begin
      result = result - point;
    end else if ((DistW + 1)'(value) >= -point) begin
      result = result + point;
    end else begin
      result = result + point3;
    end
    return DistW'(result);
  endfunction

  // Index of the point that distance() subtracts, with the same compares. The
  // arms assign rather than return, so that coverage counts them.
  function automatic level_t level(logic signed [NNQ_Y_W-1:0] value, logic [SCALE_W-1:0] scale);
    logic signed [DistW:0] point;
    level_t                result;
    point = signed'((DistW + 1)'(scale));
    if ((DistW + 1)'(value) >= point) begin
      result = level_t'(3);
    end else if (value >= 0) begin
      result = level_t'(1);
    end else if ((DistW + 1)'(value) >= -point) begin
      result = level_t'(-1);
    end else begin
      result = level_t'(-3);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Rotation by the test phases
  // ---------------------------------------------------------------------------

  nnq_y_t [P-1:0][TESTS-1:0] turned_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      for (int i = 0; i < TESTS; i++) begin
        turned_q[n][i].re <= round_sat(
            ProdW'(y_i[n].re) * ProdW'(TestCos[FIRST+i])
            + ProdW'(y_i[n].im) * ProdW'(TestSin[FIRST+i])
        );
        turned_q[n][i].im <= round_sat(
            ProdW'(y_i[n].im) * ProdW'(TestCos[FIRST+i])
            - ProdW'(y_i[n].re) * ProdW'(TestSin[FIRST+i])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Distances
  // ---------------------------------------------------------------------------

  dist_pair_t  [P-1:0][TESTS-1:0] dist_q;
  level_pair_t [P-1:0][TESTS-1:0] level_q;
  nnq_y_t      [P-1:0][TESTS-1:0] held_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      for (int i = 0; i < TESTS; i++) begin
        dist_q[n][i].re  <= distance(turned_q[n][i].re, scale_i, scale3_i);
        dist_q[n][i].im  <= distance(turned_q[n][i].im, scale_i, scale3_i);
        level_q[n][i].re <= level(turned_q[n][i].re, scale_i);
        level_q[n][i].im <= level(turned_q[n][i].im, scale_i);
        held_q[n][i]     <= turned_q[n][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-block costs and decision correlations
  // ---------------------------------------------------------------------------

  // Level 0 holds the squared distances of both components of each symbol,
  // level l the sums of 2^l of them, per sub-block and test phase. The
  // correlation trees hold u times the conjugate of its level in the same
  // order, ur lr and ui li for the real part, ui lr and -ur li for the
  // imaginary part.
  cost_t sum_q    [SumLevels+1][NUM_SUB][TESTS][Terms];
  corr_t corr_re_q[SumLevels+1][NUM_SUB][TESTS][Terms];
  corr_t corr_im_q[SumLevels+1][NUM_SUB][TESTS][Terms];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int i = 0; i < TESTS; i++) begin
        for (int j = 0; j < B; j++) begin
          sum_q[0][s][i][2*j] <= COST_W'(dist_q[s*B+j][i].re * dist_q[s*B+j][i].re);
          sum_q[0][s][i][2*j+1] <= COST_W'(dist_q[s*B+j][i].im * dist_q[s*B+j][i].im);
          corr_re_q[0][s][i][2*j] <= CORR_W'(held_q[s*B+j][i].re * level_q[s*B+j][i].re);
          corr_re_q[0][s][i][2*j+1] <= CORR_W'(held_q[s*B+j][i].im * level_q[s*B+j][i].im);
          corr_im_q[0][s][i][2*j] <= CORR_W'(held_q[s*B+j][i].im * level_q[s*B+j][i].re);
          corr_im_q[0][s][i][2*j+1] <= CORR_W'(held_q[s*B+j][i].re * level_t'(-level_q[s*B+j][i].im));
        end
      end
    end

    for (int l = 1; l <= SumLevels; l++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        for (int i = 0; i < TESTS; i++) begin
          for (int j = 0; j < (Terms >> l); j++) begin
            sum_q[l][s][i][j]     <= sum_q[l-1][s][i][2*j] + sum_q[l-1][s][i][2*j+1];
            corr_re_q[l][s][i][j] <= corr_re_q[l-1][s][i][2*j] + corr_re_q[l-1][s][i][2*j+1];
            corr_im_q[l][s][i][j] <= corr_im_q[l-1][s][i][2*j] + corr_im_q[l-1][s][i][2*j+1];
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int i = 0; i < TESTS; i++) begin
        cost_o[s][i]    = sum_q[SumLevels][s][i][0];
        corr_re_o[s][i] = corr_re_q[SumLevels][s][i][0];
        corr_im_o[s][i] = corr_im_q[SumLevels][s][i][0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (P % B == 0 && Terms == 2 ** SumLevels)
    else $fatal(1, "sub-block length %0d must be a power of two dividing %0d", B, P);
    assert (TESTS > 0 && FIRST + TESTS <= AllTests)
    else $fatal(1, "test phases %0d to %0d lie outside the %0d of the search",
                FIRST, FIRST + TESTS - 1, AllTests);
  end

  // Checked without a reset because the slice holds no state
  a_cost_known : assert property (
    @(posedge clk)
    !$isunknown(y_i) ##1 !$isunknown({scale_i, scale3_i})
    |-> ##(CostLat - 1) !$isunknown({cost_o, corr_re_o, corr_im_o})
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_phase_bps.sv : 16QAM blind phase search over a window
// =============================================================================

module nnq_phase_bps
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    parameter  int unsigned LATENCY = 20,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned NUM_SUB = P / CFG.SUBBLOCK,
    localparam int unsigned THETA_W = NNQ_PH_W - 2,
    localparam int unsigned SCALE_W = 8
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t [      P-1:0]              y_i,
    input  logic                              valid_i,
    input  logic                              first_i,
    input  logic                              restart_i,
    input  logic   [SCALE_W-1:0]              scale_i,
    output logic   [NUM_SUB-1:0][THETA_W-1:0] theta_o
);

  localparam int unsigned B = CFG.SUBBLOCK;

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------

  localparam int unsigned Tests = 16;
  localparam int unsigned IndexW = $clog2(Tests);
  localparam int unsigned IndexLsb = THETA_W - IndexW;

  // Rotation table entries C and S at index (i - 8) * 16 mod 1024
  localparam int TestCos[Tests] = '{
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

  localparam int TestSin[Tests] = '{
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
  localparam int unsigned SquareW = 2 * DistW;
  localparam int unsigned Terms = 2 * B;
  localparam int unsigned CostW = SquareW + $clog2(Terms);
  localparam int unsigned SumLevels = $clog2(Terms);
  localparam int unsigned MinLevels = IndexW;

  // Window of 16 symbols: the sub-block and the Span - 1 before it
  localparam int unsigned WindowSyms = 16;
  localparam int unsigned Span = WindowSyms / B;
  localparam int unsigned Held = Span - 1;
  localparam int unsigned SeqLen = Held + NUM_SUB;
  localparam int unsigned WinLevels = $clog2(Span);
  localparam int unsigned WinW = CostW + WinLevels;

  // The sums are padded to the depth of an 8-symbol sub-block, so the
  // history is read and written in one cycle for every sub-block length
  localparam int unsigned MaxSumLevels = 4;
  localparam int unsigned SumPad = MaxSumLevels - SumLevels;
  localparam int unsigned HistoryStage = 3 + MaxSumLevels;
  localparam int unsigned CoreLat = HistoryStage + 1 + WinLevels + MinLevels;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef logic signed [DistW-1:0] dist_t;
  typedef logic [CostW-1:0] cost_t;
  typedef logic [WinW-1:0] win_t;
  typedef logic [IndexW-1:0] index_t;
  typedef cost_t [Tests-1:0] phase_cost_t;
  typedef phase_cost_t [NUM_SUB-1:0] beat_cost_t;

  typedef struct packed {
    dist_t re;
    dist_t im;
  } dist_pair_t;

  typedef struct packed {
    win_t   cost;
    index_t index;
  } best_t;

  typedef logic [NUM_SUB-1:0][THETA_W-1:0] theta_t;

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

  // ---------------------------------------------------------------------------
  // Rotation by the test phases
  // ---------------------------------------------------------------------------

  nnq_y_t [      P-1:0][Tests-1:0] turned_q;
  logic   [SCALE_W-1:0]            scale_q;
  logic   [SCALE_W+1:0]            scale3_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      for (int i = 0; i < Tests; i++) begin
        turned_q[n][i].re <= round_sat(
            ProdW'(y_i[n].re) * ProdW'(TestCos[i]) + ProdW'(y_i[n].im) * ProdW'(TestSin[i])
        );
        turned_q[n][i].im <= round_sat(
            ProdW'(y_i[n].im) * ProdW'(TestCos[i]) - ProdW'(y_i[n].re) * ProdW'(TestSin[i])
        );
      end
    end
    scale_q  <= scale_i;
    scale3_q <= (SCALE_W + 2)'(scale_i) + ((SCALE_W + 2)'(scale_i) << 1);
  end

  // ---------------------------------------------------------------------------
  // Distances
  // ---------------------------------------------------------------------------

  dist_pair_t [P-1:0][Tests-1:0] dist_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      for (int i = 0; i < Tests; i++) begin
        dist_q[n][i].re <= distance(turned_q[n][i].re, scale_q, scale3_q);
        dist_q[n][i].im <= distance(turned_q[n][i].im, scale_q, scale3_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-block costs
  // ---------------------------------------------------------------------------

  // Level 0 holds the squared distances of both components of each symbol,
  // level l the sums of 2^l of them, per sub-block and test phase
  cost_t sum_q[SumLevels+1][NUM_SUB][Tests][Terms];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int i = 0; i < Tests; i++) begin
        for (int j = 0; j < B; j++) begin
          sum_q[0][s][i][2*j]   <= CostW'(dist_q[s*B+j][i].re * dist_q[s*B+j][i].re);
          sum_q[0][s][i][2*j+1] <= CostW'(dist_q[s*B+j][i].im * dist_q[s*B+j][i].im);
        end
      end
    end

    for (int l = 1; l <= SumLevels; l++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        for (int i = 0; i < Tests; i++) begin
          for (int j = 0; j < (Terms >> l); j++) begin
            sum_q[l][s][i][j] <= sum_q[l-1][s][i][2*j] + sum_q[l-1][s][i][2*j+1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat control
  // ---------------------------------------------------------------------------

  logic valid_q[1:HistoryStage];
  logic first_q[1:HistoryStage];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= HistoryStage; k++) begin
        valid_q[k] <= 1'b0;
        first_q[k] <= 1'b0;
      end
    end else begin
      valid_q[1] <= valid_i;
      first_q[1] <= first_i;
      for (int k = 2; k <= HistoryStage; k++) begin
        valid_q[k] <= valid_q[k-1];
        first_q[k] <= first_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Search history
  // ---------------------------------------------------------------------------

  beat_cost_t beat_cost;
  beat_cost_t beat_cost_late;

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int i = 0; i < Tests; i++) begin
        beat_cost[s][i] = sum_q[SumLevels][s][i][0];
      end
    end
  end

  nnq_carrier_delay #(
      .data_t(beat_cost_t),
      .DEPTH (SumPad)
  ) u_sum_pad (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(beat_cost),
      .data_o(beat_cost_late)
  );

  // The sequence is the Held sub-blocks before the beat, oldest first, then
  // the beat's own. The first beat after a gap reads the history as zero.
  phase_cost_t [  Held-1:0] history_q;
  phase_cost_t [SeqLen-1:0] seq_d;
  phase_cost_t [SeqLen-1:0] seq_q;

  always_comb begin
    for (int j = 0; j < Held; j++) begin
      seq_d[j] = first_q[HistoryStage] ? '0 : history_q[j];
    end
    for (int s = 0; s < NUM_SUB; s++) begin
      seq_d[Held+s] = beat_cost_late[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (restart_i) begin
      history_q <= '0;
    end else if (valid_q[HistoryStage]) begin
      for (int j = 0; j < Held; j++) begin
        history_q[j] <= seq_d[NUM_SUB+j];
      end
    end
  end

  always_ff @(posedge clk) begin
    seq_q <= seq_d;
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------

  // Entry j of level l sums the 2^l sequence entries from j, and is zero
  // where they run past the end, so entry s of the last level is the window
  // of sub-block s
  win_t win_q[1:WinLevels][SeqLen][Tests];

  always_ff @(posedge clk) begin
    for (int j = 0; j < SeqLen; j++) begin
      for (int i = 0; i < Tests; i++) begin
        if (j + 1 < SeqLen) begin
          win_q[1][j][i] <= WinW'(seq_q[j][i]) + WinW'(seq_q[j+1][i]);
        end else begin
          win_q[1][j][i] <= '0;
        end
      end
    end

    for (int l = 2; l <= WinLevels; l++) begin
      for (int j = 0; j < SeqLen; j++) begin
        for (int i = 0; i < Tests; i++) begin
          if (j + (2 ** l) <= SeqLen) begin
            win_q[l][j][i] <= win_q[l-1][j][i] + win_q[l-1][j+(2**(l-1))][i];
          end else begin
            win_q[l][j][i] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Smallest cost
  // ---------------------------------------------------------------------------

  // Each pair keeps its left entry unless the right one is strictly smaller,
  // so a tie goes to the lower test phase
  best_t best_q[1:MinLevels][NUM_SUB][Tests/2];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int k = 0; k < Tests / 2; k++) begin
        if (win_q[WinLevels][s][2*k+1] < win_q[WinLevels][s][2*k]) begin
          best_q[1][s][k] <= '{cost: win_q[WinLevels][s][2*k+1], index: index_t'(2 * k + 1)};
        end else begin
          best_q[1][s][k] <= '{cost: win_q[WinLevels][s][2*k], index: index_t'(2 * k)};
        end
      end
    end

    for (int l = 2; l <= MinLevels; l++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        for (int k = 0; k < (Tests >> l); k++) begin
          if (best_q[l-1][s][2*k+1].cost < best_q[l-1][s][2*k].cost) begin
            best_q[l][s][k] <= best_q[l-1][s][2*k+1];
          end else begin
            best_q[l][s][k] <= best_q[l-1][s][2*k];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate
  // ---------------------------------------------------------------------------

  logic [NUM_SUB-1:0][IndexW-1:0] index_d;
  logic [NUM_SUB-1:0][IndexW-1:0] index_late;

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      index_d[s] = best_q[MinLevels][s][0].index;
    end
  end

  nnq_carrier_delay #(
      .data_t(logic [NUM_SUB-1:0][IndexW-1:0]),
      .DEPTH (LATENCY - CoreLat),
      .RESET (1'b0)
  ) u_pad (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(index_d),
      .data_o(index_late)
  );

  // Test phase (i - 8) * 1024 as a quarter angle
  for (genvar s = 0; s < NUM_SUB; s++) begin : g_theta
    assign theta_o[s] = {~index_late[s][IndexW-1], index_late[s][IndexW-2:0], IndexLsb'(0)};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (P % B == 0 && Terms == 2 ** SumLevels)
    else $fatal(1, "sub-block length %0d must be a power of two dividing %0d", B, P);
    assert (WindowSyms % B == 0 && SumLevels <= MaxSumLevels)
    else $fatal(1, "sub-block length %0d must divide the %0d-symbol window", B, WindowSyms);
    assert (LATENCY >= CoreLat)
    else $fatal(1, "search latency %0d is below its core latency %0d", LATENCY, CoreLat);
  end

  a_history_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_q[HistoryStage] && !restart_i |=> $stable(history_q)
  );

  a_history_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> history_q == '0
  );

  a_first_is_valid : assert property (
    @(posedge clk) disable iff (!rst_n)
    first_q[HistoryStage] |-> valid_q[HistoryStage]
  );

  a_theta_known : assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown({y_i, scale_i}) |-> ##LATENCY !$isunknown(theta_o)
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_bps_search.sv : window sums and smallest cost of the phase search
// =============================================================================

module nnq_bps_search
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    parameter  int unsigned LATENCY = 20,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned B       = CFG.SUBBLOCK,
    localparam int unsigned NUM_SUB = P / B,
    localparam int unsigned THETA_W = NNQ_PH_W - 2,
    localparam int unsigned TESTS   = 16,
    localparam int unsigned COST_W  = 2 * (NNQ_Y_W + 1) + $clog2(2 * B),
    localparam int unsigned CORR_W  = NNQ_Y_W + 2 + $clog2(2 * B)
) (
    input  logic                                        clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        valid_i,
    input  logic                                        first_i,
    input  logic                                        restart_i,
    input  logic [NUM_SUB-1:0][  TESTS-1:0][COST_W-1:0] cost_i,
    input  logic [NUM_SUB-1:0][  TESTS-1:0][CORR_W-1:0] corr_re_i,
    input  logic [NUM_SUB-1:0][  TESTS-1:0][CORR_W-1:0] corr_im_i,
    output logic [NUM_SUB-1:0][THETA_W-1:0]             theta_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned IndexW = $clog2(TESTS);
  localparam int unsigned IndexLsb = THETA_W - IndexW;
  localparam int unsigned SumLevels = $clog2(2 * B);
  localparam int unsigned MinLevels = IndexW;

  // Window of the sub-block and the Span - 1 before it
  localparam int unsigned WindowSyms = 16;
  localparam int unsigned Span = WindowSyms / B;
  localparam int unsigned Held = Span - 1;
  localparam int unsigned SeqLen = Held + NUM_SUB;
  localparam int unsigned WinLevels = $clog2(Span);
  localparam int unsigned WinW = COST_W + WinLevels;
  localparam int unsigned WinCorrW = CORR_W + WinLevels;

  // The costs arrive 3 + SumLevels clocks after their beat and are padded
  // to the depth of an 8-symbol sub-block, so the history is read and
  // written in one cycle for every sub-block length
  localparam int unsigned MaxSumLevels = 4;
  localparam int unsigned SumPad = MaxSumLevels - SumLevels;
  localparam int unsigned HistoryStage = 3 + MaxSumLevels;
  localparam int unsigned RefineLat = 6;
  localparam int unsigned CoreLat = HistoryStage + 1 + WinLevels + MinLevels + RefineLat;

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [WinW-1:0] win_t;
  typedef logic signed [WinCorrW-1:0] win_corr_t;
  typedef logic [IndexW-1:0] index_t;

  // Cost and decision correlation of one sub-block and test phase
  typedef struct packed {
    cost_t                    cost;
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } entry_t;

  typedef entry_t [TESTS-1:0] phase_cost_t;
  typedef phase_cost_t [NUM_SUB-1:0] beat_cost_t;

  typedef struct packed {
    win_t      cost;
    win_corr_t re;
    win_corr_t im;
  } win_entry_t;

  typedef struct packed {
    win_t      cost;
    index_t    index;
    win_corr_t re;
    win_corr_t im;
  } best_t;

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
      for (int i = 0; i < TESTS; i++) begin
        beat_cost[s][i] = '{cost: cost_i[s][i], re: corr_re_i[s][i], im: corr_im_i[s][i]};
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
  win_entry_t win_q[1:WinLevels][SeqLen][TESTS];

  function automatic win_entry_t widen(entry_t entry);
    return '{cost: WinW'(entry.cost), re: WinCorrW'(entry.re), im: WinCorrW'(entry.im)};
  endfunction

  function automatic win_entry_t add_entries(win_entry_t a, win_entry_t b);
    return '{cost: a.cost + b.cost, re: a.re + b.re, im: a.im + b.im};
  endfunction

  always_ff @(posedge clk) begin
    for (int j = 0; j < SeqLen; j++) begin
      for (int i = 0; i < TESTS; i++) begin
        if (j + 1 < SeqLen) begin
          win_q[1][j][i] <= add_entries(widen(seq_q[j][i]), widen(seq_q[j+1][i]));
        end else begin
          win_q[1][j][i] <= '0;
        end
      end
    end

    for (int l = 2; l <= WinLevels; l++) begin
      for (int j = 0; j < SeqLen; j++) begin
        for (int i = 0; i < TESTS; i++) begin
          if (j + (2 ** l) <= SeqLen) begin
            win_q[l][j][i] <= add_entries(win_q[l-1][j][i], win_q[l-1][j+(2**(l-1))][i]);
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
  best_t best_q[1:MinLevels][NUM_SUB][TESTS/2];

  function automatic best_t as_best(win_entry_t entry, index_t index);
    return '{cost: entry.cost, index: index, re: entry.re, im: entry.im};
  endfunction

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int k = 0; k < TESTS / 2; k++) begin
        if (win_q[WinLevels][s][2*k+1].cost < win_q[WinLevels][s][2*k].cost) begin
          best_q[1][s][k] <= as_best(win_q[WinLevels][s][2*k+1], index_t'(2 * k + 1));
        end else begin
          best_q[1][s][k] <= as_best(win_q[WinLevels][s][2*k], index_t'(2 * k));
        end
      end
    end

    for (int l = 2; l <= MinLevels; l++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        for (int k = 0; k < (TESTS >> l); k++) begin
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
  // Refinement
  // ---------------------------------------------------------------------------

  logic [NUM_SUB-1:0][THETA_W-1:0] theta_d;
  logic [NUM_SUB-1:0][THETA_W-1:0] theta_late;

  for (genvar s = 0; s < NUM_SUB; s++) begin : g_refine
    index_t               index;
    logic   [THETA_W-1:0] start;

    // Test phase (i - 8) * 1024 as a quarter angle
    assign index = best_q[MinLevels][s][0].index;
    assign start = {~index[IndexW-1], index[IndexW-2:0], IndexLsb'(0)};

    nnq_bps_refine #(
        .IN_W(WinCorrW)
    ) u_refine (
        .clk    (clk),
        .rst_n  (rst_n),
        .re_i   (best_q[MinLevels][s][0].re),
        .im_i   (best_q[MinLevels][s][0].im),
        .start_i(start),
        .theta_o(theta_d[s])
    );
  end

  nnq_carrier_delay #(
      .data_t(logic [NUM_SUB-1:0][THETA_W-1:0]),
      .DEPTH (LATENCY - CoreLat),
      .RESET (1'b0)
  ) u_pad (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(theta_d),
      .data_o(theta_late)
  );

  assign theta_o = theta_late;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (P % B == 0 && WindowSyms % B == 0 && SumLevels <= MaxSumLevels)
    else $fatal(1, "sub-block length %0d must divide %0d and the %0d-symbol window",
                B, P, WindowSyms);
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
  // verilog_format: on
`endif

endmodule

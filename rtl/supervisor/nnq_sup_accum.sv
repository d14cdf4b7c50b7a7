// =============================================================================
// nnq_sup_accum.sv : evaluation window counting and accumulators
// =============================================================================

module nnq_sup_accum
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned Lags = 5,
    localparam int unsigned MaxWinLog2 = 15,
    localparam int unsigned BeatPowW = 2 * NNQ_Y_W + $clog2(G),
    localparam int unsigned BeatCorrW = BeatPowW + 1,
    localparam int unsigned WinPowW = BeatPowW + MaxWinLog2,
    localparam int unsigned WinCorrW = BeatCorrW + MaxWinLog2,
    parameter int unsigned BEAT_QUAD_W = 33,
    localparam int unsigned WinQuadW = BEAT_QUAD_W + MaxWinLog2
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Beat sums (the error tag arrives two cycles ahead of them)
    input logic                                   e_valid_i,
    input logic                                   e_los_i,
    input logic [NNQ_ERRPOW_W-1:0]                err_pow_i,
    input logic [    BeatPowW-1:0]                px_i,
    input logic [    BeatPowW-1:0]                py_i,
    input logic [        Lags-1:0][BeatCorrW-1:0] corr_re_i,
    input logic [        Lags-1:0][BeatCorrW-1:0] corr_im_i,
    input logic                                   beat_valid_i,

    // Squared powers, one cycle late
    input logic [BEAT_QUAD_W-1:0] qx_i,
    input logic [BEAT_QUAD_W-1:0] qy_i,
    input logic                   qam_i,

    input logic [3:0] win_log2_i,
    input logic       act_i,

    // A beat with loss of signal seen in this cycle
    output logic los_o,

    // Window membership of the beat counted a cycle earlier
    output logic beat_o,
    output logic first_o,
    output logic last_o,

    // Window close, sums a cycle later
    output logic                             close_o,
    output logic [WinPowW-1:0]               win_px_o,
    output logic [WinPowW-1:0]               win_py_o,
    output logic [   Lags-1:0][WinCorrW-1:0] win_corr_re_o,
    output logic [   Lags-1:0][WinCorrW-1:0] win_corr_im_o,

    // Saturated window means
    output logic [31:0] err_mean_o,
    output logic [31:0] px_mean_o,
    output logic [31:0] py_mean_o,
    output logic [31:0] qx_mean_o,
    output logic [31:0] qy_mean_o,
    output logic        qam_o,
    output logic        qam_all_o
);

  // ---------------------------------------------------------------------------
  // Widths and timing
  // ---------------------------------------------------------------------------

  localparam int unsigned MinWinLog2 = 6;
  localparam int unsigned WinErrW = NNQ_ERRPOW_W + MaxWinLog2;
  localparam int unsigned MeanInW = (WinQuadW > WinErrW) ? WinQuadW : WinErrW;
  localparam int unsigned CountW = MaxWinLog2;
  localparam int unsigned ErrPowDelay = 2;

  // The correlation sums take their beats straight from the ports, so they
  // are kept in two parts, each one add stage wide
  localparam int unsigned CorrSplitW = (WinCorrW + 1) / 2;

  // An action in cycle a is in force for beats that arrived at or after
  // a - (NNQ_LAT_ING - 1), which reach this unit at a + SkipCycles.
  localparam int unsigned SkipCycles = NNQ_SUP_SEEN - NNQ_LAT_ING + 1;
  localparam int unsigned SkipW = $clog2(SkipCycles);

  // ---------------------------------------------------------------------------
  // Beat valid at the error power
  // ---------------------------------------------------------------------------

  logic [ErrPowDelay-1:0] e_valid_q;
  logic [ErrPowDelay-1:0] e_los_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= '0;
      e_los_q   <= '0;
    end else begin
      e_valid_q <= {e_valid_q[ErrPowDelay-2:0], e_valid_i};
      e_los_q   <= {e_los_q[ErrPowDelay-2:0], e_valid_i && e_los_i};
    end
  end

  // A held beat is left out of the window, and one with loss of signal also
  // clears the window in progress
  assign los_o = e_los_q[ErrPowDelay-1];

  // ---------------------------------------------------------------------------
  // Window count
  // ---------------------------------------------------------------------------

  logic [       3:0] win_log2_request;
  logic [       3:0] win_log2_q;
  logic [CountW-1:0] last_index;
  logic [ SkipW-1:0] skip_q;
  logic [CountW-1:0] count_q;
  logic              countable;
  logic              count_beat;
  logic              first;
  logic              last;
  logic              close;

  assign countable  = e_valid_q[ErrPowDelay-1] && !los_o && (skip_q == '0);
  assign count_beat = countable && !act_i;
  assign first      = (count_q == '0);
  assign last       = (count_q >= last_index);
  assign close      = count_beat && last;

  // A window keeps the length it opened with, so a change of WIN_LOG2 takes
  // effect with the next window. The first beat never closes a window, so the
  // close reads the held length alone and no port reaches it.
  assign win_log2_request = (win_log2_i < 4'(MinWinLog2)) ? 4'(MinWinLog2) : win_log2_i;
  assign last_index       = CountW'((1 << win_log2_q) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_log2_q <= 4'(MinWinLog2);
    end else if (count_beat && first) begin
      win_log2_q <= win_log2_request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q  <= '0;
      count_q <= '0;
    end else if (act_i) begin
      skip_q  <= SkipW'(SkipCycles - 1);
      count_q <= '0;
    end else if (los_o) begin
      if (skip_q != '0) begin
        skip_q <= skip_q - 1'b1;
      end
      count_q <= '0;
    end else begin
      if (skip_q != '0) begin
        skip_q <= skip_q - 1'b1;
      end
      if (count_beat) begin
        count_q <= last ? '0 : count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                carry;
    logic [WinCorrW-1:0] sum;
  } corr_split_t;

  function automatic corr_split_t corr_add(corr_split_t base, logic [BeatCorrW-1:0] beat);
    nnq_split_sum_t next;
    next = nnq_split_add(NNQ_SPLIT_SUM_W'(base.sum), base.carry,
                         NNQ_SPLIT_SUM_W'(WinCorrW'($signed(beat))), CorrSplitW);
    return '{carry: next.carry, sum: next.sum[WinCorrW-1:0]};
  endfunction

  // The error power comes straight from a port, so its sum runs one cycle
  // behind the window count on a registered copy. The squared powers arrive
  // one cycle late and run with it.
  logic [NNQ_ERRPOW_W-1:0]               err_pow_q;
  logic                                  err_beat_q;
  logic                                  err_first_q;
  logic                                  close_q;

  logic [     WinErrW-1:0]               err_sum;
  logic [     WinPowW-1:0]               px_sum;
  logic [     WinPowW-1:0]               py_sum;
  corr_split_t [Lags-1:0]               corr_re_sum;
  corr_split_t [Lags-1:0]               corr_im_sum;

  logic [     WinErrW-1:0]               err_acc_q;
  logic [     WinPowW-1:0]               px_acc_q;
  logic [     WinPowW-1:0]               py_acc_q;
  corr_split_t [Lags-1:0]               corr_re_acc_q;
  corr_split_t [Lags-1:0]               corr_im_acc_q;

  logic [    WinQuadW-1:0]               qx_sum;
  logic [    WinQuadW-1:0]               qy_sum;
  logic                                  qam_sum;
  logic [    WinQuadW-1:0]               qx_acc_q;
  logic [    WinQuadW-1:0]               qy_acc_q;
  logic                                  qam_acc_q;

  always_ff @(posedge clk) begin
    err_pow_q   <= err_pow_i;
    err_first_q <= first;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_beat_q <= 1'b0;
      close_q    <= 1'b0;
    end else begin
      err_beat_q <= count_beat;
      close_q    <= close;
    end
  end

  always_comb begin
    err_sum = (err_first_q ? '0 : err_acc_q) + WinErrW'(err_pow_q);
    qx_sum  = (err_first_q ? '0 : qx_acc_q) + WinQuadW'(qx_i);
    qy_sum  = (err_first_q ? '0 : qy_acc_q) + WinQuadW'(qy_i);
    qam_sum = (err_first_q ? 1'b0 : qam_acc_q) || qam_i;
    px_sum  = (first ? '0 : px_acc_q) + WinPowW'(px_i);
    py_sum  = (first ? '0 : py_acc_q) + WinPowW'(py_i);
    for (int l = 0; l < Lags; l++) begin
      corr_re_sum[l] = corr_add(first ? '0 : corr_re_acc_q[l], corr_re_i[l]);
      corr_im_sum[l] = corr_add(first ? '0 : corr_im_acc_q[l], corr_im_i[l]);
    end
  end

  // Every beat 16QAM
  logic qam_all_sum;
  logic qam_all_acc_q;

  assign qam_all_sum = (err_first_q || qam_all_acc_q) && qam_i;

  always_ff @(posedge clk) begin
    if (err_beat_q) begin
      qam_all_acc_q <= qam_all_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (err_beat_q) begin
      err_acc_q <= err_sum;
      qx_acc_q  <= qx_sum;
      qy_acc_q  <= qy_sum;
      qam_acc_q <= qam_sum;
    end
    if (count_beat) begin
      px_acc_q      <= px_sum;
      py_acc_q      <= py_sum;
      corr_re_acc_q <= corr_re_sum;
      corr_im_acc_q <= corr_im_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Window snapshot
  // ---------------------------------------------------------------------------

  logic [ WinErrW-1:0] win_err_q;
  logic [WinQuadW-1:0] win_qx_q;
  logic [WinQuadW-1:0] win_qy_q;
  logic                win_qam_q;
  logic                win_qam_all_q;
  logic [         3:0] mean_log2_q;
  corr_split_t [Lags-1:0] win_corr_re_q;
  corr_split_t [Lags-1:0] win_corr_im_q;

  always_ff @(posedge clk) begin
    if (close_q) begin
      win_err_q <= err_sum;
      win_qx_q <= qx_sum;
      win_qy_q <= qy_sum;
      win_qam_q <= qam_sum;
      win_qam_all_q <= qam_all_sum;
    end
    if (close) begin
      win_px_o      <= px_sum;
      win_py_o      <= py_sum;
      win_corr_re_q <= corr_re_sum;
      win_corr_im_q <= corr_im_sum;
      mean_log2_q   <= win_log2_q;
    end
  end

  // The pending carry joins the high part after the snapshot register
  always_comb begin
    for (int l = 0; l < Lags; l++) begin
      win_corr_re_o[l] = {
        win_corr_re_q[l].sum[WinCorrW-1:CorrSplitW] + (WinCorrW - CorrSplitW)'(win_corr_re_q[l].carry),
        win_corr_re_q[l].sum[CorrSplitW-1:0]
      };
      win_corr_im_o[l] = {
        win_corr_im_q[l].sum[WinCorrW-1:CorrSplitW] + (WinCorrW - CorrSplitW)'(win_corr_im_q[l].carry),
        win_corr_im_q[l].sum[CorrSplitW-1:0]
      };
    end
  end

  logic close_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q2 <= 1'b0;
    end else begin
      close_q2 <= close_q;
    end
  end

  // The close leaves without the action's gate, so no port reaches it. The
  // evaluation timer gives an action priority over a close in its cycle.
  assign close_o = countable && last;
  assign beat_o  = err_beat_q;
  assign first_o = err_first_q;
  assign last_o  = close_q;

  // ---------------------------------------------------------------------------
  // Window means
  // ---------------------------------------------------------------------------

  // Saturation at 32 bits keeps every compare against a 32-bit threshold
  // exact.
  function automatic logic [31:0] mean(input logic [MeanInW-1:0] sum, input logic [3:0] shift);
    logic [MeanInW-1:0] shifted;
    shifted = sum >> shift;
    return (shifted > MeanInW'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : shifted[31:0];
  endfunction

  always_ff @(posedge clk) begin
    if (close_q2) begin
      err_mean_o <= mean(MeanInW'(win_err_q), mean_log2_q);
      px_mean_o  <= mean(MeanInW'(win_px_o), mean_log2_q);
      py_mean_o  <= mean(MeanInW'(win_py_o), mean_log2_q);
      qx_mean_o  <= mean(MeanInW'(win_qx_q), mean_log2_q);
      qy_mean_o  <= mean(MeanInW'(win_qy_q), mean_log2_q);
      qam_o      <= win_qam_q;
      qam_all_o  <= win_qam_all_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) e_valid_q[ErrPowDelay-1] == beat_valid_i);

  a_skip_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) skip_q != '0 |-> !count_beat && !close);

  a_abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n) act_i || los_o |=> count_q == '0);

  a_held_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) los_o |-> !count_beat);

  a_close_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) close_q |-> !close);

  a_last_is_beat :
  assert property (@(posedge clk) disable iff (!rst_n) last_o |-> beat_o);

  a_count_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= last_index);

  a_length_taken_at_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_beat && first |=> win_log2_q == $past(win_log2_request));

  a_length_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(count_beat && first) |=> $stable(win_log2_q));
`endif

endmodule

// =============================================================================
// nnq_snr_est.sv : windowed SNR estimate per polarization
// =============================================================================

module nnq_snr_est
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned LOG2_W  = 4,
    localparam int unsigned SCALE_W = 8,
    localparam int unsigned SNR_W   = 16,
    localparam int unsigned POWER_W = nnq_qam_power_w(CFG.SYMS_PER_CLK)
) (
    input  logic                                  clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_soft_t   [NNQ_POLS-1:0][    P-1:0] soft_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid flag and the format of the tag are used
    input  nnq_tag_t                              tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ SCALE_W-1:0]            qam_scale_i,
    input  logic        [  LOG2_W-1:0]            snr_log2_i,
    output logic signed [NNQ_POLS-1:0][SNR_W-1:0] snr_o,
    output logic                                  snr_valid_o,

    // 16QAM beat sums to the supervisor (cycle t + 56)
    output logic [NNQ_POLS-1:0][POWER_W-1:0] qam_dec_o,
    output logic [NNQ_POLS-1:0][POWER_W-1:0] qam_err_o,
    output logic                             qam_valid_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Comps = 2 * P;
  localparam int unsigned AbsW = NNQ_SOFT_W;
  localparam int unsigned SquareW = 2 * AbsW;
  localparam int unsigned LevelW = SCALE_W + 2;
  localparam int unsigned DevW = LevelW + 1;
  localparam int unsigned PowerW = 2 * LevelW;
  localparam int unsigned WinMinLog2 = 6;
  localparam int unsigned WinMaxLog2 = 15;

  // Beat sums of A, Q, D and E, then their window sums
  localparam int unsigned AbsBeatW = AbsW + $clog2(Comps + 1);
  localparam int unsigned SquareBeatW = SquareW + $clog2(Comps + 1);
  localparam int unsigned PowerBeatW = PowerW + $clog2(Comps + 1);
  localparam int unsigned AbsWinW = AbsBeatW + WinMaxLog2;
  localparam int unsigned SquareWinW = SquareBeatW + WinMaxLog2;
  localparam int unsigned PowerWinW = PowerBeatW + WinMaxLog2;
  localparam int unsigned CountW = WinMaxLog2;
  localparam int unsigned SplitW = 20;

  typedef logic [AbsW-1:0] abs_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [LevelW-1:0] level_t;
  typedef logic signed [DevW-1:0] dev_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic signed [PowerW:0] wide_t;

  typedef struct packed {
    logic [AbsWinW-1:0]    abs_sum;
    logic [SquareWinW-1:0] square_sum;
    logic [PowerWinW-1:0]  dec_sum;
    logic [PowerWinW-1:0]  err_sum;
  } win_t;

  typedef struct packed {
    logic square;
    logic dec;
    logic err;
  } carry_t;

  typedef logic [SquareWinW-1:0] square_win_t;
  typedef logic [PowerWinW-1:0] power_win_t;

  // Window sums wider than an add stage are kept in two parts
  function automatic logic [SquareWinW:0] split_square(square_win_t sum, logic carry,
                                                       square_win_t beat);
    nnq_split_sum_t next;
    next = nnq_split_add(NNQ_SPLIT_SUM_W'(sum), carry, NNQ_SPLIT_SUM_W'(beat), SplitW);
    return {next.carry, next.sum[SquareWinW-1:0]};
  endfunction

  function automatic logic [PowerWinW:0] split_power(power_win_t sum, logic carry,
                                                     power_win_t beat);
    nnq_split_sum_t next;
    next = nnq_split_add(NNQ_SPLIT_SUM_W'(sum), carry, NNQ_SPLIT_SUM_W'(beat), SplitW);
    return {next.carry, next.sum[PowerWinW-1:0]};
  endfunction

  function automatic abs_t magnitude(logic signed [NNQ_SOFT_W-1:0] v);
    return v[NNQ_SOFT_W-1] ? abs_t'(-v) : abs_t'(v);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: magnitudes (cycle t + 50)
  // ---------------------------------------------------------------------------

  // Component 2n is the real part of symbol n and 2n + 1 its imaginary part
  abs_t     [NNQ_POLS-1:0][Comps-1:0] abs_s1;
  logic                               valid_s1;
  nnq_fmt_e                           fmt_s1;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        abs_s1[pol][2*n]   <= magnitude(soft_i[pol][n].re);
        abs_s1[pol][2*n+1] <= magnitude(soft_i[pol][n].im);
      end
    end
    fmt_s1 <= tag_i.fmt;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: squares (cycles t + 51 to t + 53)
  // ---------------------------------------------------------------------------

  abs_t     [NNQ_POLS-1:0][Comps-1:0] abs_s2;
  abs_t     [NNQ_POLS-1:0][Comps-1:0] abs_s3;
  abs_t     [NNQ_POLS-1:0][Comps-1:0] abs_s4;
  square_t  [NNQ_POLS-1:0][Comps-1:0] square_s2;
  square_t  [NNQ_POLS-1:0][Comps-1:0] square_s3;
  square_t  [NNQ_POLS-1:0][Comps-1:0] square_s4;
  logic                               valid_s2;
  logic                               valid_s3;
  logic                               valid_s4;
  nnq_fmt_e                           fmt_s2;
  nnq_fmt_e                           fmt_s3;
  nnq_fmt_e                           fmt_s4;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int c = 0; c < Comps; c++) begin
        square_s2[pol][c] <= square_t'(abs_s1[pol][c]) * square_t'(abs_s1[pol][c]);
      end
    end
    abs_s2    <= abs_s1;
    abs_s3    <= abs_s2;
    abs_s4    <= abs_s3;
    square_s3 <= square_s2;
    square_s4 <= square_s3;
    fmt_s2    <= fmt_s1;
    fmt_s3    <= fmt_s2;
    fmt_s4    <= fmt_s3;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 6: 16QAM powers and their beat sums (cycles t + 51 to t + 55)
  // ---------------------------------------------------------------------------

  logic [NNQ_POLS-1:0][   AbsBeatW-1:0] abs_beat_s6;
  logic [NNQ_POLS-1:0][SquareBeatW-1:0] square_beat_s6;
  logic [NNQ_POLS-1:0][ PowerBeatW-1:0] dec_beat_s6;
  logic [NNQ_POLS-1:0][ PowerBeatW-1:0] err_beat_s6;

  if (CFG.EN_16QAM) begin : g_qam

    power_t [NNQ_POLS-1:0][Comps-1:0] dec_s4;
    power_t [NNQ_POLS-1:0][Comps-1:0] err_s4;
    logic   [NNQ_POLS-1:0][Comps-1:0] outer_s2;
    level_t                           scale_s2;
    level_t                           scale3_s2;
    level_t [NNQ_POLS-1:0][Comps-1:0] level_s3;
    dev_t   [NNQ_POLS-1:0][Comps-1:0] dev_s3;

    // Decision region
    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int c = 0; c < Comps; c++) begin
          outer_s2[pol][c] <= abs_s1[pol][c] >= abs_t'(qam_scale_i);
        end
      end
      scale_s2  <= level_t'(qam_scale_i);
      scale3_s2 <= level_t'(qam_scale_i) + level_t'({qam_scale_i, 1'b0});
    end

    // Levels are doubled, so the points at QS/2 and 3QS/2 stay on integers
    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int c = 0; c < Comps; c++) begin
          level_s3[pol][c] <= outer_s2[pol][c] ? scale3_s2 : scale_s2;
          dev_s3[pol][c]   <= dev_t'({abs_s2[pol][c], 1'b0}) -
                              (outer_s2[pol][c] ? dev_t'(scale3_s2) : dev_t'(scale_s2));
        end
      end
    end

    // Decision and error powers
    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int c = 0; c < Comps; c++) begin
          dec_s4[pol][c] <= power_t'(level_s3[pol][c]) * power_t'(level_s3[pol][c]);
          err_s4[pol][c] <= power_t'(wide_t'(dev_s3[pol][c]) * wide_t'(dev_s3[pol][c]));
        end
      end
    end

    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_sum

      nnq_snr_sum #(
          .TERMS (Comps),
          .TERM_W(PowerW),
          .SUM_W (PowerBeatW)
      ) u_dec_sum (
          .clk    (clk),
          .terms_i(dec_s4[pol]),
          .sum_o  (dec_beat_s6[pol])
      );

      nnq_snr_sum #(
          .TERMS (Comps),
          .TERM_W(PowerW),
          .SUM_W (PowerBeatW)
      ) u_err_sum (
          .clk    (clk),
          .terms_i(err_s4[pol]),
          .sum_o  (err_beat_s6[pol])
      );

    end

  end else begin : g_no_qam

    // verilator lint_off UNUSEDSIGNAL
    // A build without 16QAM has no use for the scale
    logic unused_scale;
    assign unused_scale = ^qam_scale_i;
    // verilator lint_on UNUSEDSIGNAL

    assign dec_beat_s6  = '0;
    assign err_beat_s6  = '0;

  end

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: beat sums (cycles t + 54 and t + 55)
  // ---------------------------------------------------------------------------

  logic     valid_s5;
  logic     valid_s6;
  nnq_fmt_e fmt_s5;
  nnq_fmt_e fmt_s6;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_beat_sum

    nnq_snr_sum #(
        .TERMS (Comps),
        .TERM_W(AbsW),
        .SUM_W (AbsBeatW)
    ) u_abs_sum (
        .clk    (clk),
        .terms_i(abs_s4[pol]),
        .sum_o  (abs_beat_s6[pol])
    );

    nnq_snr_sum #(
        .TERMS (Comps),
        .TERM_W(SquareW),
        .SUM_W (SquareBeatW)
    ) u_square_sum (
        .clk    (clk),
        .terms_i(square_s4[pol]),
        .sum_o  (square_beat_s6[pol])
    );

  end

  always_ff @(posedge clk) begin
    fmt_s5 <= fmt_s4;
    fmt_s6 <= fmt_s5;
  end

  // ---------------------------------------------------------------------------
  // 16QAM beat sums to the supervisor
  // ---------------------------------------------------------------------------

  // Straight from the sum registers, so the border is registered on this side
  if (CFG.EN_16QAM) begin : g_qam_out
    assign qam_dec_o   = dec_beat_s6;
    assign qam_err_o   = err_beat_s6;
    assign qam_valid_o = valid_s6;
  end else begin : g_no_qam_out
    assign qam_dec_o   = '0;
    assign qam_err_o   = '0;
    assign qam_valid_o = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: window sums (cycle t + 56)
  // ---------------------------------------------------------------------------

  // The window length is fixed when its first beat arrives, so a register
  // change never leaves a window with a count other than a power of two
  win_t   [NNQ_POLS-1:0] win_q;
  win_t   [NNQ_POLS-1:0] win_base;
  win_t   [NNQ_POLS-1:0] win_next;
  carry_t [NNQ_POLS-1:0] carry_q;
  carry_t [NNQ_POLS-1:0] carry_base;
  carry_t [NNQ_POLS-1:0] carry_next;
  logic   [  CountW-1:0] count_q;
  logic   [  LOG2_W-1:0] log2_q;
  logic   [  LOG2_W-1:0] log2_beat;
  logic   [  LOG2_W-1:0] log2_request;
  logic   [  CountW-1:0] last_count;
  logic                  window_first;
  logic                  window_last;
  logic                  start;

  assign log2_request = (snr_log2_i < LOG2_W'(WinMinLog2)) ? LOG2_W'(WinMinLog2) : snr_log2_i;
  assign window_first = count_q == '0;
  assign log2_beat    = window_first ? log2_request : log2_q;
  assign last_count   = CountW'((32'd1 << log2_beat) - 1);
  assign window_last  = count_q == last_count;
  assign start        = valid_s6 && window_last;

  // The first beat of a window drops the carry pending from the last one,
  // which the engines took with that window
  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      win_base[pol] = window_first ? '0 : win_q[pol];
      carry_base[pol] = window_first ? '0 : carry_q[pol];

      win_next[pol].abs_sum = win_base[pol].abs_sum + AbsWinW'(abs_beat_s6[pol]);
      {carry_next[pol].square, win_next[pol].square_sum} = split_square(
          win_base[pol].square_sum, carry_base[pol].square, SquareWinW'(square_beat_s6[pol]));
      {carry_next[pol].dec, win_next[pol].dec_sum} =
          split_power(win_base[pol].dec_sum, carry_base[pol].dec, PowerWinW'(dec_beat_s6[pol]));
      {carry_next[pol].err, win_next[pol].err_sum} =
          split_power(win_base[pol].err_sum, carry_base[pol].err, PowerWinW'(err_beat_s6[pol]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q   <= '0;
      carry_q <= '0;
      count_q <= '0;
      log2_q  <= LOG2_W'(WinMinLog2);
    end else if (valid_s6) begin
      win_q   <= win_next;
      carry_q <= carry_next;
      log2_q  <= log2_beat;
      count_q <= window_last ? '0 : count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Conversion to dB (cycles t + 57 to t + 95)
  // ---------------------------------------------------------------------------

  logic     [NNQ_POLS-1:0] done;
  logic     [NNQ_POLS-1:0] busy;
  logic                    snr_valid_q;
  nnq_fmt_e                window_fmt;

  // Window format
  assign window_fmt = CFG.EN_16QAM ? fmt_s6 : NNQ_FMT_QPSK;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_engine

    nnq_snr_engine #(
        .SYMS_PER_CLK(P),
        .ABS_W       (AbsWinW),
        .SQUARE_W    (SquareWinW),
        .POWER_W     (PowerWinW),
        .LOG2_W      (LOG2_W),
        .SPLIT_W     (SplitW),
        .SNR_W       (SNR_W)
    ) u_engine (
        .clk           (clk),
        .rst_n         (rst_n),
        .start_i       (start),
        .fmt_i         (window_fmt),
        .log2_i        (log2_beat),
        .abs_i         (win_next[pol].abs_sum),
        .square_i      (win_next[pol].square_sum),
        .square_carry_i(carry_next[pol].square),
        .dec_i         (win_next[pol].dec_sum),
        .dec_carry_i   (carry_next[pol].dec),
        .err_i         (win_next[pol].err_sum),
        .err_carry_i   (carry_next[pol].err),
        .snr_o         (snr_o[pol]),
        .done_o        (done[pol]),
        .busy_o        (busy[pol])
    );

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_valid_q <= 1'b0;
    end else if (done[0]) begin
      snr_valid_q <= 1'b1;
    end
  end

  assign snr_valid_o = snr_valid_q;

  // ---------------------------------------------------------------------------
  // Control pipe
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= tag_i.valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (P <= 64)
    else $fatal(1, "window sums are sized for at most 64 symbols per beat");
    assert (PowerBeatW == POWER_W)
    else $fatal(1, "16QAM beat sums of %0d bits do not fit the %0d-bit port", PowerBeatW, POWER_W);
  end

  // verilog_format: off
  a_engine_idle_at_start : assert property (
    @(posedge clk) disable iff (!rst_n)
    start |-> busy == '0
  );

  a_engines_together : assert property (
    @(posedge clk) disable iff (!rst_n)
    done[0] == done[1] && busy[0] == busy[1]
  );

  a_window_held_in_gaps : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_s6 |=> $stable(win_q) && $stable(carry_q) && $stable(count_q)
  );

  a_window_length : assert property (
    @(posedge clk) disable iff (!rst_n)
    log2_q >= LOG2_W'(WinMinLog2)
  );

  a_qam_sums_known : assert property (
    @(posedge clk) disable iff (!rst_n)
    qam_valid_o |-> !$isunknown({qam_dec_o, qam_err_o})
  );

  a_qam_valid_is_beat : assert property (
    @(posedge clk) disable iff (!rst_n)
    qam_valid_o |-> valid_s6 && CFG.EN_16QAM
  );
  // verilog_format: on
`endif

endmodule

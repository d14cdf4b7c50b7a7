// =============================================================================
// nnq_freq_est.sv : fourth-power carrier frequency estimate
// =============================================================================

module nnq_freq_est
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned SHIFT_W = 4
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t      [NNQ_POLS-1:0][P-1:0] y_i,
    input  logic                              valid_i,
    input  logic                              hold_i,
    // verilator lint_off UNUSEDSIGNAL
    // The format and the ring thresholds are read only in a build with 16QAM
    input  logic                              qam_i,
    input  logic        [NNQ_R2_W-1:0]        th12_i,
    input  logic        [NNQ_R2_W-1:0]        th23_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              restart_i,
    input  logic                              freq_en_i,
    input  logic        [ SHIFT_W-1:0]        freq_shift_i,
    output logic signed [NNQ_PH_W-1:0]        dphi_o
);

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------

  // A beat reaches this unit in cycle t + InputOffset, its accumulator update
  // is made in cycle t + UpdateOffset, and it is rotated with the accumulator
  // of cycle t - (NNQ_L_FREQ - UpdateOffset - 1)
  localparam int unsigned InputOffset = NNQ_LAT_ING + NNQ_LAT_BF;
  localparam int unsigned UpdateOffset = 23;
  localparam int unsigned EstimateLat = UpdateOffset - InputOffset;
  localparam int unsigned FreqDelay = InputOffset + NNQ_L_FREQ - UpdateOffset - 1;
  localparam int unsigned CordicLat = NNQ_CORDIC_IT + 1;
  localparam int unsigned FreqPad = FreqDelay - CordicLat;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Syms = NNQ_POLS * P;
  localparam int unsigned ProdW = 2 * NNQ_Y_W + 1;
  localparam int unsigned SumW = ProdW + $clog2(Syms);
  localparam int unsigned AccW = 32;
  localparam int unsigned GainShift = nnq_freq_gain(P);
  localparam int unsigned Arity = 8;
  localparam int unsigned TreeStages = 3;
  localparam int unsigned DiffShift = 6;
  localparam int unsigned RadiusW = NNQ_R2_W + 2;
  localparam int unsigned SquareShift = 7;
  localparam int unsigned ShiftCount = 2 ** SHIFT_W;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef struct packed {
    logic signed [ProdW-1:0] re;
    logic signed [ProdW-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_t;

  typedef logic [ShiftCount-1:0] shift_sel_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  function automatic prod_t mul_conj(nnq_y_t a, nnq_y_t b);
    prod_t p;
    p.re = ProdW'(a.re) * ProdW'(b.re) + ProdW'(a.im) * ProdW'(b.im);
    p.im = ProdW'(a.im) * ProdW'(b.re) - ProdW'(a.re) * ProdW'(b.im);
    return p;
  endfunction

  function automatic prod_t square(nnq_y_t a);
    prod_t p;
    p.re = ProdW'(a.re) * ProdW'(a.re) - ProdW'(a.im) * ProdW'(a.im);
    p.im = (ProdW'(a.re) * ProdW'(a.im)) <<< 1;
    return p;
  endfunction

  function automatic logic signed [NNQ_Y_W-1:0] round_sat(logic signed [ProdW-1:0] value,
                                                          int unsigned shift);
    int rounded;
    rounded = (int'(value) + (1 <<< (shift - 1))) >>> shift;
    if (rounded > YMax) begin
      return NNQ_Y_W'(YMax);
    end else if (rounded < YMin) begin
      return NNQ_Y_W'(YMin);
    end
    return NNQ_Y_W'(rounded);
  endfunction

  function automatic prod_t half(prod_t value);
    prod_t h;
    h.re = value.re >>> 1;
    h.im = value.im >>> 1;
    return h;
  endfunction

  function automatic logic signed [RadiusW-1:0] radius_excess(logic [NNQ_R2_W-1:0] threshold,
                                                              nnq_y_t y);
    return RadiusW'(y.re) * RadiusW'(y.re) + RadiusW'(y.im) * RadiusW'(y.im) -
        $signed({2'b00, threshold});
  endfunction

  function automatic nnq_y_t round_sat_pair(prod_t value, int unsigned shift);
    nnq_y_t y;
    y.re = round_sat(value.re, shift);
    y.im = round_sat(value.im, shift);
    return y;
  endfunction

  // acc + ((target - acc) >>> shift) in one carry-propagate add. With
  // acc = ah 2^s + al and target = th 2^s + tl the shifted difference is
  // th - ah - (tl < al), so the sum is acc + th + ~ah + (tl >= al). The borrow
  // compare runs beside the add and picks one of two finished sums.
  function automatic logic signed [AccW-1:0] leaky_step(
      logic signed [AccW-1:0] acc, logic signed [AccW-1:0] target_high, logic [AccW-1:0] target_low,
      shift_sel_t select, logic [AccW-1:0] low_mask);
    logic signed [AccW-1:0] shifted;
    logic signed [AccW-1:0] acc_high;
    logic signed [AccW-1:0] base;
    logic                   no_borrow;
    acc_high = '0;
    for (int j = 0; j < ShiftCount; j++) begin
      shifted = acc >>> j;
      acc_high |= shifted & {AccW{select[j]}};
    end
    no_borrow = target_low >= (acc & low_mask);
    base      = acc + target_high + ~acc_high;
    return no_borrow ? base + AccW'(1) : base;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------

  logic [EstimateLat:1] valid_q;
  logic [EstimateLat:1] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      hold_q  <= '0;
    end else begin
      valid_q <= {valid_q[EstimateLat-1:1], valid_i};
      hold_q  <= {hold_q[EstimateLat-1:1], hold_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol differences
  // ---------------------------------------------------------------------------

  nnq_y_t [NNQ_POLS-1:0][P-1:0] y_q;
  nnq_y_t [NNQ_POLS-1:0]        last_q;
  nnq_y_t [NNQ_POLS-1:0][  P:0] sequence_d;
  prod_t  [NNQ_POLS-1:0][P-1:0] diff_q;
  nnq_y_t [NNQ_POLS-1:0][P-1:0] diff_sat_q;

  // Input register, so no multiplier hangs off the unit's ports
  always_ff @(posedge clk) begin
    y_q <= y_i;
  end

  // Last symbol of the previous valid beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (restart_i) begin
      last_q <= '0;
    end else if (valid_q[1]) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        last_q[pol] <= y_q[pol][P-1];
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      sequence_d[pol][0] = last_q[pol];
      for (int n = 0; n < P; n++) begin
        sequence_d[pol][n+1] = y_q[pol][n];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        diff_q[pol][n] <= mul_conj(sequence_d[pol][n+1], sequence_d[pol][n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring selection
  // ---------------------------------------------------------------------------

  logic                       qam_diff;
  logic [NNQ_POLS-1:0][P-1:0] keep_q;

  if (CFG.EN_16QAM) begin : g_rings
    logic                     qam_q;
    logic                     qam_ring_q;
    logic [NNQ_R2_W-1:0]      th12_q;
    logic [NNQ_R2_W-1:0]      th23_q;
    logic [NNQ_POLS-1:0][P:0] ring_q;

    // The thresholds and the format are taken with the symbols
    always_ff @(posedge clk) begin
      qam_q      <= qam_i;
      th12_q     <= th12_i;
      th23_q     <= th23_i;
      qam_ring_q <= qam_q;
    end

    // Inner or outer ring, |y|^2 < TH12 or not |y|^2 < TH23, each test the
    // sign of one sum of squares
    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int k = 0; k <= P; k++) begin
          logic signed [RadiusW-1:0] over12;
          logic signed [RadiusW-1:0] over23;
          over12 = radius_excess(th12_q, sequence_d[pol][k]);
          over23 = radius_excess(th23_q, sequence_d[pol][k]);
          ring_q[pol][k] <= over12[RadiusW-1] || !over23[RadiusW-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int n = 0; n < P; n++) begin
          keep_q[pol][n] <= !qam_ring_q || (ring_q[pol][n+1] && ring_q[pol][n]);
        end
      end
    end

    assign qam_diff = qam_ring_q;

  end else begin : g_no_rings
    assign qam_diff = 1'b0;
    assign keep_q   = '1;
  end

  // A 16QAM product is rounded one bit lower, so the outer-ring pairs stay
  // clear of the saturation of z2. rnd(z, 7) equals rnd(z >>> 1, 6).
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        diff_sat_q[pol][n] <=
            round_sat_pair(qam_diff ? half(diff_q[pol][n]) : diff_q[pol][n], DiffShift);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth power
  // ---------------------------------------------------------------------------

  prod_t  [NNQ_POLS-1:0][P-1:0] square_q;
  nnq_y_t [NNQ_POLS-1:0][P-1:0] square_sat_q;
  prod_t  [NNQ_POLS-1:0][P-1:0] fourth_q;

  // A dropped pair has its square zeroed here, so its z4 is 0
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        square_q[pol][n]     <= keep_q[pol][n] ? square(diff_sat_q[pol][n]) : '0;
        square_sat_q[pol][n] <= round_sat_pair(square_q[pol][n], SquareShift);
        fourth_q[pol][n]     <= square(square_sat_q[pol][n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = Syms;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + Arity - 1) / Arity;
    end
    return count;
  endfunction

  // Levels beyond the last real one pass the single sum through, so the sum
  // always lands TreeStages clocks after the fourth powers
  sum_t node_d [TreeStages+1][Syms];
  sum_t level_d[  TreeStages][Syms];
  sum_t level_q[  TreeStages][Syms];

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        node_d[0][pol*P+n].re = SumW'(fourth_q[pol][n].re);
        node_d[0][pol*P+n].im = SumW'(fourth_q[pol][n].im);
      end
    end
    for (int l = 1; l <= TreeStages; l++) begin
      node_d[l] = level_q[l-1];
    end

    for (int l = 0; l < TreeStages; l++) begin
      for (int j = 0; j < Syms; j++) begin
        level_d[l][j] = '0;
        for (int k = 0; k < Arity; k++) begin
          if (j * Arity + k < level_count(l)) begin
            level_d[l][j].re = level_d[l][j].re + node_d[l][j*Arity+k].re;
            level_d[l][j].im = level_d[l][j].im + node_d[l][j*Arity+k].im;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    level_q <= level_d;
  end

  // ---------------------------------------------------------------------------
  // Leaky accumulator
  // ---------------------------------------------------------------------------

  acc_t                  target;
  acc_t                  target_high;
  acc_t                  target_low;
  acc_t                  freq_q;
  shift_sel_t            shift_sel_q;
  logic       [AccW-1:0] low_mask_q;

  // The shift is taken one clock before the update as a one-hot word, so the
  // accumulator reaches its own adder through one AND-OR level
  always_ff @(posedge clk) begin
    shift_sel_q <= shift_sel_t'(1) << freq_shift_i;
    low_mask_q  <= ~({AccW{1'b1}} << freq_shift_i);
  end

  assign target.re = AccW'(level_q[TreeStages-1][0].re) <<< GainShift;
  assign target.im = AccW'(level_q[TreeStages-1][0].im) <<< GainShift;

  // The target is not in the loop, so a plain shifter serves
  always_comb begin
    target_high = '0;
    for (int j = 0; j < ShiftCount; j++) begin
      if (shift_sel_q[j]) begin
        target_high.re = target.re >>> j;
        target_high.im = target.im >>> j;
      end
    end
    target_low.re = target.re & low_mask_q;
    target_low.im = target.im & low_mask_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
    end else if (restart_i || !freq_en_i) begin
      freq_q <= '0;
    end else if (valid_q[EstimateLat] && !hold_q[EstimateLat]) begin
      freq_q.re <= leaky_step(freq_q.re, target_high.re, target_low.re, shift_sel_q, low_mask_q);
      freq_q.im <= leaky_step(freq_q.im, target_high.im, target_low.im, shift_sel_q, low_mask_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------

  acc_t                freq_late;
  logic [NNQ_PH_W-1:0] freq_angle;

  nnq_carrier_delay #(
      .data_t(acc_t),
      .DEPTH (FreqPad),
      .RESET (1'b1)
  ) u_freq_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(freq_q),
      .data_o(freq_late)
  );

  nnq_cordic_atan #(
      .IN_W       (AccW),
      .RESET_STATE(1'b1)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .re_i   (freq_late.re),
      .im_i   (freq_late.im),
      .angle_o(freq_angle)
  );

  assign dphi_o = $signed(freq_angle) >>> 2;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (EstimateLat == 6 + TreeStages)
    else $fatal(1, "frequency estimate needs %0d stages, has %0d", EstimateLat, 6 + TreeStages);
    assert (level_count(TreeStages) == 1)
    else $fatal(1, "beat sum of %0d terms does not fit %0d levels", Syms, TreeStages);
    assert (SumW + GainShift <= AccW)
    else $fatal(1, "scaled beat sum does not fit the accumulator");
    assert (FreqDelay >= CordicLat)
    else $fatal(1, "frequency delay is shorter than the CORDIC");
  end

  a_qpsk_keeps_pairs : assert property (
    @(posedge clk) disable iff (!rst_n)
    !qam_diff |=> &keep_q
  );

  a_freq_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    !freq_en_i |=> freq_q == '0
  );

  a_freq_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    freq_en_i && !restart_i && (!valid_q[EstimateLat] || hold_q[EstimateLat]) |=> $stable(freq_q)
  );

  a_freq_restart : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> freq_q == '0 && last_q == '0
  );

  a_last_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_q[1] && !restart_i |=> $stable(last_q)
  );
  // verilog_format: on
`endif

endmodule

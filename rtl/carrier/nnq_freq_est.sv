// =============================================================================
// nnq_freq_est.sv : fourth-power carrier frequency estimate
// =============================================================================

module nnq_freq_est
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned SHIFT_W = 4,
    localparam int unsigned INDEX_W = 10
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t      [NNQ_POLS-1:0][      P-1:0] y_i,
    input  logic                                    valid_i,
    input  logic                                    hold_i,
    input  logic                                    qam_i,
    input  logic        [NNQ_R2_W-1:0]              th12_i,
    input  logic        [NNQ_R2_W-1:0]              th23_i,
    input  nnq_sup_state_e                          sup_state_i,
    input  logic                                    first_i,
    input  logic        [       P-1:0][INDEX_W-1:0] index4_i,
    input  logic                                    restart_i,
    input  logic                                    freq_en_i,
    input  logic        [ SHIFT_W-1:0]              freq_shift_i,
    output logic signed [NNQ_PH_W-1:0]              dphi_o
);

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------

  // A beat reaches this unit in cycle t + InputOffset, its accumulator update
  // is made in cycle t + UpdateOffset, and it is rotated with the accumulator
  // of cycle t - (NNQ_L_FREQ - UpdateOffset - 1)
  localparam int unsigned InputOffset = NNQ_LAT_ING + NNQ_LAT_BF;
  localparam int unsigned UpdateOffset = 24;
  localparam int unsigned EstimateLat = UpdateOffset - InputOffset;
  localparam int unsigned FreqDelay = InputOffset + NNQ_L_FREQ - UpdateOffset - 1;
  localparam int unsigned CordicLat = NNQ_CORDIC_IT + 1;
  localparam int unsigned FreqPad = FreqDelay - CordicLat;

  // Cycles from a beat to the outputs of the polarization slices
  localparam int unsigned SumLat = 8;
  localparam int unsigned LagLat = 7;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Syms = NNQ_POLS * P;
  localparam int unsigned ProdW = 2 * NNQ_Y_W + 1;
  localparam int unsigned PolSumW = ProdW + $clog2(P);
  localparam int unsigned SumW = ProdW + $clog2(Syms);
  localparam int unsigned AccW = 32;
  localparam int unsigned GainShift = nnq_freq_gain(P);
  localparam int unsigned ShiftCount = 2 ** SHIFT_W;
  localparam int unsigned CountW = 16;

  // Sub-blocks of the largest power of two that divides P, at most 16
  localparam int unsigned LowBit = P & ~(P - 1);
  localparam int unsigned SubLen = LowBit < 16 ? LowBit : 16;
  localparam int unsigned NumSub = P / SubLen;
  localparam int unsigned LagW = 33;

  typedef struct packed {
    logic signed [PolSumW-1:0] re;
    logic signed [PolSumW-1:0] im;
  } pol_sum_t;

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
  // Polarization slices
  // ---------------------------------------------------------------------------

  logic [NNQ_POLS-1:0][PolSumW-1:0]           pol_sum_re;
  logic [NNQ_POLS-1:0][PolSumW-1:0]           pol_sum_im;
  logic [NNQ_POLS-1:0][ NumSub-1:0][LagW-1:0] pol_lag_re;
  logic [NNQ_POLS-1:0][ NumSub-1:0][LagW-1:0] pol_lag_im;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
    nnq_freq_est_pol #(
        .CFG(CFG)
    ) u_pol (
        .clk      (clk),
        .rst_n    (rst_n),
        .y_i      (y_i[pol]),
        .valid_i  (valid_i),
        .qam_i    (qam_i),
        .th12_i   (th12_i),
        .th23_i   (th23_i),
        .first_i  (first_i),
        .index4_i (index4_i),
        .restart_i(restart_i),
        .sum_re_o (pol_sum_re[pol]),
        .sum_im_o (pol_sum_im[pol]),
        .lag_re_o (pol_lag_re[pol]),
        .lag_im_o (pol_lag_im[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------

  // The sums of the slices are registered as they arrive, so no adder hangs
  // off the unit's own border. That cycle is taken from the delay of F ahead
  // of the CORDIC, and the accumulator runs a cycle behind the ports.
  pol_sum_t [NNQ_POLS-1:0] pol_sum_q;
  sum_t                    sum_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      pol_sum_q[pol].re <= pol_sum_re[pol];
      pol_sum_q[pol].im <= pol_sum_im[pol];
    end
  end

  always_ff @(posedge clk) begin
    sum_t total;
    total = '0;
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      total.re = total.re + SumW'(pol_sum_q[pol].re);
      total.im = total.im + SumW'(pol_sum_q[pol].im);
    end
    sum_q <= total;
  end

  // ---------------------------------------------------------------------------
  // Accumulator controls
  // ---------------------------------------------------------------------------

  logic               restart_q;
  logic               freq_en_q;
  logic [SHIFT_W-1:0] freq_shift_q;
  logic               track_q;
  logic               track_late_q;

  // The supervisor's state is decoded here and registered, so that no logic
  // sits between the two layouts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q    <= 1'b0;
      freq_en_q    <= 1'b0;
      track_q      <= 1'b0;
      track_late_q <= 1'b0;
    end else begin
      restart_q    <= restart_i;
      freq_en_q    <= freq_en_i;
      track_q      <= sup_state_i == NNQ_SUP_TRACK;
      track_late_q <= track_q;
    end
  end

  always_ff @(posedge clk) begin
    freq_shift_q <= freq_shift_i;
  end

  // ---------------------------------------------------------------------------
  // Sub-block term
  // ---------------------------------------------------------------------------

  acc_t fine_term;
  logic use_fine;
  logic settled_next;

  if (CFG.EN_16QAM) begin : g_fine
    localparam int unsigned FineW = 30 - GainShift;

    // Beat flags
    logic [EstimateLat:1] qam_pipe_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qam_pipe_q <= '0;
      end else begin
        qam_pipe_q <= {qam_pipe_q[EstimateLat-1:1], qam_i};
      end
    end

    // The applied-frequency phasor, the steer products and their sum lie in a
    // slice of their own. Its registered outputs break the loop from F through
    // the CORDIC and back, which the equivalence checker cannot close around
    // the wide products.
    logic signed [FineW-1:0] fine_re;
    logic signed [FineW-1:0] fine_im;
    logic                    fine_backward;

    nnq_freq_est_fine #(
        .CFG(CFG)
    ) u_fine (
        .clk       (clk),
        .rst_n     (rst_n),
        .dphi_i    (dphi_o[NNQ_PH_W-3:0]),
        .freq_en_i (freq_en_i),
        .lag_re_i  (pol_lag_re),
        .lag_im_i  (pol_lag_im),
        .fine_re_o (fine_re),
        .fine_im_o (fine_im),
        .backward_o(fine_backward)
    );

    // Term select, registered a cycle ahead of the update
    logic use_fine_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_fine_q <= 1'b0;
      end else begin
        use_fine_q <= qam_pipe_q[EstimateLat-1] && !fine_backward && settled_next;
      end
    end

    assign fine_term.re = AccW'(fine_re);
    assign fine_term.im = AccW'(fine_im);
    assign use_fine     = use_fine_q;

  end else begin : g_no_fine
    logic unused_fine;

    assign fine_term   = '0;
    assign use_fine    = 1'b0;
    assign unused_fine = settled_next ^ (^pol_lag_re) ^ (^pol_lag_im);
  end

  // ---------------------------------------------------------------------------
  // Leaky accumulator
  // ---------------------------------------------------------------------------

  acc_t                        target;
  acc_t                        target_high;
  acc_t                        target_low;
  acc_t                        freq_q;
  shift_sel_t                  shift_sel_q;
  logic       [ShiftCount-3:1] low_mask_mid_q;
  logic       [      AccW-1:0] shift_low_mask;

  // The shift is taken one clock before the update as a one-hot word, so the
  // accumulator reaches its own adder through one AND-OR level. Of the mask
  // below the shift only the middle bits have flops of their own. Its end bits
  // equal bits of the one-hot word and the rest are zero, and synthesis would
  // merge or remove such flops, which leaves the equivalence checker without
  // partners for those of the reference.
  always_ff @(posedge clk) begin
    shift_sel_q <= shift_sel_t'(1) << freq_shift_q;
    for (int j = 1; j < ShiftCount - 2; j++) begin
      low_mask_mid_q[j] <= freq_shift_q > SHIFT_W'(j);
    end
  end

  assign shift_low_mask = AccW'({shift_sel_q[ShiftCount-1], low_mask_mid_q, !shift_sel_q[0]});

  acc_t              term;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic [CountW-1:0] low_mask_next;

  always_comb begin
    term.re = AccW'(sum_q.re);
    term.im = AccW'(sum_q.im);
    if (use_fine) begin
      term = fine_term;
    end
  end

  assign target.re = term.re <<< GainShift;
  assign target.im = term.im <<< GainShift;

  // The target is not in the loop, so a plain shifter serves
  always_comb begin
    target_high = '0;
    for (int j = 0; j < ShiftCount; j++) begin
      if (shift_sel_q[j]) begin
        target_high.re = target.re >>> j;
        target_high.im = target.im >>> j;
      end
    end
    target_low.re = target.re & shift_low_mask;
    target_low.im = target.im & shift_low_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
    end else if (restart_q || !freq_en_q) begin
      freq_q <= '0;
    end else if (valid_q[EstimateLat] && !hold_q[EstimateLat]) begin
      freq_q.re <= leaky_step(
          freq_q.re, target_high.re, target_low.re, shift_sel_q, shift_low_mask
      );
      freq_q.im <= leaky_step(
          freq_q.im, target_high.im, target_low.im, shift_sel_q, shift_low_mask
      );
    end
  end

  // Updates since F was last cleared with the supervisor in TRACK in the
  // cycle before, so 16QAM waits for an F that settled on equalized symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  always_comb begin
    count_next = count_q;
    if (restart_q || !freq_en_q || !track_late_q) begin
      count_next = '0;
    end else if (valid_q[EstimateLat] && !hold_q[EstimateLat] && !(&count_q)) begin
      count_next = count_q + CountW'(1);
    end
  end

  // Settled for the update of the next cycle, with its FREQ_SHIFT
  assign low_mask_next = ~({CountW{1'b1}} << freq_shift_q);
  assign settled_next  = track_q && |(count_next & ~low_mask_next);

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
    assert (EstimateLat == SumLat + 2)
    else $fatal(1, "frequency estimate needs %0d stages, has %0d", SumLat + 2, EstimateLat);
    assert (!CFG.EN_16QAM || EstimateLat == LagLat + 3)
    else $fatal(1, "sub-block term needs %0d stages, has %0d", LagLat + 3, EstimateLat);
    assert (SumW + GainShift <= AccW)
    else $fatal(1, "scaled beat sum does not fit the accumulator");
    assert (FreqDelay >= CordicLat)
    else $fatal(1, "frequency delay is shorter than the CORDIC");
  end

  a_freq_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    !freq_en_q |=> freq_q == '0
  );

  a_freq_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    freq_en_q && !restart_q && (!valid_q[EstimateLat] || hold_q[EstimateLat]) |=> $stable(freq_q)
  );

  a_freq_restart : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_q |=> freq_q == '0
  );

  a_count_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_q || !freq_en_q || !track_late_q |=> count_q == '0
  );

  a_count_saturates : assert property (
    @(posedge clk) disable iff (!rst_n)
    &count_q && freq_en_q && track_late_q && !restart_q |=> &count_q
  );

  if (CFG.EN_16QAM) begin : g_fine_checks
    a_fine_after_settling : assert property (
      @(posedge clk) disable iff (!rst_n)
      use_fine |-> track_late_q && |(count_q & ~shift_low_mask[CountW-1:0]) &&
          g_fine.qam_pipe_q[EstimateLat] && $past(g_fine.fine_backward) == 1'b0
    );
  end
  // verilog_format: on
`endif

endmodule

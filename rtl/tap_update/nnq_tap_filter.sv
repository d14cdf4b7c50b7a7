// =============================================================================
// nnq_tap_filter.sv : accumulators and distribution of one filter
// =============================================================================

module nnq_tap_filter
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    parameter bit SPIKE = 1'b0,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned GradW = NNQ_E_W + NNQ_BFI_W + 1 + $clog2(G)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Tap write actions
    input nnq_sup_act_t                    act_i,
    input logic                            load_i,
    input nnq_tap_t     [NNQ_NUM_TAPS-1:0] load_taps_i,

    // Rebuild source, already mirrored by the source filter
    input logic                                   rebuild_en_i,
    input logic [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] source_re_i,
    input logic [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] source_im_i,

    // Gradient two cycles and configuration one cycle ahead of the write
    input logic [NNQ_NUM_TAPS-1:0][GradW-1:0] g_re_i,
    input logic [NNQ_NUM_TAPS-1:0][GradW-1:0] g_im_i,
    input logic [ NNQ_SHIFT_W-1:0]            step_acq_i,
    input logic [ NNQ_SHIFT_W-1:0]            step_trk_i,
    input logic                               leak_en_i,
    input logic [ NNQ_SHIFT_W-1:0]            leak_shift_i,

    // Gradient write and supervisor state
    input logic           grad_we_i,
    input nnq_sup_state_e state_i,

    output logic     [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] mirror_re_o,
    output logic     [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] mirror_im_o,
    output nnq_tap_t [NNQ_NUM_TAPS-1:0]                taps_o,
    output nnq_tap_t [NNQ_NUM_TAPS-1:0]                dist_o
);

  // A scaled gradient is clipped to DeltaW bits before the accumulator
  // loop. Any value past that range saturates the accumulator anyway, because
  // acc - leak stays inside the accumulator range.
  localparam int unsigned DeltaW = NNQ_ACC_W + 1;
  localparam int unsigned SumW = DeltaW + 1;
  localparam int unsigned RoundW = 2 ** NNQ_SHIFT_W;
  localparam int unsigned WideW = (GradW > DeltaW) ? GradW : DeltaW;
  localparam int unsigned LeakTop = NNQ_ACC_W - 1;
  localparam logic [NNQ_SHIFT_W-1:0] LeakLimit = NNQ_SHIFT_W'(LeakTop);

  // Rebuild reversal point range
  localparam int unsigned RevMin = 2 * NNQ_CENTER_TAP - 2;
  localparam int unsigned RevMax = 2 * NNQ_CENTER_TAP + 2;
  localparam int unsigned LastTap = NNQ_NUM_TAPS - 1;

  localparam logic signed [NNQ_ACC_W-1:0] AccOne = NNQ_ACC_W'(NNQ_TAP_ONE) <<< NNQ_ACC_FRAC_W;
  localparam logic signed [SumW-1:0] AccMax = SumW'(2 ** (NNQ_ACC_W - 1) - 1);
  localparam logic signed [SumW-1:0] AccMin = SumW'(-(2 ** (NNQ_ACC_W - 1)));

  typedef logic signed [NNQ_ACC_W-1:0] acc_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [DeltaW-1:0] delta_t;
  typedef acc_t [NNQ_NUM_TAPS-1:0] acc_row_t;
  typedef sum_t [NNQ_NUM_TAPS-1:0] sum_row_t;
  typedef logic [LeakTop:0] leak_sel_t;

  // ---------------------------------------------------------------------------
  // Reset and restart values
  // ---------------------------------------------------------------------------

  function automatic acc_row_t start_row();
    acc_row_t row;
    row = '0;
    if (SPIKE) begin
      row[NNQ_CENTER_TAP] = AccOne;
    end
    return row;
  endfunction

  function automatic nnq_tap_t [NNQ_NUM_TAPS-1:0] start_taps();
    nnq_tap_t [NNQ_NUM_TAPS-1:0] taps;
    taps = '0;
    if (SPIKE) begin
      taps[NNQ_CENTER_TAP].re = NNQ_TAP_W'(NNQ_TAP_ONE);
    end
    return taps;
  endfunction

  localparam acc_row_t StartAcc = start_row();
  localparam nnq_tap_t [NNQ_NUM_TAPS-1:0] StartTaps = start_taps();

  // ---------------------------------------------------------------------------
  // Update arithmetic
  // ---------------------------------------------------------------------------

  typedef struct packed {
    delta_t value;
    logic   round_up;
  } delta_part_t;

  // rnd(g, step) is (g >>> step) plus bit step-1 of g. That bit enters the
  // loop sum as a carry, so this stage holds no carry chain.
  function automatic delta_part_t scaled_gradient(input logic [GradW-1:0] g,
                                                  input logic [NNQ_SHIFT_W-1:0] step);
    logic signed [RoundW-1:0] wide;
    logic signed [ WideW-1:0] shifted;
    delta_part_t              part;
    wide    = RoundW'($signed(g));
    shifted = WideW'($signed(g) >>> step);
    if (shifted[WideW-1:DeltaW-1] == '0 || shifted[WideW-1:DeltaW-1] == '1) begin
      part.value = shifted[DeltaW-1:0];
    end else begin
      part.value = shifted[WideW-1] ? {1'b1, {(DeltaW - 1) {1'b0}}} : {1'b0, {(DeltaW - 1) {1'b1}}};
    end
    part.round_up = (step != '0) && wide[step-1'b1];
    return part;
  endfunction

  // The shift is held as a one-hot word, all zero with the leak disabled, so
  // the loop reads the accumulator through one AND-OR level instead of a
  // shifter. Shifts of NNQ_ACC_W - 1 and above all give the sign.
  function automatic leak_sel_t leak_select(input logic enable,
                                            input logic [NNQ_SHIFT_W-1:0] shift);
    leak_sel_t                   select;
    logic      [NNQ_SHIFT_W-1:0] position;
    select   = '0;
    position = (shift > LeakLimit) ? LeakLimit : shift;
    if (enable) begin
      select[position] = 1'b1;
    end
    return select;
  endfunction

  function automatic sum_t leakage(input acc_t acc, input leak_sel_t select);
    acc_t shifted;
    acc_t leak;
    leak = '0;
    for (int j = 0; j <= LeakTop; j++) begin
      shifted = acc >>> j;
      leak |= shifted & {NNQ_ACC_W{select[j]}};
    end
    return SumW'(leak);
  endfunction

  function automatic sum_t loop_sum(input acc_t acc, input sum_t leak, input delta_part_t delta);
    return SumW'(acc) - leak + SumW'(delta.value) + SumW'({1'b0, delta.round_up});
  endfunction

  function automatic acc_t saturate(input sum_t sum);
    if (sum[SumW-1:NNQ_ACC_W-1] == '0 || sum[SumW-1:NNQ_ACC_W-1] == '1) begin
      return sum[NNQ_ACC_W-1:0];
    end
    return sum[SumW-1] ? acc_t'(AccMin) : acc_t'(AccMax);
  endfunction

  // Negation clips -2^19 to 2^19 - 1
  function automatic acc_t negate(input acc_t value);
    return (value == acc_t'(AccMin)) ? acc_t'(AccMax) : -value;
  endfunction

  // ---------------------------------------------------------------------------
  // Scaled gradient
  // ---------------------------------------------------------------------------

  // The last register of the gradient slice sits here to keep each slice
  // output on one flop instead of the fan-out of both shifters. Both steps are
  // scaled in the next stage and the supervisor state picks one after the
  // loop sums. The state is then read in the write cycle without a shifter
  // behind it.
  logic        [NNQ_NUM_TAPS-1:0][GradW-1:0] g_re_q;
  logic        [NNQ_NUM_TAPS-1:0][GradW-1:0] g_im_q;
  delta_part_t [NNQ_NUM_TAPS-1:0]            acq_re_q;
  delta_part_t [NNQ_NUM_TAPS-1:0]            acq_im_q;
  delta_part_t [NNQ_NUM_TAPS-1:0]            trk_re_q;
  delta_part_t [NNQ_NUM_TAPS-1:0]            trk_im_q;
  leak_sel_t                                 leak_sel_q;

  always_ff @(posedge clk) begin
    g_re_q <= g_re_i;
    g_im_q <= g_im_i;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      acq_re_q[k] <= scaled_gradient(g_re_q[k], step_acq_i);
      acq_im_q[k] <= scaled_gradient(g_im_q[k], step_acq_i);
      trk_re_q[k] <= scaled_gradient(g_re_q[k], step_trk_i);
      trk_im_q[k] <= scaled_gradient(g_im_q[k], step_trk_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_sel_q <= '0;
    end else begin
      leak_sel_q <= leak_select(leak_en_i, leak_shift_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Action decode
  // ---------------------------------------------------------------------------

  // Restart, then software load, then rebuild, then re-center. Every filter
  // decodes the raw actions itself, so the action ports reach the
  // accumulators without logic between two layouts. A rebuild writes only
  // the filters with rebuild_en_i set, and the others hold.
  logic action;
  logic rebuild;
  logic recenter;
  logic track;

  assign action   = act_i.restart || load_i || act_i.rebuild || act_i.recenter;
  assign rebuild  = rebuild_en_i && !load_i && act_i.rebuild;
  assign recenter = !load_i && !act_i.rebuild && act_i.recenter;
  assign track    = state_i == NNQ_SUP_TRACK;

  // ---------------------------------------------------------------------------
  // Rebuild
  // ---------------------------------------------------------------------------

  // w[k] = m[r - k], where the source filter s sends its mirror row m,
  // conj(s) or -conj(s), on the full accumulators. Taps outside the filter
  // are taken as zero.
  acc_row_t acc_re;
  acc_row_t acc_im;
  acc_row_t rebuild_re;
  acc_row_t rebuild_im;

  always_comb begin
    rebuild_re = '0;
    rebuild_im = '0;
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      for (int r = RevMin; r <= RevMax; r++) begin
        if (r - k >= 0 && r - k <= LastTap && act_i.rebuild_r == NNQ_REV_W'(r)) begin
          rebuild_re[k] = source_re_i[r-k];
          rebuild_im[k] = source_im_i[r-k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load and re-center values
  // ---------------------------------------------------------------------------

  acc_row_t load_re;
  acc_row_t load_im;
  acc_row_t shift_re;
  acc_row_t shift_im;

  always_comb begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      load_re[k] = {load_taps_i[k].re, NNQ_ACC_FRAC_W'(0)};
      load_im[k] = {load_taps_i[k].im, NNQ_ACC_FRAC_W'(0)};
      if (act_i.recenter_up) begin
        shift_re[k] = (k == 0) ? '0 : acc_re[k-1];
        shift_im[k] = (k == 0) ? '0 : acc_im[k-1];
      end else begin
        shift_re[k] = (k == LastTap) ? '0 : acc_re[k+1];
        shift_im[k] = (k == LastTap) ? '0 : acc_im[k+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------

  sum_row_t leak_re;
  sum_row_t leak_im;
  sum_row_t sum_acq_re;
  sum_row_t sum_acq_im;
  sum_row_t sum_trk_re;
  sum_row_t sum_trk_im;
  acc_row_t next_re;
  acc_row_t next_im;
  logic     write;
  acc_row_t write_re;
  acc_row_t write_im;

  always_comb begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      leak_re[k]    = leakage(acc_re[k], leak_sel_q);
      leak_im[k]    = leakage(acc_im[k], leak_sel_q);
      sum_acq_re[k] = loop_sum(acc_re[k], leak_re[k], acq_re_q[k]);
      sum_acq_im[k] = loop_sum(acc_im[k], leak_im[k], acq_im_q[k]);
      sum_trk_re[k] = loop_sum(acc_re[k], leak_re[k], trk_re_q[k]);
      sum_trk_im[k] = loop_sum(acc_im[k], leak_im[k], trk_im_q[k]);
      next_re[k]    = track ? saturate(sum_trk_re[k]) : saturate(sum_acq_re[k]);
      next_im[k]    = track ? saturate(sum_trk_im[k]) : saturate(sum_acq_im[k]);
    end
  end

  // The action values are merged ahead of the gradient write to keep their
  // selects off the loop, with the rebuild row last because it arrives
  // latest. Any action stops the gradient write of its cycle, also in a
  // filter that it leaves as it is.
  logic take_rebuild;

  assign take_rebuild = !load_i && act_i.rebuild;
  assign write        = load_i || rebuild || recenter;
  assign write_re     = take_rebuild ? rebuild_re : (load_i ? load_re : shift_re);
  assign write_im     = take_rebuild ? rebuild_im : (load_i ? load_im : shift_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= StartAcc;
      acc_im <= '0;
    end else if (act_i.restart) begin
      acc_re <= StartAcc;
      acc_im <= '0;
    end else if (write) begin
      acc_re <= write_re;
      acc_im <= write_im;
    end else if (grad_we_i && !action) begin
      acc_re <= next_re;
      acc_im <= next_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Mirror row
  // ---------------------------------------------------------------------------

  // The saturating negation of a rebuild is formed here, behind the
  // accumulator registers, and not in the rebuilt filter. The rebuilt filter
  // then reads the row from its port without a carry chain in front of its
  // accumulators, as the port budgets between two layouts require. A
  // diagonal filter (SPIKE) is the source of the other diagonal, conj(w),
  // and a cross filter that of the other cross filter, -conj(w). The choice
  // is a parameter, because a tied port would leave a path from an input to
  // an output in the layout.
  always_comb begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      mirror_re_o[k] = SPIKE ? acc_re[k] : negate(acc_re[k]);
      mirror_im_o[k] = SPIKE ? negate(acc_im[k]) : acc_im[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Tap view and distribution register
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      taps_o[k].re = acc_re[k][NNQ_ACC_W-1:NNQ_ACC_FRAC_W];
      taps_o[k].im = acc_im[k][NNQ_ACC_W-1:NNQ_ACC_FRAC_W];
    end
  end

  // The distribution register is reset with the accumulators, so the first
  // beat after reset already sees the start taps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_o <= StartTaps;
    end else begin
      dist_o <= taps_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic     grad_lands;
  logic     grad_lands_q;
  sum_row_t sum_re_q;
  sum_row_t sum_im_q;

  assign grad_lands = grad_we_i && !action;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_lands_q <= 1'b0;
    end else begin
      grad_lands_q <= grad_lands;
    end
  end

  always_ff @(posedge clk) begin
    sum_re_q <= track ? sum_trk_re : sum_acq_re;
    sum_im_q <= track ? sum_trk_im : sum_acq_im;
  end

  initial begin
    assert (GradW <= RoundW)
    else $fatal(1, "gradient width %0d exceeds the rounding range", GradW);
  end

  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_i, rebuild, recenter}));

  a_rebuild_point :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rebuild && !act_i.restart |-> act_i.rebuild_r >= NNQ_REV_W'(RevMin) && act_i.rebuild_r <= NNQ_REV_W'(RevMax)
  );

  for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_assert_tap
    a_saturate_high :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      grad_lands_q
      |-> (sum_re_q[k] <= AccMax || acc_re[k] == acc_t'(AccMax))
       && (sum_im_q[k] <= AccMax || acc_im[k] == acc_t'(AccMax))
    );

    a_saturate_low :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      grad_lands_q
      |-> (sum_re_q[k] >= AccMin || acc_re[k] == acc_t'(AccMin))
       && (sum_im_q[k] >= AccMin || acc_im[k] == acc_t'(AccMin))
    );

    a_no_wrap :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      grad_lands_q
      |-> acc_re[k][NNQ_ACC_W-1] == sum_re_q[k][SumW-1]
       && acc_im[k][NNQ_ACC_W-1] == sum_im_q[k][SumW-1]
    );
  end
`endif

endmodule

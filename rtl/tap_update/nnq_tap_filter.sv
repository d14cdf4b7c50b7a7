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
    input logic                                   restart_i,
    input logic                                   act_i,
    input logic [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] act_re_i,
    input logic [NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] act_im_i,

    // Gradient update
    input logic                               grad_we_i,
    input logic [NNQ_NUM_TAPS-1:0][GradW-1:0] g_re_i,
    input logic [NNQ_NUM_TAPS-1:0][GradW-1:0] g_im_i,
    input logic [ NNQ_SHIFT_W-1:0]            step_i,
    input logic                               leak_en_i,
    input logic [ NNQ_SHIFT_W-1:0]            leak_shift_i,

    output nnq_tap_t [NNQ_NUM_TAPS-1:0] taps_o,
    output nnq_tap_t [NNQ_NUM_TAPS-1:0] dist_o
);

  localparam int unsigned SumW = ((GradW > NNQ_ACC_W) ? GradW : NNQ_ACC_W) + 2;
  localparam int unsigned RoundW = 2 ** NNQ_SHIFT_W;

  localparam logic signed [NNQ_ACC_W-1:0] AccOne = NNQ_ACC_W'(NNQ_TAP_ONE) <<< NNQ_ACC_FRAC_W;
  localparam logic signed [SumW-1:0] AccMax = SumW'(2 ** (NNQ_ACC_W - 1) - 1);
  localparam logic signed [SumW-1:0] AccMin = SumW'(-(2 ** (NNQ_ACC_W - 1)));

  typedef logic signed [NNQ_ACC_W-1:0] acc_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef acc_t [NNQ_NUM_TAPS-1:0] acc_row_t;
  typedef sum_t [NNQ_NUM_TAPS-1:0] sum_row_t;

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

  // rnd(g, step) is (g >>> step) plus bit step-1 of g, so the rounding
  // constant needs no carry chain of its own.
  function automatic sum_t scaled_gradient(input logic [GradW-1:0] g,
                                           input logic [NNQ_SHIFT_W-1:0] step);
    logic signed [RoundW-1:0] wide;
    logic                     round_bit;
    wide      = RoundW'($signed(g));
    round_bit = (step != '0) && wide[step-1'b1];
    return SumW'($signed(g) >>> step) + SumW'(round_bit);
  endfunction

  function automatic sum_t leakage(input acc_t acc, input logic enable,
                                   input logic [NNQ_SHIFT_W-1:0] shift);
    return enable ? SumW'(acc >>> shift) : '0;
  endfunction

  function automatic acc_t saturate(input sum_t sum);
    if (sum > AccMax) begin
      return acc_t'(AccMax);
    end else if (sum < AccMin) begin
      return acc_t'(AccMin);
    end
    return acc_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------

  acc_row_t acc_re;
  acc_row_t acc_im;
  sum_row_t sum_re;
  sum_row_t sum_im;

  always_comb begin
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      sum_re[k] = SumW'(acc_re[k]) - leakage(acc_re[k], leak_en_i, leak_shift_i) +
          scaled_gradient(g_re_i[k], step_i);
      sum_im[k] = SumW'(acc_im[k]) - leakage(acc_im[k], leak_en_i, leak_shift_i) +
          scaled_gradient(g_im_i[k], step_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= StartAcc;
      acc_im <= '0;
    end else if (restart_i) begin
      acc_re <= StartAcc;
      acc_im <= '0;
    end else if (act_i) begin
      acc_re <= act_re_i;
      acc_im <= act_im_i;
    end else if (grad_we_i) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        acc_re[k] <= saturate(sum_re[k]);
        acc_im[k] <= saturate(sum_im[k]);
      end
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

  assign grad_lands = grad_we_i && !restart_i && !act_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_lands_q <= 1'b0;
    end else begin
      grad_lands_q <= grad_lands;
    end
  end

  always_ff @(posedge clk) begin
    sum_re_q <= sum_re;
    sum_im_q <= sum_im;
  end

  initial begin
    assert (GradW <= RoundW)
    else $fatal(1, "gradient width %0d exceeds the rounding range", GradW);
  end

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

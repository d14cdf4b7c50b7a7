// =============================================================================
// nnq_tap_bank.sv : tap set of four filters and the sample phase
// =============================================================================

module nnq_tap_bank
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned GradW = NNQ_E_W + NNQ_BFI_W + 1 + $clog2(G)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Tap write actions
    input nnq_sup_act_t act_i,
    input logic         load_i,
    input nnq_tap_set_t load_set_i,

    // Gradient two cycles and configuration one cycle ahead of the write
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][GradW-1:0] g_re_i,
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][GradW-1:0] g_im_i,
    input logic [NNQ_SHIFT_W-1:0]                              step_acq_i,
    input logic [NNQ_SHIFT_W-1:0]                              step_trk_i,
    input logic                                                leak_en_i,
    input logic [NNQ_SHIFT_W-1:0]                              leak_shift_i,

    // Gradient write and supervisor state
    input logic           grad_we_i,
    input nnq_sup_state_e state_i,

    output nnq_tap_set_t  bank_o,
    output nnq_tap_dist_t dist_o
);

  typedef logic signed [NNQ_ACC_W-1:0] acc_t;
  typedef acc_t [NNQ_NUM_TAPS-1:0] acc_row_t;

  // ---------------------------------------------------------------------------
  // Action decode
  // ---------------------------------------------------------------------------

  // Restart, then software load, then rebuild, then re-center. Each filter
  // decodes the actions for its own accumulators, and this decode steps the
  // sample phase.
  logic restart;
  logic rebuild;
  logic recenter;

  assign restart  = act_i.restart;
  assign rebuild  = !act_i.restart && !load_i && act_i.rebuild;
  assign recenter = !act_i.restart && !load_i && !act_i.rebuild && act_i.recenter;

  // ---------------------------------------------------------------------------
  // Filters
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // Only the X filters are sources of a rebuild
  acc_row_t      [NNQ_FILTERS-1:0] mirror_re;
  acc_row_t      [NNQ_FILTERS-1:0] mirror_im;
  // verilator lint_on UNUSEDSIGNAL
  acc_row_t      [NNQ_FILTERS-1:0] source_re;
  acc_row_t      [NNQ_FILTERS-1:0] source_im;
  nnq_tap_bank_t                   bank_taps;
  nnq_tap_bank_t                   dist_taps;

  // wxx and wyy start as the center spike, the cross filters at zero
`ifndef SYNTHESIS
  acc_row_t      [NNQ_FILTERS-1:0] acc_re;
  acc_row_t      [NNQ_FILTERS-1:0] acc_im;
`endif

  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter
    nnq_tap_filter #(
        .CFG  (CFG),
        .SPIKE(f == NNQ_W_XX || f == NNQ_W_YY)
    ) u_filter (
        .clk             (clk),
        .rst_n           (rst_n),
        .act_i           (act_i),
        .load_i          (load_i),
        .load_taps_i     (load_set_i.taps[f]),
        .rebuild_en_i    (f == NNQ_W_YX || f == NNQ_W_YY),
        .source_re_i     (source_re[f]),
        .source_im_i     (source_im[f]),
        .g_re_i          (g_re_i[f]),
        .g_im_i          (g_im_i[f]),
        .step_acq_i      (step_acq_i),
        .step_trk_i      (step_trk_i),
        .leak_en_i       (leak_en_i),
        .leak_shift_i    (leak_shift_i),
        .grad_we_i       (grad_we_i),
        .state_i         (state_i),
        .mirror_re_o     (mirror_re[f]),
        .mirror_im_o     (mirror_im[f]),
        .taps_o          (bank_taps[f]),
        .dist_o          (dist_taps[f])
    );

`ifndef SYNTHESIS
    // The full accumulators are read only by the assertions below. They are
    // no port of the filter, which would be padded for hold in its layout.
    assign acc_re[f] = u_filter.acc_re;
    assign acc_im[f] = u_filter.acc_im;
`endif
  end

  // ---------------------------------------------------------------------------
  // Rebuild source
  // ---------------------------------------------------------------------------

  // wyy is rebuilt from conj(wxx) and wyx from -conj(wxy). The source
  // filter mirrors its row and the rebuilt filter reverses it, to keep logic
  // off the path between two filters. The X filters are not rebuilt, and
  // their source inputs are tied to zero.
  always_comb begin
    source_re           = '0;
    source_im           = '0;
    source_re[NNQ_W_YY] = mirror_re[NNQ_W_XX];
    source_im[NNQ_W_YY] = mirror_im[NNQ_W_XX];
    source_re[NNQ_W_YX] = mirror_re[NNQ_W_XY];
    source_im[NNQ_W_YX] = mirror_im[NNQ_W_XY];
  end

  // ---------------------------------------------------------------------------
  // Sample phase and slip
  // ---------------------------------------------------------------------------

  // Every re-center steps d by one, and d wraps down from 0 or up from 1
  logic      phase;
  logic      dist_phase;
  logic      wraps;
  nnq_slip_e slip;
  nnq_slip_e slip_q;
  nnq_slip_e dist_slip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else if (restart) begin
      phase <= 1'b0;
    end else if (load_i) begin
      phase <= load_set_i.phase;
    end else if (recenter) begin
      phase <= !phase;
    end
  end

  assign wraps = act_i.recenter_up ? phase : !phase;

  always_comb begin
    slip = NNQ_SLIP_NONE;
    if (recenter && wraps) begin
      slip = act_i.recenter_up ? NNQ_SLIP_REPEAT : NNQ_SLIP_SKIP;
    end
  end

  // The slip follows the set through the distribution register, so it is
  // seen with the first distributed copy of the re-centered set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_phase <= 1'b0;
      slip_q     <= NNQ_SLIP_NONE;
      dist_slip  <= NNQ_SLIP_NONE;
    end else begin
      dist_phase <= phase;
      slip_q     <= slip;
      dist_slip  <= slip_q;
    end
  end

  assign bank_o = '{taps: bank_taps, phase: phase};
  assign dist_o = '{set: '{taps: dist_taps, phase: dist_phase}, slip: dist_slip};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic               write_q;
  nnq_tap_set_t       bank_q;
  logic               bank_q_valid;
  logic         [1:0] recenter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      bank_q_valid <= 1'b0;
      recenter_q   <= '0;
    end else begin
      write_q      <= grad_we_i || restart || load_i || rebuild || recenter;
      bank_q_valid <= 1'b1;
      recenter_q   <= {recenter_q[0], recenter};
    end
  end

  always_ff @(posedge clk) begin
    bank_q <= bank_o;
  end

  a_dist_follows_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_q_valid |-> dist_o.set == bank_q);

  a_write_source :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bank_q_valid && bank_o != bank_q |-> write_q
  );

  // Accumulators expected after each action, formed here from the bank
  // before it. The formal proof of the tap update checks the same four rules.
  acc_row_t [NNQ_FILTERS-1:0] expect_re;
  acc_row_t [NNQ_FILTERS-1:0] expect_im;
  logic                       expect_phase;
  acc_row_t [NNQ_FILTERS-1:0] expect_re_q;
  acc_row_t [NNQ_FILTERS-1:0] expect_im_q;
  logic                       expect_phase_q;
  logic                       restart_q;
  logic                       load_q;
  logic                       rebuild_q;
  logic                       recenter_done_q;

  localparam acc_t AccMax = {1'b0, {(NNQ_ACC_W - 1) {1'b1}}};
  localparam acc_t AccMin = {1'b1, {(NNQ_ACC_W - 1) {1'b0}}};

  function automatic acc_t negate_sat(input acc_t value);
    return (value == AccMin) ? AccMax : acc_t'(-value);
  endfunction

  always_comb begin
    int source;

    source       = 0;
    expect_re    = acc_re;
    expect_im    = acc_im;
    expect_phase = phase;
    if (restart) begin
      expect_re                           = '0;
      expect_im                           = '0;
      expect_re[NNQ_W_XX][NNQ_CENTER_TAP] = acc_t'(NNQ_TAP_ONE << NNQ_ACC_FRAC_W);
      expect_re[NNQ_W_YY][NNQ_CENTER_TAP] = acc_t'(NNQ_TAP_ONE << NNQ_ACC_FRAC_W);
      expect_phase                        = 1'b0;
    end else if (load_i) begin
      for (int f = 0; f < NNQ_FILTERS; f++) begin
        for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
          expect_re[f][k] = acc_t'(signed'(load_set_i.taps[f][k].re)) <<< NNQ_ACC_FRAC_W;
          expect_im[f][k] = acc_t'(signed'(load_set_i.taps[f][k].im)) <<< NNQ_ACC_FRAC_W;
        end
      end
      expect_phase = load_set_i.phase;
    end else if (rebuild) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        source = int'(act_i.rebuild_r) - k;
        if (source >= 0 && source < NNQ_NUM_TAPS) begin
          expect_re[NNQ_W_YY][k] = acc_re[NNQ_W_XX][source];
          expect_im[NNQ_W_YY][k] = negate_sat(acc_im[NNQ_W_XX][source]);
          expect_re[NNQ_W_YX][k] = negate_sat(acc_re[NNQ_W_XY][source]);
          expect_im[NNQ_W_YX][k] = acc_im[NNQ_W_XY][source];
        end else begin
          expect_re[NNQ_W_YY][k] = '0;
          expect_im[NNQ_W_YY][k] = '0;
          expect_re[NNQ_W_YX][k] = '0;
          expect_im[NNQ_W_YX][k] = '0;
        end
      end
    end else if (recenter) begin
      for (int f = 0; f < NNQ_FILTERS; f++) begin
        for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
          source = act_i.recenter_up ? k - 1 : k + 1;
          expect_re[f][k] = (source >= 0 && source < NNQ_NUM_TAPS) ? acc_re[f][source] : '0;
          expect_im[f][k] = (source >= 0 && source < NNQ_NUM_TAPS) ? acc_im[f][source] : '0;
        end
      end
      expect_phase = !phase;
    end
  end

  always_ff @(posedge clk) begin
    expect_re_q    <= expect_re;
    expect_im_q    <= expect_im;
    expect_phase_q <= expect_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q       <= 1'b0;
      load_q          <= 1'b0;
      rebuild_q       <= 1'b0;
      recenter_done_q <= 1'b0;
    end else begin
      restart_q       <= restart;
      load_q          <= !restart && load_i;
      rebuild_q       <= rebuild;
      recenter_done_q <= recenter;
    end
  end

  // The set after an action is the action's own, so no gradient landed with it
  a_restart_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_q |-> acc_re == expect_re_q && acc_im == expect_im_q && phase == expect_phase_q
  );

  a_load_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    load_q |-> acc_re == expect_re_q && acc_im == expect_im_q && phase == expect_phase_q
  );

  a_rebuild_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    rebuild_q |-> acc_re == expect_re_q && acc_im == expect_im_q && phase == expect_phase_q
  );

  a_recenter_set :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    recenter_done_q |-> acc_re == expect_re_q && acc_im == expect_im_q && phase == expect_phase_q
  );

  a_slip_from_recenter :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    dist_o.slip != NNQ_SLIP_NONE |-> recenter_q[1] && dist_o.set.phase == (dist_o.slip == NNQ_SLIP_SKIP)
  );
`endif

endmodule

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
    input logic                                                    restart_i,
    input logic                                                    act_i,
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] act_re_i,
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] act_im_i,
    input logic                                                    act_phase_i,

    // Gradient update
    input logic                                                grad_we_i,
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][GradW-1:0] g_re_i,
    input logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][GradW-1:0] g_im_i,
    input logic [NNQ_SHIFT_W-1:0]                              step_i,
    input logic                                                leak_en_i,
    input logic [NNQ_SHIFT_W-1:0]                              leak_shift_i,

    output nnq_tap_set_t bank_o,
    output nnq_tap_set_t dist_o
);

  // ---------------------------------------------------------------------------
  // Filters
  // ---------------------------------------------------------------------------

  nnq_tap_bank_t bank_taps;
  nnq_tap_bank_t dist_taps;

  // wxx and wyy start as the center spike, the cross filters at zero
  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter
    nnq_tap_filter #(
        .CFG  (CFG),
        .SPIKE(f == NNQ_W_XX || f == NNQ_W_YY)
    ) u_filter (
        .clk         (clk),
        .rst_n       (rst_n),
        .restart_i   (restart_i),
        .act_i       (act_i),
        .act_re_i    (act_re_i[f]),
        .act_im_i    (act_im_i[f]),
        .grad_we_i   (grad_we_i),
        .g_re_i      (g_re_i[f]),
        .g_im_i      (g_im_i[f]),
        .step_i      (step_i),
        .leak_en_i   (leak_en_i),
        .leak_shift_i(leak_shift_i),
        .taps_o      (bank_taps[f]),
        .dist_o      (dist_taps[f])
    );
  end

  // ---------------------------------------------------------------------------
  // Sample phase
  // ---------------------------------------------------------------------------

  logic phase;
  logic dist_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else if (restart_i) begin
      phase <= 1'b0;
    end else if (act_i) begin
      phase <= act_phase_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_phase <= 1'b0;
    end else begin
      dist_phase <= phase;
    end
  end

  assign bank_o = '{taps: bank_taps, phase: phase};
  assign dist_o = '{taps: dist_taps, phase: dist_phase};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic         write_q;
  nnq_tap_set_t bank_q;
  logic         bank_q_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      bank_q_valid <= 1'b0;
    end else begin
      write_q      <= grad_we_i || restart_i || act_i;
      bank_q_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    bank_q <= bank_o;
  end

  a_dist_follows_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_q_valid |-> dist_o == bank_q);

  a_write_source :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    bank_q_valid && bank_o != bank_q |-> write_q
  );
`endif

endmodule

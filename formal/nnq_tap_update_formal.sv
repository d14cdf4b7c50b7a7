// =============================================================================
// nnq_tap_update_formal.sv : proof harness of tap writes against gradients
// =============================================================================

module nnq_tap_update_formal
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_LAYOUT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P,
    localparam int unsigned G = CFG.GRAD_SYMS
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic           [NNQ_LANES-1:0][S+NNQ_HIST_BF-1:0][NNQ_BFI_W-1:0] window_i,
    input nnq_tag_t                                                         window_tag_i,
    input nnq_e_t         [ NNQ_POLS-1:0][            G-1:0]                e_i,
    input nnq_tag_t                                                         e_tag_i,
    input nnq_rcfg_t                                                        rcfg_i,
    input nnq_sup_state_e                                                   sup_state_i,
    input nnq_sup_act_t                                                     act_i,
    input logic                                                             load_req_i,
    input nnq_tap_set_t                                                     load_set_i
);

  nnq_tap_set_t  bank;
  nnq_tap_dist_t distributed;

  nnq_tap_update #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_i    (window_i),
      .window_tag_i(window_tag_i),
      .e_i         (e_i),
      .e_tag_i     (e_tag_i),
      .rcfg_i      (rcfg_i),
      .sup_state_i (sup_state_i),
      .act_i       (act_i),
      .load_req_i  (load_req_i),
      .load_set_i  (load_set_i),
      .bank_o      (bank),
      .dist_o      (distributed)
  );

  // ---------------------------------------------------------------------------
  // Reset set
  // ---------------------------------------------------------------------------

  nnq_tap_set_t spike;

  always_comb begin
    spike = '0;
    spike.taps[NNQ_W_XX][NNQ_CENTER_TAP].re = NNQ_TAP_W'(NNQ_TAP_ONE);
    spike.taps[NNQ_W_YY][NNQ_CENTER_TAP].re = NNQ_TAP_W'(NNQ_TAP_ONE);
  end

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  logic         started_q = 1'b0;
  logic         restart_q;
  logic         load_q;
  logic         rebuild_q;
  logic         recenter_q;
  nnq_sup_act_t act_q;
  nnq_tap_set_t load_set_q;
  nnq_tap_set_t bank_q;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    load_set_q <= load_set_i;
    bank_q     <= bank;
    act_q      <= act_i;
  end

  // Restart, then software load, then rebuild, then re-center
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q  <= 1'b0;
      load_q     <= 1'b0;
      rebuild_q  <= 1'b0;
      recenter_q <= 1'b0;
    end else begin
      restart_q  <= act_i.restart;
      load_q     <= !act_i.restart && load_req_i;
      rebuild_q  <= !act_i.restart && !load_req_i && act_i.rebuild;
      recenter_q <= !act_i.restart && !load_req_i && !act_i.rebuild && act_i.recenter;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected taps after a rebuild or a re-center
  // ---------------------------------------------------------------------------

  // A rebuild keeps the X filters and the phase. Of the rebuilt Y filters, the
  // real part of wyy and the imaginary part of wyx copy an X tap exactly. The
  // other parts are negated on the full accumulator, so the visible tap is -t
  // or ~t of the source tap t, as the fraction bits below t decide. ~t also
  // covers the clipped negation of the most negative accumulator.
  function automatic logic negated(input logic [NNQ_TAP_W-1:0] value,
                                   input logic [NNQ_TAP_W-1:0] source);
    return value == NNQ_TAP_W'(-source) || value == ~source;
  endfunction

  logic rebuild_ok;
  logic recenter_ok;

  always_comb begin
    int source;

    rebuild_ok = (bank.taps[NNQ_W_XX] == bank_q.taps[NNQ_W_XX])
              && (bank.taps[NNQ_W_XY] == bank_q.taps[NNQ_W_XY])
              && (bank.phase == bank_q.phase);
    for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
      source = int'(act_q.rebuild_r) - k;
      if (source >= 0 && source < NNQ_NUM_TAPS) begin
        rebuild_ok &= (bank.taps[NNQ_W_YY][k].re == bank_q.taps[NNQ_W_XX][source].re)
                   && (bank.taps[NNQ_W_YX][k].im == bank_q.taps[NNQ_W_XY][source].im);
        rebuild_ok &= negated(bank.taps[NNQ_W_YY][k].im, bank_q.taps[NNQ_W_XX][source].im);
        rebuild_ok &= negated(bank.taps[NNQ_W_YX][k].re, bank_q.taps[NNQ_W_XY][source].re);
      end else begin
        rebuild_ok &= (bank.taps[NNQ_W_YY][k] == '0) && (bank.taps[NNQ_W_YX][k] == '0);
      end
    end

    recenter_ok = (bank.phase != bank_q.phase);
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        source = act_q.recenter_up ? k - 1 : k + 1;
        if (source >= 0 && source < NNQ_NUM_TAPS) begin
          recenter_ok &= (bank.taps[f][k] == bank_q.taps[f][source]);
        end else begin
          recenter_ok &= (bank.taps[f][k] == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  assume property (@(posedge clk) started_q || !rst_n);
  assume property (@(posedge clk) !started_q || rst_n);
  assume property (@(posedge clk) !act_i.rebuild || (act_i.rebuild_r >= 5'd12 && act_i.rebuild_r <= 5'd16));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The bank after an action is the action's set alone, so no gradient was
  // written in the cycle of the action.
  assert property (@(posedge clk) !rst_n || !restart_q || bank == spike);
  assert property (@(posedge clk) !rst_n || !load_q || bank == load_set_q);
  assert property (@(posedge clk) !rst_n || !rebuild_q || rebuild_ok);
  assert property (@(posedge clk) !rst_n || !recenter_q || recenter_ok);

endmodule

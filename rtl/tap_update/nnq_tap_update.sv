// =============================================================================
// nnq_tap_update.sv : block-gradient tap update and tap write actions
// =============================================================================

module nnq_tap_update
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned S = 2 * P,
    localparam int unsigned G = CFG.GRAD_SYMS
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // Tags and configuration carry fields that belong to other units
    input logic           [NNQ_LANES-1:0][S+NNQ_HIST_BF-1:0][NNQ_BFI_W-1:0] window_i,
    input nnq_tag_t                                                         window_tag_i,
    input nnq_e_t         [ NNQ_POLS-1:0][            G-1:0]                e_i,
    input nnq_tag_t                                                         e_tag_i,
    input nnq_rcfg_t                                                        rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input nnq_sup_state_e                                                   sup_state_i,

    input nnq_sup_act_t act_i,
    input logic         load_req_i,
    input nnq_tap_set_t load_set_i,

    output nnq_tap_set_t  bank_o,
    output nnq_tap_dist_t dist_o
);

  // ---------------------------------------------------------------------------
  // Beat timing, in cycles after the beat reaches the ADC ports
  // ---------------------------------------------------------------------------

  // Error unit depth, t + 14 to t + 18
  localparam int unsigned ErrorLat = 4;
  localparam int unsigned WindowOfs = NNQ_LAT_ING + 1;
  localparam int unsigned WindowTagOfs = WindowOfs + 1;
  localparam int unsigned ErrorOfs = NNQ_LAT_ING + NNQ_LAT_BF + ErrorLat;
  localparam int unsigned WriteOfs = NNQ_LAT_ING + NNQ_D_UPD - 1;
  localparam int unsigned ScaleOfs = WriteOfs - 1;
  localparam int unsigned WindowDelay = ErrorOfs - WindowOfs;
  localparam int unsigned WindowStages = WindowDelay - 1;
  localparam int unsigned SelectStages = WindowStages - 1;
  localparam int unsigned GradPad = ScaleOfs - ErrorOfs - 3;
  localparam int unsigned ValidDelay = WriteOfs - ErrorOfs;
  localparam int unsigned DiscardW = $clog2(NNQ_D_UPD);

  localparam int unsigned WinLen = S + NNQ_HIST_BF;
  localparam int unsigned GradW = NNQ_E_W + NNQ_BFI_W + 1 + $clog2(G);

  // Each filter is cut into tap groups, so a slice of the P = 4 build can be
  // laid out alone.
  localparam int unsigned SliceTaps = 8;
  localparam int unsigned SliceGroups = (NNQ_NUM_TAPS + SliceTaps - 1) / SliceTaps;

  typedef logic [NNQ_LANES-1:0][WinLen-1:0][NNQ_BFI_W-1:0] window_t;
  typedef logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][GradW-1:0] grad_bank_t;
  typedef logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][NNQ_ACC_W-1:0] acc_bank_t;

  typedef struct packed {
    nnq_grad_pos_t grad_pos;
    logic          phase;
  } select_t;

  // ---------------------------------------------------------------------------
  // Window delay and selection
  // ---------------------------------------------------------------------------

  // The raw window is delayed rather than the selected slots, which is the
  // smaller register set in every build. The selector holds the last stage
  // of the delay. The window tag arrives one clock after its window, so its
  // delay is one stage shorter.
  window_t window_q[WindowStages];
  select_t select_q[SelectStages];

  always_ff @(posedge clk) begin
    window_q[0] <= window_i;
    select_q[0] <= '{grad_pos: window_tag_i.grad_pos, phase: window_tag_i.phase};
    for (int i = 1; i < WindowStages; i++) begin
      window_q[i] <= window_q[i-1];
    end
    for (int i = 1; i < SelectStages; i++) begin
      select_q[i] <= select_q[i-1];
    end
  end

  logic [NNQ_LANES-1:0][G-1:0][NNQ_NUM_TAPS-1:0][NNQ_BFI_W-1:0] samples;

  nnq_grad_select #(
      .CFG(CFG)
  ) u_select (
      .clk       (clk),
      .window_i  (window_q[WindowStages-1]),
      .grad_pos_i(select_q[SelectStages-1].grad_pos),
      .phase_i   (select_q[SelectStages-1].phase),
      .samples_o (samples)
  );

  // ---------------------------------------------------------------------------
  // Gradient slices
  // ---------------------------------------------------------------------------

  grad_bank_t g_re;
  grad_bank_t g_im;

  // Filter wab takes the output a errors and the input b samples
  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter
    localparam int unsigned OutPol = f / 2;
    localparam int unsigned InPol = f % 2;

    for (genvar group = 0; group < SliceGroups; group++) begin : g_group
      localparam int unsigned First = group * SliceTaps;
      localparam int unsigned Taps =
          (First + SliceTaps > NNQ_NUM_TAPS) ? NNQ_NUM_TAPS - First : SliceTaps;

      logic [   G-1:0][ Taps-1:0][NNQ_BFI_W-1:0] sample_re;
      logic [   G-1:0][ Taps-1:0][NNQ_BFI_W-1:0] sample_im;
      logic [Taps-1:0][GradW-1:0]                part_re;
      logic [Taps-1:0][GradW-1:0]                part_im;

      always_comb begin
        for (int j = 0; j < G; j++) begin
          for (int k = 0; k < Taps; k++) begin
            sample_re[j][k] = samples[2*InPol][j][First+k];
            sample_im[j][k] = samples[2*InPol+1][j][First+k];
          end
        end
      end

      nnq_grad_slice #(
          .CFG (CFG),
          .TAPS(Taps),
          .PAD (GradPad)
      ) u_slice (
          .clk        (clk),
          .e_i        (e_i[OutPol]),
          .sample_re_i(sample_re),
          .sample_im_i(sample_im),
          .g_re_o     (part_re),
          .g_im_o     (part_im)
      );

      for (genvar k = 0; k < Taps; k++) begin : g_tap
        assign g_re[f][First+k] = part_re[k];
        assign g_im[f][First+k] = part_im[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat valid at the write cycle
  // ---------------------------------------------------------------------------

  // A beat held by the ingest counts as not valid here
  logic [ValidDelay-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ValidDelay-2:0], e_tag_i.valid && !e_tag_i.hold};
    end
  end

  // ---------------------------------------------------------------------------
  // Tap write actions
  // ---------------------------------------------------------------------------

  // The filters sort out the priority among the actions, and any of them
  // stops the gradient write of its own cycle there.
  logic act_any;

  assign act_any = act_i.restart || load_req_i || act_i.rebuild || act_i.recenter;

  // ---------------------------------------------------------------------------
  // Discard window
  // ---------------------------------------------------------------------------

  // Every gradient written within NNQ_D_UPD cycles of an action, the action's
  // own cycle included, comes from a beat filtered with the old taps. The
  // filters drop the gradient of the action's own cycle themselves, so the
  // write enable below comes from registers alone.
  logic [DiscardW-1:0] discard_cnt;
  logic                discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_cnt <= '0;
    end else if (act_any) begin
      discard_cnt <= DiscardW'(NNQ_D_UPD - 1);
    end else if (discard_cnt != '0) begin
      discard_cnt <= discard_cnt - 1'b1;
    end
  end

  assign discard = discard_cnt != '0;

  // ---------------------------------------------------------------------------
  // Gradient write
  // ---------------------------------------------------------------------------

  // FREEZE, the steps and the leak are taken one cycle ahead of the write,
  // in the cycle the gradient is scaled. The supervisor state is taken in the
  // write cycle itself, inside each filter.
  logic freeze_q;
  logic grad_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_q <= 1'b0;
    end else begin
      freeze_q <= rcfg_i.freeze;
    end
  end

  assign grad_we = valid_q[ValidDelay-1] && !freeze_q && !discard;

  nnq_tap_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .act_i       (act_i),
      .load_i      (load_req_i),
      .load_set_i  (load_set_i),
      .g_re_i      (g_re),
      .g_im_i      (g_im),
      .step_acq_i  (rcfg_i.step_acq),
      .step_trk_i  (rcfg_i.step_trk),
      .leak_en_i   (rcfg_i.leak_en),
      .leak_shift_i(rcfg_i.leak_shift),
      .grad_we_i   (grad_we),
      .state_i     (sup_state_i),
      .bank_o      (bank_o),
      .dist_o      (dist_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (WindowStages >= 2 && ValidDelay >= 2 && ScaleOfs >= ErrorOfs + 3)
    else $fatal(1, "tap update pipeline does not fit the loop delay %0d", NNQ_D_UPD);
  end

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_req_i |=> !load_req_i);

  // Beat history for the alignment checks
  localparam int unsigned HistLen = WriteOfs - WindowTagOfs;

  logic    [HistLen-1:0] window_valid_hist;
  logic                  act_q;
  logic                  phase_expect_q;
  logic                  next_phase;
  select_t               select_last_q;

  always_comb begin
    if (act_i.restart) begin
      next_phase = 1'b0;
    end else if (load_req_i) begin
      next_phase = load_set_i.phase;
    end else if (act_i.rebuild) begin
      next_phase = bank_o.phase;
    end else begin
      next_phase = !bank_o.phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_hist <= '0;
      act_q             <= 1'b0;
      phase_expect_q    <= 1'b0;
    end else begin
      window_valid_hist <= {window_valid_hist[HistLen-2:0], window_tag_i.valid};
      act_q             <= act_any;
      phase_expect_q    <= next_phase;
    end
  end

  // Selection of the window held in the selector
  always_ff @(posedge clk) begin
    select_last_q <= select_q[SelectStages-1];
  end


  a_tag_align :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    e_tag_i.valid
    |-> window_valid_hist[ErrorOfs-WindowTagOfs-1]
     && e_tag_i.grad_pos == select_last_q.grad_pos
     && e_tag_i.phase == select_last_q.phase
  );

  a_discard_window :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    act_any |=> !grad_we [* NNQ_D_UPD - 1]
  );

  a_loop_delay :
  assert property (@(posedge clk) disable iff (!rst_n) grad_we |-> window_valid_hist[HistLen-1]);

  a_action_lands :
  assert property (@(posedge clk) disable iff (!rst_n) act_q |-> bank_o.phase == phase_expect_q);
`endif

endmodule

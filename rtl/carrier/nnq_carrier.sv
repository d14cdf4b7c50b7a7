// =============================================================================
// nnq_carrier.sv : carrier frequency and phase recovery
// =============================================================================

module nnq_carrier
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P   = CFG.SYMS_PER_CLK
) (
    input  logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t         [NNQ_POLS-1:0][P-1:0] y_i,
    input  nnq_tag_t                             tag_i,
    input  logic                                 restart_i,
    input  nnq_sup_state_e                       sup_state_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the carrier fields of the shared configuration are read here
    input  nnq_rcfg_t                            rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output nnq_soft_t      [NNQ_POLS-1:0][P-1:0] soft_o,
    output nnq_tag_t                             tag_o
);

  localparam int unsigned B = CFG.SUBBLOCK;
  localparam int unsigned NumSub = P / B;
  localparam int unsigned ThetaW = NNQ_PH_W - 2;

  // ---------------------------------------------------------------------------
  // Stage map, in clocks after the beat reaches y_i
  // ---------------------------------------------------------------------------

  localparam int unsigned NcoLat = 3;
  localparam int unsigned TableIndexW = 10;
  localparam int unsigned RotLat = 4;
  localparam int unsigned PhaseEstLat = 20;
  localparam int unsigned UnwrapLat = 2;
  localparam int unsigned StageY1 = NcoLat + RotLat;
  localparam int unsigned StageTheta = StageY1 + PhaseEstLat;
  localparam int unsigned StagePsi = StageTheta + UnwrapLat;
  localparam int unsigned StageY2 = StagePsi + RotLat;
  localparam int unsigned StageSoft = StageY2 + 1;
  localparam int unsigned OutPad = NNQ_LAT_CR - StageSoft;

  localparam int SoftMax = 2 ** (NNQ_SOFT_W - 1) - 1;
  localparam int SoftMin = -(2 ** (NNQ_SOFT_W - 1));

  typedef nnq_y_t [NNQ_POLS-1:0][P-1:0] beat_t;
  typedef nnq_soft_t [NNQ_POLS-1:0][P-1:0] soft_beat_t;

  function automatic logic signed [NNQ_SOFT_W-1:0] sat_soft(logic signed [NNQ_Y_W-1:0] value);
    if (value > NNQ_Y_W'(SoftMax)) begin
      return NNQ_SOFT_W'(SoftMax);
    end else if (value < NNQ_Y_W'(SoftMin)) begin
      return NNQ_SOFT_W'(SoftMin);
    end
    return NNQ_SOFT_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Tag and mode pipeline
  // ---------------------------------------------------------------------------

  nnq_tag_t tag_q   [1:NNQ_LAT_CR];
  logic     bypass_q[   1:StageY2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= NNQ_LAT_CR; k++) begin
        tag_q[k] <= '0;
      end
      for (int k = 1; k <= StageY2; k++) begin
        bypass_q[k] <= 1'b0;
      end
    end else begin
      tag_q[1]    <= tag_i;
      bypass_q[1] <= rcfg_i.cr_bypass;
      for (int k = 2; k <= NNQ_LAT_CR; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
      for (int k = 2; k <= StageY2; k++) begin
        bypass_q[k] <= bypass_q[k-1];
      end
    end
  end

  assign tag_o = tag_q[NNQ_LAT_CR];

  // ---------------------------------------------------------------------------
  // Frequency estimate and NCO
  // ---------------------------------------------------------------------------

  logic signed [NNQ_PH_W-1:0]                  dphi;
  logic        [       P-1:0][   NNQ_PH_W-1:0] nco_phase;
  logic        [       P-1:0][TableIndexW-1:0] nco_index4;

  nnq_freq_est #(
      .CFG(CFG)
  ) u_freq_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .y_i         (y_i),
      .valid_i     (tag_i.valid),
      .hold_i      (tag_i.hold),
      .qam_i       (tag_i.fmt == NNQ_FMT_16QAM),
      .th12_i      (rcfg_i.rde_th12),
      .th23_i      (rcfg_i.rde_th23),
      .first_i     (tag_i.first),
      .index4_i    (nco_index4),
      .restart_i   (restart_i),
      .sup_state_i (sup_state_i),
      .freq_en_i   (rcfg_i.freq_en),
      .freq_shift_i(rcfg_i.freq_shift),
      .dphi_o      (dphi)
  );

  nnq_nco #(
      .CFG(CFG)
  ) u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_i  (tag_i.valid),
      .slip_i   (tag_i.slip),
      .restart_i(restart_i),
      .freq_en_i(rcfg_i.freq_en),
      .dphi_i   (dphi),
      .phase_o  (nco_phase),
      .index4_o (nco_index4)
  );

  // ---------------------------------------------------------------------------
  // Frequency derotation
  // ---------------------------------------------------------------------------

  beat_t                        y_nco;
  beat_t                        y_late;
  beat_t                        y1;
  nnq_y_t [P-1:0][NNQ_POLS-1:0] freq_rot_in;
  nnq_y_t [P-1:0][NNQ_POLS-1:0] freq_rot_out;

  nnq_carrier_delay #(
      .data_t(beat_t),
      .DEPTH (NcoLat),
      .RESET (1'b0)
  ) u_delay_nco (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(y_i),
      .data_o(y_nco)
  );

  nnq_carrier_delay #(
      .data_t(beat_t),
      .DEPTH (RotLat),
      .RESET (1'b0)
  ) u_delay_late (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(y_nco),
      .data_o(y_late)
  );

  // Both polarizations share one table lookup per symbol time
  for (genvar n = 0; n < P; n++) begin : g_freq_rot
    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
      assign freq_rot_in[n][pol] = y_nco[pol][n];
      assign y1[pol][n]          = freq_rot_out[n][pol];
    end
  end

  nnq_rotator #(
      .NUM_PHASES(P),
      .GROUP     (NNQ_POLS)
  ) u_freq_rotator (
      .clk    (clk),
      .y_i    (freq_rot_in),
      .phase_i(nco_phase),
      .y_o    (freq_rot_out)
  );

  // ---------------------------------------------------------------------------
  // Phase estimate and unwrap
  // ---------------------------------------------------------------------------

  logic [NNQ_POLS-1:0][NumSub-1:0][  ThetaW-1:0] theta_vv;
  logic [NNQ_POLS-1:0][NumSub-1:0][  ThetaW-1:0] theta;
  logic [NNQ_POLS-1:0][NumSub-1:0][NNQ_PH_W-1:0] psi;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_phase
    nnq_phase_vv #(
        .CFG    (CFG),
        .LATENCY(PhaseEstLat)
    ) u_phase_vv (
        .clk    (clk),
        .rst_n  (rst_n),
        .y_i    (y1[pol]),
        .theta_o(theta_vv[pol])
    );
  end

  if (CFG.EN_16QAM) begin : g_search
    localparam int unsigned ScaleW = $bits(rcfg_i.qam_scale);

    logic [NNQ_POLS-1:0][NumSub-1:0][ThetaW-1:0] theta_bps;
    logic [  ScaleW-1:0]                         scale_q   [1:StageY1];

    // QAM_SCALE travels with the beat from the unit's input
    always_ff @(posedge clk) begin
      scale_q[1] <= rcfg_i.qam_scale;
      for (int k = 2; k <= StageY1; k++) begin
        scale_q[k] <= scale_q[k-1];
      end
    end

    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_pol
      nnq_phase_bps #(
          .CFG    (CFG),
          .LATENCY(PhaseEstLat)
      ) u_phase_bps (
          .clk      (clk),
          .rst_n    (rst_n),
          .y_i      (y1[pol]),
          .valid_i  (tag_q[StageY1].valid),
          .first_i  (tag_q[StageY1].first),
          .restart_i(restart_i),
          .scale_i  (scale_q[StageY1]),
          .theta_o  (theta_bps[pol])
      );
    end

    assign theta = tag_q[StageTheta].fmt == NNQ_FMT_16QAM ? theta_bps : theta_vv;

  end else begin : g_no_search
    assign theta = theta_vv;
  end

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_unwrap
    nnq_unwrap #(
        .NUM_SUB(NumSub)
    ) u_unwrap (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid_i  (tag_q[StageTheta].valid),
        .restart_i(restart_i),
        .theta_i  (theta[pol]),
        .psi_o    (psi[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Symbols waiting for the phase
  // ---------------------------------------------------------------------------

  // A bypassed beat carries its input symbols in place of y1, so one delay
  // line serves both modes
  beat_t carry_d;
  beat_t carry_rot;
  beat_t carry_out;

  assign carry_d = bypass_q[StageY1] ? y_late : y1;

  nnq_carrier_delay #(
      .data_t(beat_t),
      .DEPTH (StagePsi - StageY1),
      .RESET (1'b0)
  ) u_delay_carry (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(carry_d),
      .data_o(carry_rot)
  );

  nnq_carrier_delay #(
      .data_t(beat_t),
      .DEPTH (RotLat),
      .RESET (1'b0)
  ) u_delay_out (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(carry_rot),
      .data_o(carry_out)
  );

  // ---------------------------------------------------------------------------
  // Phase rotation
  // ---------------------------------------------------------------------------

  nnq_y_t [NNQ_POLS*NumSub-1:0][       B-1:0] phase_rot_in;
  nnq_y_t [NNQ_POLS*NumSub-1:0][       B-1:0] phase_rot_out;
  logic   [NNQ_POLS*NumSub-1:0][NNQ_PH_W-1:0] phase_rot_phase;
  beat_t                                      y2;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_phase_rot
    for (genvar s = 0; s < NumSub; s++) begin : g_sub
      assign phase_rot_phase[pol*NumSub+s] = psi[pol][s];
      for (genvar j = 0; j < B; j++) begin : g_sym
        assign phase_rot_in[pol*NumSub+s][j] = carry_rot[pol][s*B+j];
        assign y2[pol][s*B+j]                = phase_rot_out[pol*NumSub+s][j];
      end
    end
  end

  nnq_rotator #(
      .NUM_PHASES(NNQ_POLS * NumSub),
      .GROUP     (B)
  ) u_phase_rotator (
      .clk    (clk),
      .y_i    (phase_rot_in),
      .phase_i(phase_rot_phase),
      .y_o    (phase_rot_out)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  soft_beat_t soft_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        if (bypass_q[StageY2]) begin
          soft_q[pol][n].re <= sat_soft(carry_out[pol][n].re);
          soft_q[pol][n].im <= sat_soft(carry_out[pol][n].im);
        end else begin
          soft_q[pol][n].re <= sat_soft(y2[pol][n].re);
          soft_q[pol][n].im <= sat_soft(y2[pol][n].im);
        end
      end
    end
  end

  nnq_carrier_delay #(
      .data_t(soft_beat_t),
      .DEPTH (OutPad),
      .RESET (1'b0)
  ) u_delay_soft (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(soft_q),
      .data_o(soft_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (B > 0 && P % B == 0)
    else $fatal(1, "sub-block length %0d does not divide %0d symbols", B, P);
    assert (StageSoft <= NNQ_LAT_CR)
    else $fatal(1, "carrier stages %0d exceed the latency %0d", StageSoft, NNQ_LAT_CR);
  end

  localparam int unsigned AgeW = $clog2(NNQ_LAT_CR + 2);

  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q <= AgeW'(NNQ_LAT_CR)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // verilator lint_off TICKCOUNT
  // The latency checks look back over the whole pipeline
  a_tag_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    age_q >= AgeW'(NNQ_LAT_CR) |-> tag_o == $past(tag_i, NNQ_LAT_CR)
  );

  a_bypass_carried : assert property (
    @(posedge clk) disable iff (!rst_n)
    age_q >= AgeW'(StageY2) |-> bypass_q[StageY2] == $past(rcfg_i.cr_bypass, StageY2)
  );
  // verilator lint_on TICKCOUNT

  a_tag_reset : assert property (
    @(posedge clk) disable iff (!rst_n)
    age_q < AgeW'(NNQ_LAT_CR) |-> !tag_o.valid
  );
  // verilog_format: on
`endif

endmodule

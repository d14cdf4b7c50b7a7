// =============================================================================
// nnq_sup_beat.sv : per-beat output powers and X-Y correlations
// =============================================================================

module nnq_sup_beat
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    parameter int unsigned DISP_SHIFT = 5,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned G = CFG.GRAD_SYMS,
    localparam int unsigned Lags = 5,
    localparam int unsigned PowW = 2 * NNQ_Y_W + $clog2(G),
    localparam int unsigned CorrW = 2 * NNQ_Y_W + 1 + $clog2(G),
    localparam int unsigned QuadW = 2 * (2 * NNQ_Y_W - DISP_SHIFT) + $clog2(G)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input nnq_y_t   [NNQ_POLS-1:0][P-1:0] y_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the gradient positions, the format and the valid are read
    input nnq_tag_t                       y_tag_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [PowW-1:0]            px_o,
    output logic [PowW-1:0]            py_o,
    output logic [Lags-1:0][CorrW-1:0] corr_re_o,
    output logic [Lags-1:0][CorrW-1:0] corr_im_o,
    output logic                       valid_o,

    // Squared powers, one cycle late
    output logic [QuadW-1:0] qx_o,
    output logic [QuadW-1:0] qy_o,
    output logic             qam_o
);

  // ---------------------------------------------------------------------------
  // Widths and pipeline depth
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxLag = Lags / 2;
  localparam int unsigned ProdW = 2 * NNQ_Y_W;
  localparam int unsigned TermPowW = ProdW;
  localparam int unsigned TermCorrW = ProdW + 1;
  localparam int unsigned TreeLat = $clog2(G);

  // Select, multiply and add take one stage each before the tree
  localparam int unsigned Depth = NNQ_SUP_SEEN - NNQ_LAT_ING - NNQ_LAT_BF;
  localparam int unsigned Pad = Depth - 3 - TreeLat;
  localparam int unsigned PadW = 2 * PowW + 2 * Lags * CorrW;
  localparam int unsigned ScaledW = TermPowW - DISP_SHIFT;
  localparam int unsigned TermQuadW = 2 * ScaledW;

  localparam logic [NNQ_POS_W-1:0] PosLast = NNQ_POS_W'(P - 1);

  typedef logic signed [NNQ_Y_W-1:0] comp_t;
  typedef logic signed [ProdW-1:0] prod_t;

  // ---------------------------------------------------------------------------
  // Stage 1: symbols at the gradient positions
  // ---------------------------------------------------------------------------

  // Y is padded by MaxLag zero symbols on each side, so a lag past either end
  // of the beat multiplies by zero and drops out of the sum.
  nnq_y_t [P+2*MaxLag-1:0] y_pad;

  always_comb begin
    y_pad = '0;
    for (int n = 0; n < P; n++) begin
      y_pad[n+MaxLag] = y_i[NNQ_POL_Y][n];
    end
  end

  logic   [NNQ_POS_W-1:0] pos  [G];
  nnq_y_t                 x_sel[G];
  nnq_y_t [     Lags-1:0] y_sel[G];

  always_comb begin
    for (int j = 0; j < G; j++) begin
      pos[j] = (y_tag_i.grad_pos[j] > PosLast) ? PosLast : y_tag_i.grad_pos[j];
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < G; j++) begin
      // The guards always hold because pos is clamped, and they show synthesis the bound
      x_sel[j] <= (int'(pos[j]) < P) ? y_i[NNQ_POL_X][pos[j]] : '0;
      for (int l = 0; l < Lags; l++) begin
        y_sel[j][l] <= (int'(pos[j]) + l < P + 2 * MaxLag) ? y_pad[int'(pos[j])+l] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------

  prod_t x_re_sq[G];
  prod_t x_im_sq[G];
  prod_t y_re_sq[G];
  prod_t y_im_sq[G];
  prod_t re_re  [G] [Lags];
  prod_t im_im  [G] [Lags];
  prod_t im_re  [G] [Lags];
  prod_t re_im  [G] [Lags];

  always_ff @(posedge clk) begin
    for (int j = 0; j < G; j++) begin
      x_re_sq[j] <= comp_t'(x_sel[j].re) * comp_t'(x_sel[j].re);
      x_im_sq[j] <= comp_t'(x_sel[j].im) * comp_t'(x_sel[j].im);
      y_re_sq[j] <= comp_t'(y_sel[j][MaxLag].re) * comp_t'(y_sel[j][MaxLag].re);
      y_im_sq[j] <= comp_t'(y_sel[j][MaxLag].im) * comp_t'(y_sel[j][MaxLag].im);
      for (int l = 0; l < Lags; l++) begin
        re_re[j][l] <= comp_t'(x_sel[j].re) * comp_t'(y_sel[j][l].re);
        im_im[j][l] <= comp_t'(x_sel[j].im) * comp_t'(y_sel[j][l].im);
        im_re[j][l] <= comp_t'(x_sel[j].im) * comp_t'(y_sel[j][l].re);
        re_im[j][l] <= comp_t'(x_sel[j].re) * comp_t'(y_sel[j][l].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: terms
  // ---------------------------------------------------------------------------

  // x conj(y) = (xr yr + xi yi) + j (xi yr - xr yi)
  logic [   G-1:0][TermPowW-1:0]                px_term;
  logic [   G-1:0][TermPowW-1:0]                py_term;
  logic [Lags-1:0][       G-1:0][TermCorrW-1:0] corr_re_term;
  logic [Lags-1:0][       G-1:0][TermCorrW-1:0] corr_im_term;

  always_ff @(posedge clk) begin
    for (int j = 0; j < G; j++) begin
      px_term[j] <= TermPowW'(x_re_sq[j]) + TermPowW'(x_im_sq[j]);
      py_term[j] <= TermPowW'(y_re_sq[j]) + TermPowW'(y_im_sq[j]);
      for (int l = 0; l < Lags; l++) begin
        corr_re_term[l][j] <= TermCorrW'(re_re[j][l]) + TermCorrW'(im_im[j][l]);
        corr_im_term[l][j] <= TermCorrW'(im_re[j][l]) - TermCorrW'(re_im[j][l]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the gradient positions
  // ---------------------------------------------------------------------------

  logic [PowW-1:0]            px_sum;
  logic [PowW-1:0]            py_sum;
  logic [Lags-1:0][CorrW-1:0] corr_re_sum;
  logic [Lags-1:0][CorrW-1:0] corr_im_sum;

  nnq_sup_tree #(
      .N     (G),
      .IN_W  (TermPowW),
      .OUT_W (PowW),
      .SIGNED(1'b0)
  ) u_px_tree (
      .clk  (clk),
      .in_i (px_term),
      .sum_o(px_sum)
  );

  nnq_sup_tree #(
      .N     (G),
      .IN_W  (TermPowW),
      .OUT_W (PowW),
      .SIGNED(1'b0)
  ) u_py_tree (
      .clk  (clk),
      .in_i (py_term),
      .sum_o(py_sum)
  );

  for (genvar l = 0; l < Lags; l++) begin : g_lag
    nnq_sup_tree #(
        .N     (G),
        .IN_W  (TermCorrW),
        .OUT_W (CorrW),
        .SIGNED(1'b1)
    ) u_re_tree (
        .clk  (clk),
        .in_i (corr_re_term[l]),
        .sum_o(corr_re_sum[l])
    );

    nnq_sup_tree #(
        .N     (G),
        .IN_W  (TermCorrW),
        .OUT_W (CorrW),
        .SIGNED(1'b1)
    ) u_im_tree (
        .clk  (clk),
        .in_i (corr_im_term[l]),
        .sum_o(corr_im_sum[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 4: squared powers
  // ---------------------------------------------------------------------------

  logic [      G-1:0][TermQuadW-1:0] qx_term;
  logic [      G-1:0][TermQuadW-1:0] qy_term;
  logic [ScaledW-1:0]                px_scaled[G];
  logic [ScaledW-1:0]                py_scaled[G];

  always_comb begin
    for (int j = 0; j < G; j++) begin
      px_scaled[j] = ScaledW'(px_term[j] >> DISP_SHIFT);
      py_scaled[j] = ScaledW'(py_term[j] >> DISP_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < G; j++) begin
      qx_term[j] <= px_scaled[j] * px_scaled[j];
      qy_term[j] <= py_scaled[j] * py_scaled[j];
    end
  end

  logic [QuadW-1:0] qx_sum;
  logic [QuadW-1:0] qy_sum;

  nnq_sup_tree #(
      .N     (G),
      .IN_W  (TermQuadW),
      .OUT_W (QuadW),
      .SIGNED(1'b0)
  ) u_qx_tree (
      .clk  (clk),
      .in_i (qx_term),
      .sum_o(qx_sum)
  );

  nnq_sup_tree #(
      .N     (G),
      .IN_W  (TermQuadW),
      .OUT_W (QuadW),
      .SIGNED(1'b0)
  ) u_qy_tree (
      .clk  (clk),
      .in_i (qy_term),
      .sum_o(qy_sum)
  );

  // ---------------------------------------------------------------------------
  // Alignment to the error power
  // ---------------------------------------------------------------------------

  if (Pad == 0) begin : g_no_pad
    assign px_o      = px_sum;
    assign py_o      = py_sum;
    assign corr_re_o = corr_re_sum;
    assign corr_im_o = corr_im_sum;
  end else begin : g_pad
    logic [PadW-1:0] pad_q[Pad];

    always_ff @(posedge clk) begin
      pad_q[0] <= {px_sum, py_sum, corr_re_sum, corr_im_sum};
      for (int i = 1; i < Pad; i++) begin
        pad_q[i] <= pad_q[i-1];
      end
    end

    assign {px_o, py_o, corr_re_o, corr_im_o} = pad_q[Pad-1];
  end

  if (Pad == 0) begin : g_no_quad_pad
    assign qx_o = qx_sum;
    assign qy_o = qy_sum;
  end else begin : g_quad_pad
    logic [2*QuadW-1:0] quad_pad_q[Pad];

    always_ff @(posedge clk) begin
      quad_pad_q[0] <= {qx_sum, qy_sum};
      for (int i = 1; i < Pad; i++) begin
        quad_pad_q[i] <= quad_pad_q[i-1];
      end
    end

    assign {qx_o, qy_o} = quad_pad_q[Pad-1];
  end

  // Format and valid delay
  logic [Depth:0] qam_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qam_q <= '0;
    end else begin
      qam_q <= {qam_q[Depth-1:0], y_tag_i.fmt == NNQ_FMT_16QAM};
    end
  end

  assign qam_o = qam_q[Depth];

  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], y_tag_i.valid};
    end
  end

  assign valid_o = valid_q[Depth-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (G >= 1 && G <= NNQ_GRAD_MAX && Depth >= 3 + TreeLat)
    else $fatal(1, "beat sums of %0d positions do not fit %0d stages", G, Depth);
  end

  a_sums_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_o |-> !$isunknown(
      {px_o, py_o, corr_re_o, corr_im_o}
  ));

  a_quads_known :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      valid_o
  ) |-> !$isunknown(
      {qx_o, qy_o}
  ));
`endif

endmodule

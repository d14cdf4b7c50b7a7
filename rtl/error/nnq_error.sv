// =============================================================================
// nnq_error.sv : CMA and radius-directed error, error power
// =============================================================================

module nnq_error
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned P = CFG.SYMS_PER_CLK,
    localparam int unsigned G = CFG.GRAD_SYMS
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input nnq_y_t         [NNQ_POLS-1:0][P-1:0] y_i,
    input nnq_tag_t                             tag_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the radius fields of the run-time configuration are read here
    input nnq_rcfg_t                            rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input nnq_sup_state_e                       sup_state_i,
    input logic                                 sup_good_i,

    output nnq_e_t   [    NNQ_POLS-1:0][G-1:0] e_o,
    output nnq_tag_t                           tag_o,
    output logic     [NNQ_ERRPOW_W-1:0]        err_pow_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned PosIdxW = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned DiffW = NNQ_R2_W + 1;
  localparam int unsigned WideW = DiffW + 1;
  localparam int unsigned ProdW = NNQ_Y_W + DiffW;
  localparam int unsigned ScaledW = ProdW - NNQ_E_SHIFT;
  localparam int unsigned HighW = DiffW - NNQ_E_SHIFT;
  localparam int unsigned PartW = NNQ_Y_W + HighW;
  localparam int unsigned SqW = 2 * NNQ_E_W;
  localparam int unsigned SqExtW = SqW + 1;
  localparam int unsigned NumErr = NNQ_POLS * G;

  localparam logic [NNQ_POS_W-1:0] PosLast = NNQ_POS_W'(P - 1);
  localparam logic signed [ProdW-1:0] ErrHalf = ProdW'(2 ** (NNQ_E_SHIFT - 1));

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic [NNQ_R2_W-1:0] radius_t;

  typedef logic signed [PartW-1:0] part_t;

  // y d split at the rounding point, y d = hi 2^10 + lo, with lo taking the
  // low ten bits of d as unsigned
  typedef struct packed {
    part_t re_hi;
    part_t re_lo;
    part_t im_hi;
    part_t im_lo;
  } part_set_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------

  // The squares and the radius form one sum, so the stage holds one carry
  // chain. The result fits DiffW bits because both |y|^2 and R are below 2^20.
  function automatic logic signed [WideW-1:0] radius_diff(input radius_t radius, input nnq_y_t y);
    return $signed({2'b00, radius}) - WideW'(y.re) * WideW'(y.re) - WideW'(y.im) * WideW'(y.im);
  endfunction

  function automatic logic signed [WideW-1:0] radius_excess(input radius_t radius, input nnq_y_t y);
    return WideW'(y.re) * WideW'(y.re) + WideW'(y.im) * WideW'(y.im) - $signed({2'b00, radius});
  endfunction

  // The product is formed in two halves, one multiplier each, and the halves
  // are added in the next stage with the rounding constant.
  function automatic part_set_t split_product(input nnq_y_t y, input diff_t diff);
    logic signed [HighW-1:0] diff_hi;
    logic signed [NNQ_E_SHIFT:0] diff_lo;
    part_set_t part;
    diff_hi    = diff[DiffW-1:NNQ_E_SHIFT];
    diff_lo    = {1'b0, diff[NNQ_E_SHIFT-1:0]};
    part.re_hi = y.re * diff_hi;
    part.re_lo = y.re * diff_lo;
    part.im_hi = y.im * diff_hi;
    part.im_lo = y.im * diff_lo;
    return part;
  endfunction

  function automatic scaled_t join_product(input part_t hi, input part_t lo);
    return ScaledW'(((ProdW'(hi) <<< NNQ_E_SHIFT) + ProdW'(lo) + ErrHalf) >>> NNQ_E_SHIFT);
  endfunction

  function automatic logic signed [NNQ_E_W-1:0] saturate(input scaled_t scaled);
    if (scaled[ScaledW-1:NNQ_E_W-1] == '0 || scaled[ScaledW-1:NNQ_E_W-1] == '1) begin
      return scaled[NNQ_E_W-1:0];
    end
    return scaled[ScaledW-1] ? {1'b1, {(NNQ_E_W - 1) {1'b0}}} : {1'b0, {(NNQ_E_W - 1) {1'b1}}};
  endfunction

  function automatic nnq_e_t scaled_error(input part_set_t part);
    nnq_e_t e;
    e.re = saturate(join_product(part.re_hi, part.re_lo));
    e.im = saturate(join_product(part.im_hi, part.im_lo));
    return e;
  endfunction

  function automatic logic [SqW-1:0] error_square(input nnq_e_t e);
    return SqW'(SqExtW'(e.re) * SqExtW'(e.re) + SqExtW'(e.im) * SqExtW'(e.im));
  endfunction

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------

  nnq_tag_t tag_s1;
  nnq_tag_t tag_s2;
  nnq_tag_t tag_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= '0;
      tag_s2 <= '0;
      tag_s3 <= '0;
      tag_o  <= '0;
    end else begin
      tag_s1 <= tag_i;
      tag_s2 <= tag_s1;
      tag_s3 <= tag_s2;
      tag_o  <= tag_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol selection and radius sampling
  // ---------------------------------------------------------------------------

  nnq_y_t  [NNQ_POLS-1:0][G-1:0] y_sel;
  nnq_y_t  [NNQ_POLS-1:0][G-1:0] y_s1;
  radius_t                       r_cma;
  radius_t                       r_cma_s1;
  logic                          is_16qam;
  logic                          rde_out;
  logic                          rde_out_s1;
  logic                          rde_pow_s1;

  always_comb begin
    for (int j = 0; j < G; j++) begin
      logic [PosIdxW-1:0] pos;
      pos = (tag_i.grad_pos[j] > PosLast) ? PosIdxW'(P - 1) : PosIdxW'(tag_i.grad_pos[j]);
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        y_sel[pol][j] = y_i[pol][pos];
      end
    end
  end

  // Radius and error select
  assign is_16qam = CFG.EN_16QAM && (tag_i.fmt == NNQ_FMT_16QAM);
  assign r_cma    = is_16qam ? rcfg_i.r2_16qam : rcfg_i.r2_qpsk;
  assign rde_out  = is_16qam && (sup_state_i == NNQ_SUP_TRACK
                  || (sup_state_i == NNQ_SUP_ACQUIRE && sup_good_i));

  always_ff @(posedge clk) begin
    y_s1       <= y_sel;
    r_cma_s1   <= r_cma;
    rde_out_s1 <= rde_out;
    rde_pow_s1 <= is_16qam;
  end

  // ---------------------------------------------------------------------------
  // Radius difference
  // ---------------------------------------------------------------------------

  nnq_y_t [NNQ_POLS-1:0][G-1:0] y_s2;
  diff_t  [NNQ_POLS-1:0][G-1:0] d_cma_s2;
  logic                         rde_out_s2;
  logic                         rde_pow_s2;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int j = 0; j < G; j++) begin
        d_cma_s2[pol][j] <= DiffW'(radius_diff(r_cma_s1, y_s1[pol][j]));
      end
    end
    y_s2       <= y_s1;
    rde_out_s2 <= rde_out_s1;
    rde_pow_s2 <= rde_pow_s1;
  end

  // ---------------------------------------------------------------------------
  // Error product
  // ---------------------------------------------------------------------------

  part_set_t [NNQ_POLS-1:0][G-1:0] p_cma_s3;
  part_set_t [NNQ_POLS-1:0][G-1:0] p_rde_s3;
  logic                            rde_out_s3;
  logic                            rde_pow_s3;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int j = 0; j < G; j++) begin
        p_cma_s3[pol][j] <= split_product(y_s2[pol][j], d_cma_s2[pol][j]);
      end
    end
    rde_out_s3 <= rde_out_s2;
    rde_pow_s3 <= rde_pow_s2;
  end

  if (CFG.EN_16QAM) begin : g_rde
    radius_t                       r1_s1;
    radius_t                       r2_s1;
    radius_t                       r3_s1;
    radius_t                       th12_s1;
    radius_t                       th23_s1;
    diff_t   [NNQ_POLS-1:0][G-1:0] d_inner_s2;
    diff_t   [NNQ_POLS-1:0][G-1:0] d_middle_s2;
    diff_t   [NNQ_POLS-1:0][G-1:0] d_outer_s2;
    logic    [NNQ_POLS-1:0][G-1:0] below12_s2;
    logic    [NNQ_POLS-1:0][G-1:0] below23_s2;
    diff_t   [NNQ_POLS-1:0][G-1:0] d_rde;

    always_ff @(posedge clk) begin
      r1_s1   <= rcfg_i.rde_r1;
      r2_s1   <= rcfg_i.rde_r2;
      r3_s1   <= rcfg_i.rde_r3;
      th12_s1 <= rcfg_i.rde_th12;
      th23_s1 <= rcfg_i.rde_th23;
    end

    // The three differences and both threshold tests are formed side by side
    // and picked in the next stage, ahead of the multiplier. |y|^2 < TH is
    // the sign of |y|^2 - TH.
    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int j = 0; j < G; j++) begin
          logic signed [WideW-1:0] over12;
          logic signed [WideW-1:0] over23;
          over12 = radius_excess(th12_s1, y_s1[pol][j]);
          over23 = radius_excess(th23_s1, y_s1[pol][j]);
          d_inner_s2[pol][j]  <= DiffW'(radius_diff(r1_s1, y_s1[pol][j]));
          d_middle_s2[pol][j] <= DiffW'(radius_diff(r2_s1, y_s1[pol][j]));
          d_outer_s2[pol][j]  <= DiffW'(radius_diff(r3_s1, y_s1[pol][j]));
          below12_s2[pol][j]  <= over12[WideW-1];
          below23_s2[pol][j]  <= over23[WideW-1];
        end
      end
    end

    always_comb begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int j = 0; j < G; j++) begin
          if (below12_s2[pol][j]) begin
            d_rde[pol][j] = d_inner_s2[pol][j];
          end else if (below23_s2[pol][j]) begin
            d_rde[pol][j] = d_middle_s2[pol][j];
          end else begin
            d_rde[pol][j] = d_outer_s2[pol][j];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int j = 0; j < G; j++) begin
          p_rde_s3[pol][j] <= split_product(y_s2[pol][j], d_rde[pol][j]);
        end
      end
    end
  end else begin : g_no_rde
    assign p_rde_s3 = p_cma_s3;
  end

  // ---------------------------------------------------------------------------
  // Error scaling and saturation
  // ---------------------------------------------------------------------------

  nnq_e_t [NNQ_POLS-1:0][G-1:0] e_cma;
  nnq_e_t [NNQ_POLS-1:0][G-1:0] e_rde;
  nnq_e_t [NNQ_POLS-1:0][G-1:0] e_pow;

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int j = 0; j < G; j++) begin
        e_cma[pol][j] = scaled_error(p_cma_s3[pol][j]);
        e_rde[pol][j] = scaled_error(p_rde_s3[pol][j]);
      end
    end
  end

  // The power takes the RDE error for 16QAM in every supervisor state, so the
  // lock metric keeps its scale when TRACK is entered.
  always_ff @(posedge clk) begin
    e_o   <= rde_out_s3 ? e_rde : e_cma;
    e_pow <= rde_pow_s3 ? e_rde : e_cma;
  end

  // ---------------------------------------------------------------------------
  // Error power
  // ---------------------------------------------------------------------------

  logic [NumErr-1:0][SqW-1:0] square_q;
  logic [NNQ_ERRPOW_W-1:0]    pow_sum;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int j = 0; j < G; j++) begin
        square_q[pol*G+j] <= error_square(e_pow[pol][j]);
      end
    end
  end

  always_comb begin
    pow_sum = '0;
    for (int i = 0; i < NumErr; i++) begin
      pow_sum = pow_sum + NNQ_ERRPOW_W'(square_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    err_pow_o <= pow_sum;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (G >= 1 && G <= NNQ_GRAD_MAX && G <= P)
    else $fatal(1, "GRAD_SYMS %0d out of range for %0d symbols", G, P);
    assert (SqW + $clog2(NumErr) <= NNQ_ERRPOW_W)
    else $fatal(1, "error power needs %0d bits", SqW + $clog2(NumErr));
  end

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tag_o.valid |-> $past(tag_i.valid, 4));

  a_rde_only_16qam :
  assert property (@(posedge clk) disable iff (!rst_n) rde_out_s3 |-> rde_pow_s3);

  logic [1:0] power_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid <= '0;
    end else begin
      power_valid <= {power_valid[0], tag_o.valid};
    end
  end

  a_power_known :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid[1] |-> !$isunknown(err_pow_o));
`endif

endmodule

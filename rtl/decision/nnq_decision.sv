// =============================================================================
// nnq_decision.sv : quadrant slicer and differential decoder
// =============================================================================

module nnq_decision
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    parameter type out_beat_t = struct packed {
      logic                                                      valid;
      nnq_soft_t [NNQ_POLS-1:0][CFG.SYMS_PER_CLK-1:0]            symbols;
      logic [NNQ_POLS-1:0][CFG.SYMS_PER_CLK-1:0][NNQ_BITS_W-1:0] bits;
    },
    localparam int unsigned P = CFG.SYMS_PER_CLK
) (
    input  logic                                            clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input  logic                                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_soft_t [NNQ_POLS-1:0][P-1:0]                 soft_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid flag and the format of the tag are used
    input  nnq_tag_t                                        tag_i,
    // Only QAM_SCALE is read, and only in builds with 16QAM
    input  nnq_rcfg_t                                       rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output out_beat_t                                       out_o,
    // Valid flag and bits of the next output beat, for the PRBS checker
    output logic                                            next_valid_o,
    output logic      [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] next_bits_o
);

  localparam int unsigned QuadW = 2;
  localparam int unsigned InnerW = NNQ_BITS_W - QuadW;
  localparam int unsigned ScaleW = $bits(rcfg_i.qam_scale);

  typedef logic [QuadW-1:0] quad_t;
  typedef logic [InnerW-1:0] inner_t;
  typedef logic [ScaleW-1:0] scale_t;
  typedef inner_t [NNQ_POLS-1:0][P-1:0] inner_beat_t;
  typedef nnq_soft_t [NNQ_POLS-1:0][P-1:0] soft_beat_t;
  typedef quad_t [NNQ_POLS-1:0][P-1:0] quad_beat_t;
  typedef logic [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] bits_beat_t;

  // One bit wider than a soft value, so -128 can be negated
  typedef logic signed [NNQ_SOFT_W:0] axis_t;

  // Quadrants 0 to 3 counterclockwise from the first
  function automatic quad_t quadrant(nnq_soft_t s);
    logic re_neg;
    logic im_neg;
    re_neg = s.re[NNQ_SOFT_W-1];
    im_neg = s.im[NNQ_SOFT_W-1];
    return {im_neg, im_neg ^ re_neg};
  endfunction

  // Gray map of the quadrant difference: 0, 1, 2, 3 to 00, 01, 11, 10
  function automatic quad_t gray(quad_t diff);
    return {diff[1], diff[1] ^ diff[0]};
  endfunction

  // 16QAM inner bits after turning into quadrant 0
  function automatic inner_t inner_bits(nnq_soft_t s, quad_t quad, scale_t scale);
    axis_t re;
    axis_t im;
    axis_t along;
    axis_t across;
    axis_t threshold;
    re        = axis_t'(s.re);
    im        = axis_t'(s.im);
    threshold = axis_t'({1'b0, scale});
    unique case (quad)
      2'd0: begin
        along  = re;
        across = im;
      end
      2'd1: begin
        along  = im;
        across = -re;
      end
      2'd2: begin
        along  = -re;
        across = -im;
      end
      default: begin
        along  = -im;
        across = re;
      end
    endcase
    return {along >= threshold, across >= threshold};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------

  logic       valid_s1;
  soft_beat_t soft_s1;
  quad_beat_t quad_s1;
  logic       qam_s1;
  scale_t     scale_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= tag_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    soft_s1 <= soft_i;
  end

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
      for (int unsigned n = 0; n < P; n++) begin
        quad_s1[pol][n] = quadrant(soft_s1[pol][n]);
      end
    end
  end

  // Format and scale of the beat, sampled as it enters
  if (CFG.EN_16QAM) begin : g_qam_sample
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qam_s1   <= 1'b0;
        scale_s1 <= '0;
      end else begin
        qam_s1   <= tag_i.fmt == NNQ_FMT_16QAM;
        scale_s1 <= rcfg_i.qam_scale;
      end
    end
  end else begin : g_qpsk_only
    assign qam_s1   = 1'b0;
    assign scale_s1 = '0;
  end

  // Inner bits
  inner_beat_t inner_d;
  inner_beat_t inner_s2;

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
      for (int unsigned n = 0; n < P; n++) begin
        inner_d[pol][n] = qam_s1 ? inner_bits(soft_s1[pol][n], quad_s1[pol][n], scale_s1) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: quadrant differences
  // ---------------------------------------------------------------------------

  // Neighbour differences are independent, and only the last quadrant of a
  // valid beat is carried to the next one.
  quad_t      [NNQ_POLS-1:0] last_quad_q;
  quad_beat_t                diff_d;
  quad_beat_t                diff_s2;
  soft_beat_t                soft_s2;
  logic                      valid_s2;

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
      diff_d[pol][0] = quad_s1[pol][0] - last_quad_q[pol];
      for (int unsigned n = 1; n < P; n++) begin
        diff_d[pol][n] = quad_s1[pol][n] - quad_s1[pol][n-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_quad_q <= '0;
      valid_s2    <= 1'b0;
    end else begin
      if (valid_s1) begin
        for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
          last_quad_q[pol] <= quad_s1[pol][P-1];
        end
      end
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    diff_s2  <= diff_d;
    inner_s2 <= inner_d;
    soft_s2  <= soft_s1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: bit mapping and output register
  // ---------------------------------------------------------------------------

  bits_beat_t bits_d;
  bits_beat_t bits_s3;
  soft_beat_t soft_s3;
  logic       valid_s3;

  always_comb begin
    for (int unsigned pol = 0; pol < NNQ_POLS; pol++) begin
      for (int unsigned n = 0; n < P; n++) begin
        bits_d[pol][n] = {inner_s2[pol][n], gray(diff_s2[pol][n])};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    bits_s3 <= bits_d;
    soft_s3 <= soft_s2;
  end

  // Packed in field order so the symbol field may carry any name
  assign out_o = out_beat_t'({valid_s3, soft_s3, bits_s3});

  // Next beat, registered again inside the PRBS checker
  assign next_valid_o = valid_s2;
  assign next_bits_o = bits_d;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = NNQ_LAT_DEC;

  initial begin
    assert ($bits(out_beat_t) == 1 + $bits(soft_beat_t) + $bits(bits_beat_t))
    else $fatal(1, "output beat type does not hold valid, symbols and bits");
    assert (Latency == 3)
    else $fatal(1, "decision latency %0d does not match its three stages", Latency);
  end

  // Antecedents that look back also test the sampled reset, because disable
  // iff sees the current reset, which is already released at the release edge.

  // verilog_format: off
  a_valid_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3)
    |-> out_o.valid == $past(tag_i.valid, Latency)
  );

  a_history_held_in_gaps : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && !$past(valid_s1) |-> $stable(last_quad_q)
  );

  a_qpsk_inner_bits_zero : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3)
    && out_o.valid && (!CFG.EN_16QAM || $past(tag_i.fmt == NNQ_FMT_QPSK, Latency))
    |-> (out_o.bits & {NNQ_POLS * P{NNQ_BITS_W'(4'b1100)}}) == '0
  );
  // verilog_format: on
`endif

endmodule

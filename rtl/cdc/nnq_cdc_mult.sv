// =============================================================================
// nnq_cdc_mult.sv : spectral multiply by the active coefficients
// =============================================================================

module nnq_cdc_mult
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE,
    localparam int unsigned H = N / 2
) (
    input  logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  spec_half_t                          half_i,
    input  logic          [NNQ_CDC_STAMP_W-1:0] take_stamp_i,
    input  nnq_cdc_coef_t [              N-1:0] active_set_i,
    output spec_half_t                          half_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Stages = $clog2(N) - 1;
  localparam int unsigned ProdW = NNQ_CDC_SPEC_W + NNQ_CDC_COEF_W;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RoundW = SumW - NNQ_CDC_COEF_FRAC;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [RoundW-1:0] round_t;
  typedef logic signed [NNQ_CDC_SPEC_W-1:0] spec_word_t;
  typedef nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points_t;

  typedef struct packed {
    prod_t re_re;
    prod_t im_im;
    prod_t re_im;
    prod_t im_re;
  } partial_t;

  localparam sum_t RoundHalf = sum_t'(1) << (NNQ_CDC_COEF_FRAC - 1);
  localparam round_t SpecMax = round_t'({1'b0, {(NNQ_CDC_SPEC_W - 1) {1'b1}}});
  localparam round_t SpecMin = -SpecMax - round_t'(1);

  // Lane i of the even half holds bin 2 rev(i), of the odd half 2 rev(i) + 1
  function automatic int unsigned even_bin(int unsigned lane);
    int unsigned reversed;
    reversed = 0;
    for (int b = 0; b < Stages; b++) begin
      reversed |= ((lane >> b) & 1) << (Stages - 1 - b);
    end
    return 2 * reversed;
  endfunction

  function automatic spec_word_t saturate(sum_t value);
    round_t rounded;
    rounded = round_t'((value + RoundHalf) >>> NNQ_CDC_COEF_FRAC);
    if (rounded > SpecMax) begin
      return spec_word_t'(SpecMax);
    end
    if (rounded < SpecMin) begin
      return spec_word_t'(SpecMin);
    end
    return spec_word_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Take (cycle m)
  // ---------------------------------------------------------------------------

  // The stamp is the bank's count after a swap of this same cycle
  nnq_cdc_tag_t take_tag_q;
  points_t      take_points_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag_q <= '0;
    end else begin
      take_tag_q.valid <= half_i.tag.valid;
      take_tag_q.odd   <= half_i.tag.odd;
      take_tag_q.stamp <= take_stamp_i;
    end
  end

  always_ff @(posedge clk) begin
    take_points_q <= half_i.points;
  end

  // ---------------------------------------------------------------------------
  // Coefficient select (cycle m + 1)
  // ---------------------------------------------------------------------------

  nnq_cdc_tag_t          select_tag_q;
  points_t               select_points_q;
  nnq_cdc_coef_t [H-1:0] select_coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_tag_q <= '0;
    end else begin
      select_tag_q <= take_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    select_points_q <= take_points_q;
    for (int i = 0; i < H; i++) begin
      select_coef_q[i] <= take_tag_q.odd ? active_set_i[even_bin(i)+1] : active_set_i[even_bin(i)];
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products (cycle m + 2)
  // ---------------------------------------------------------------------------

  nnq_cdc_tag_t                           prod_tag_q;
  partial_t     [NNQ_CDC_POLS-1:0][H-1:0] prod_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_tag_q <= '0;
    end else begin
      prod_tag_q <= select_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int i = 0; i < H; i++) begin
        prod_q[pol][i].re_re <= prod_t'(select_points_q[pol][i].re) * prod_t'(select_coef_q[i].re);
        prod_q[pol][i].im_im <= prod_t'(select_points_q[pol][i].im) * prod_t'(select_coef_q[i].im);
        prod_q[pol][i].re_im <= prod_t'(select_points_q[pol][i].re) * prod_t'(select_coef_q[i].im);
        prod_q[pol][i].im_re <= prod_t'(select_points_q[pol][i].im) * prod_t'(select_coef_q[i].re);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum, rounding and saturation (cycle m + 3)
  // ---------------------------------------------------------------------------

  nnq_cdc_tag_t out_tag_q;
  points_t      out_points_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag_q <= '0;
    end else begin
      out_tag_q <= prod_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int i = 0; i < H; i++) begin
        out_points_q[pol][i].re <= saturate(
            sum_t'(prod_q[pol][i].re_re) - sum_t'(prod_q[pol][i].im_im)
        );
        out_points_q[pol][i].im <= saturate(
            sum_t'(prod_q[pol][i].re_im) + sum_t'(prod_q[pol][i].im_re)
        );
      end
    end
  end

  assign half_o.tag    = out_tag_q;
  assign half_o.points = out_points_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = NNQ_CDC_LAT_MUL;

  logic [Latency-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[Latency-2:0], 1'b1};
    end
  end

  function automatic nnq_cdc_spec_t expected_point(nnq_cdc_spec_t x, nnq_cdc_coef_t h);
    longint signed re;
    longint signed im;
    longint signed half;
    nnq_cdc_spec_t y;
    half = longint'(1) << (NNQ_CDC_COEF_FRAC - 1);
    re = longint'(x.re) * longint'(h.re) - longint'(x.im) * longint'(h.im);
    im = longint'(x.re) * longint'(h.im) + longint'(x.im) * longint'(h.re);
    re = (re + half) >>> NNQ_CDC_COEF_FRAC;
    im = (im + half) >>> NNQ_CDC_COEF_FRAC;
    y.re = spec_word_t'((re > longint'(SpecMax)) ? longint'(SpecMax) :
                        (re < longint'(SpecMin)) ? longint'(SpecMin) : re);
    y.im = spec_word_t'((im > longint'(SpecMax)) ? longint'(SpecMax) :
                        (im < longint'(SpecMin)) ? longint'(SpecMin) : im);
    return y;
  endfunction

  a_tag_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    settled_q[Latency-1] |->
      half_o.tag.valid == $past(
      half_i.tag.valid, Latency
  ) && half_o.tag.odd == $past(
      half_i.tag.odd, Latency
  ) && half_o.tag.stamp == $past(
      take_stamp_i, Latency
  ));

  a_odd_follows_even :
  assert property (@(posedge clk) disable iff (!rst_n) half_i.tag.valid && half_i.tag.odd |-> $past(
      half_i.tag.valid && !half_i.tag.odd
  ));

  // Both halves of a block leave together, with one stamp
  a_halves_leave_together :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    half_o.tag.valid && !half_o.tag.odd |=> half_o.tag.valid && half_o.tag.odd
  );

  a_one_stamp_out :
  assert property (@(posedge clk) disable iff (!rst_n) half_o.tag.valid && half_o.tag.odd |-> $past(
      half_o.tag.valid && !half_o.tag.odd
  ) && half_o.tag.stamp == $past(
      half_o.tag.stamp
  ));

  // Each lane against the product of its input and the set of the cycle after
  // the take
  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_check_pol
    for (genvar i = 0; i < H; i++) begin : g_check_lane
      a_lane_value :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        settled_q[Latency-1] && half_o.tag.valid |->
          half_o.points[pol][i] == expected_point(
          $past(
              half_i.points[pol][i], Latency
          ),
          half_o.tag.odd ? $past(
              active_set_i[even_bin(i)+1], Latency - 1
          ) : $past(
              active_set_i[even_bin(i)], Latency - 1)
      ));
    end
  end
`endif

endmodule

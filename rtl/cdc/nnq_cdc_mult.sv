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
    input  logic          [NNQ_CDC_STAMP_W-1:0] swap_count_i,
    input  nnq_cdc_coef_t [              N-1:0] active_set_i,
    output spec_half_t                          half_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // Two slices of half the lanes each, so that each can be laid out alone
  localparam int unsigned Stages = $clog2(N) - 1;
  localparam int unsigned Slices = 2;
  localparam int unsigned Lanes = H / Slices;
  localparam int unsigned RoundW = NNQ_CDC_SPEC_W + NNQ_CDC_COEF_W + 1 - NNQ_CDC_COEF_FRAC;

  typedef logic signed [RoundW-1:0] round_t;
  typedef logic signed [NNQ_CDC_SPEC_W-1:0] spec_word_t;
  typedef nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][H-1:0] points_t;
  typedef nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][Lanes-1:0] slice_points_t;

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

  // ---------------------------------------------------------------------------
  // Take (cycle m)
  // ---------------------------------------------------------------------------

  logic    take_valid_q;
  logic    take_odd_q;
  points_t take_points_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_odd_q   <= 1'b0;
    end else begin
      take_valid_q <= half_i.tag.valid;
      take_odd_q   <= half_i.tag.odd;
    end
  end

  always_ff @(posedge clk) begin
    take_points_q <= half_i.points;
  end

  // ---------------------------------------------------------------------------
  // Tag through select, products and sum (cycles m + 1 to m + 3)
  // ---------------------------------------------------------------------------

  nnq_cdc_tag_t select_tag_q;
  nnq_cdc_tag_t prod_tag_q;
  nnq_cdc_tag_t out_tag_q;

  // The stamp is the bank's count after a swap of the take cycle, which the
  // bank's own flop holds in the cycle after it. It is taken from there so
  // that no logic lies between the bank's flop and this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_tag_q <= '0;
      prod_tag_q   <= '0;
      out_tag_q    <= '0;
    end else begin
      select_tag_q.valid <= take_valid_q;
      select_tag_q.odd   <= take_odd_q;
      select_tag_q.stamp <= swap_count_i;
      prod_tag_q         <= select_tag_q;
      out_tag_q          <= prod_tag_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficients of each lane
  // ---------------------------------------------------------------------------

  nnq_cdc_coef_t [H-1:0] even_coef;
  nnq_cdc_coef_t [H-1:0] odd_coef;

  for (genvar i = 0; i < H; i++) begin : g_coef
    assign even_coef[i] = active_set_i[even_bin(i)];
    assign odd_coef[i]  = active_set_i[even_bin(i)+1];
  end

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  slice_points_t low_points;
  slice_points_t high_points;
  slice_points_t low_product;
  slice_points_t high_product;
  points_t       out_points;

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
    assign low_points[pol]            = take_points_q[pol][Lanes-1:0];
    assign high_points[pol]           = take_points_q[pol][H-1:Lanes];
    assign out_points[pol][Lanes-1:0] = low_product[pol];
    assign out_points[pol][H-1:Lanes] = high_product[pol];
  end

  nnq_cdc_mult_slice #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) u_low (
      .clk        (clk),
      .odd_i      (take_odd_q),
      .points_i   (low_points),
      .even_coef_i(even_coef[Lanes-1:0]),
      .odd_coef_i (odd_coef[Lanes-1:0]),
      .points_o   (low_product)
  );

  nnq_cdc_mult_slice #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) u_high (
      .clk        (clk),
      .odd_i      (take_odd_q),
      .points_i   (high_points),
      .even_coef_i(even_coef[H-1:Lanes]),
      .odd_coef_i (odd_coef[H-1:Lanes]),
      .points_o   (high_product)
  );

  assign half_o.tag    = out_tag_q;
  assign half_o.points = out_points;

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
      swap_count_i, Latency - 1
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

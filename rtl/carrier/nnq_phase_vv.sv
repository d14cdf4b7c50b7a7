// =============================================================================
// nnq_phase_vv.sv : Viterbi-Viterbi sub-block phase estimate
// =============================================================================

module nnq_phase_vv
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    parameter  int unsigned LATENCY = 20,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned NUM_SUB = P / CFG.SUBBLOCK,
    localparam int unsigned THETA_W = NNQ_PH_W - 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  nnq_y_t [      P-1:0]              y_i,
    output logic   [NUM_SUB-1:0][THETA_W-1:0] theta_o
);

  localparam int unsigned B = CFG.SUBBLOCK;
  localparam int unsigned ProdW = 2 * NNQ_Y_W + 1;
  localparam int unsigned SumW = ProdW + $clog2(B);
  localparam int unsigned SquareShift = 6;
  localparam int unsigned CoreLat = 5 + NNQ_CORDIC_IT + 1;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef struct packed {
    logic signed [ProdW-1:0] re;
    logic signed [ProdW-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [SumW-1:0] re;
    logic signed [SumW-1:0] im;
  } sum_t;

  typedef logic [NUM_SUB-1:0][THETA_W-1:0] theta_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  function automatic prod_t square(nnq_y_t a);
    prod_t p;
    p.re = ProdW'(a.re) * ProdW'(a.re) - ProdW'(a.im) * ProdW'(a.im);
    p.im = (ProdW'(a.re) * ProdW'(a.im)) <<< 1;
    return p;
  endfunction

  function automatic logic signed [NNQ_Y_W-1:0] round_sat(logic signed [ProdW-1:0] value);
    int rounded;
    rounded = (int'(value) + (1 <<< (SquareShift - 1))) >>> SquareShift;
    if (rounded > YMax) begin
      return NNQ_Y_W'(YMax);
    end else if (rounded < YMin) begin
      return NNQ_Y_W'(YMin);
    end
    return NNQ_Y_W'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Fourth power
  // ---------------------------------------------------------------------------

  prod_t  [P-1:0] square_q;
  nnq_y_t [P-1:0] square_sat_q;
  prod_t  [P-1:0] fourth_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      square_q[n]        <= square(y_i[n]);
      square_sat_q[n].re <= round_sat(square_q[n].re);
      square_sat_q[n].im <= round_sat(square_q[n].im);
      fourth_q[n]        <= square(square_sat_q[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-block sums
  // ---------------------------------------------------------------------------

  sum_t [NUM_SUB-1:0] sum_d;
  sum_t [NUM_SUB-1:0] sum_q;
  sum_t [NUM_SUB-1:0] vector_q;

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      sum_d[s] = '0;
      for (int j = 0; j < B; j++) begin
        sum_d[s].re = sum_d[s].re + SumW'(fourth_q[s*B+j].re);
        sum_d[s].im = sum_d[s].im + SumW'(fourth_q[s*B+j].im);
      end
    end
  end

  // Negate to move the QPSK points, at 45 degrees, onto the axes
  always_ff @(posedge clk) begin
    sum_q <= sum_d;
    for (int s = 0; s < NUM_SUB; s++) begin
      vector_q[s].re <= -sum_q[s].re;
      vector_q[s].im <= -sum_q[s].im;
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------

  theta_t theta_d;

  for (genvar s = 0; s < NUM_SUB; s++) begin : g_angle
    // verilator lint_off UNUSEDSIGNAL
    // The quarter angle drops the two low bits
    logic [NNQ_PH_W-1:0] angle;
    // verilator lint_on UNUSEDSIGNAL

    nnq_cordic_atan #(
        .IN_W       (SumW),
        .RESET_STATE(1'b0)
    ) u_cordic (
        .clk    (clk),
        .rst_n  (rst_n),
        .re_i   (vector_q[s].re),
        .im_i   (vector_q[s].im),
        .angle_o(angle)
    );

    // Quarter of the angle, as a signed value
    assign theta_d[s] = angle[NNQ_PH_W-1:NNQ_PH_W-THETA_W];
  end

  nnq_carrier_delay #(
      .data_t(theta_t),
      .DEPTH (LATENCY - CoreLat),
      .RESET (1'b0)
  ) u_pad (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(theta_d),
      .data_o(theta_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (P % B == 0)
    else $fatal(1, "sub-block length %0d does not divide %0d symbols", B, P);
    assert (LATENCY >= CoreLat)
    else $fatal(1, "estimator latency %0d is below its core latency %0d", LATENCY, CoreLat);
  end

  a_theta_known : assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown(y_i) |-> ##LATENCY !$isunknown(theta_o)
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_rotator.sv : table-driven rotation of symbol groups
// =============================================================================

module nnq_rotator
  import nnq_pkg::*;
#(
    parameter int unsigned NUM_PHASES = 1,
    parameter int unsigned GROUP      = 1
) (
    input  logic                                  clk,
    input  nnq_y_t [NUM_PHASES-1:0][   GROUP-1:0] y_i,
    input  logic   [NUM_PHASES-1:0][NNQ_PH_W-1:0] phase_i,
    output nnq_y_t [NUM_PHASES-1:0][   GROUP-1:0] y_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned IndexW = 10;
  localparam int unsigned QuarterW = IndexW - 2;
  localparam int unsigned CoefW = 10;
  localparam int unsigned TurnW = NNQ_Y_W + 1;
  localparam int unsigned MulW = TurnW + CoefW;
  localparam int unsigned ProdW = MulW + 1;
  localparam int unsigned RoundShift = 10;
  localparam int unsigned IndexLsb = NNQ_PH_W - IndexW;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef struct packed {
    logic signed [TurnW-1:0] re;
    logic signed [TurnW-1:0] im;
  } turned_t;

  typedef struct packed {
    logic signed [MulW-1:0] re;
    logic signed [MulW-1:0] im;
  } prod_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  // Multiplies by (-j)^quadrant, which is exact
  function automatic turned_t quarter_turn(nnq_y_t y, logic [1:0] quadrant);
    turned_t r;
    unique case (quadrant)
      2'd0: begin
        r.re = TurnW'(y.re);
        r.im = TurnW'(y.im);
      end
      2'd1: begin
        r.re = TurnW'(y.im);
        r.im = -TurnW'(y.re);
      end
      2'd2: begin
        r.re = -TurnW'(y.re);
        r.im = -TurnW'(y.im);
      end
      default: begin
        r.re = -TurnW'(y.im);
        r.im = TurnW'(y.re);
      end
    endcase
    return r;
  endfunction

  function automatic logic signed [NNQ_Y_W-1:0] round_sat(logic signed [ProdW-1:0] value);
    int rounded;
    rounded = (int'(value) + (1 <<< (RoundShift - 1))) >>> RoundShift;
    if (rounded > YMax) begin
      return NNQ_Y_W'(YMax);
    end else if (rounded < YMin) begin
      return NNQ_Y_W'(YMin);
    end
    return NNQ_Y_W'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Table index
  // ---------------------------------------------------------------------------

  logic   [NUM_PHASES-1:0][IndexW-1:0] index_q;
  nnq_y_t [NUM_PHASES-1:0][ GROUP-1:0] y_index_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      index_q[p] <= phase_i[p][NNQ_PH_W-1:IndexLsb] + IndexW'(phase_i[p][IndexLsb-1]);
    end
    y_index_q <= y_i;
  end

  // ---------------------------------------------------------------------------
  // Table lookup and quarter turn
  // ---------------------------------------------------------------------------

  logic    [NUM_PHASES-1:0][CoefW-1:0] cos_d;
  logic    [NUM_PHASES-1:0][CoefW-1:0] sin_d;
  logic    [NUM_PHASES-1:0][CoefW-1:0] cos_q;
  logic    [NUM_PHASES-1:0][CoefW-1:0] sin_q;
  turned_t [NUM_PHASES-1:0][GROUP-1:0] y_turned_q;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_table
    nnq_sincos_rom u_rom (
        .index_i(index_q[p][QuarterW-1:0]),
        .cos_o  (cos_d[p]),
        .sin_o  (sin_d[p])
    );
  end

  always_ff @(posedge clk) begin
    cos_q <= cos_d;
    sin_q <= sin_d;
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int g = 0; g < GROUP; g++) begin
        y_turned_q[p][g] <= quarter_turn(y_index_q[p][g], index_q[p][IndexW-1:QuarterW]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------

  // The four products are registered apart from their sums, so that each
  // stage holds one multiplier or one carry-propagate add
  prod_t [NUM_PHASES-1:0][GROUP-1:0] prod_cos_q;
  prod_t [NUM_PHASES-1:0][GROUP-1:0] prod_sin_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int g = 0; g < GROUP; g++) begin
        prod_cos_q[p][g].re <= MulW'(y_turned_q[p][g].re) * MulW'(signed'({1'b0, cos_q[p]}));
        prod_cos_q[p][g].im <= MulW'(y_turned_q[p][g].im) * MulW'(signed'({1'b0, cos_q[p]}));
        prod_sin_q[p][g].re <= MulW'(y_turned_q[p][g].re) * MulW'(signed'({1'b0, sin_q[p]}));
        prod_sin_q[p][g].im <= MulW'(y_turned_q[p][g].im) * MulW'(signed'({1'b0, sin_q[p]}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and rounding
  // ---------------------------------------------------------------------------

  nnq_y_t [NUM_PHASES-1:0][GROUP-1:0] y_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int g = 0; g < GROUP; g++) begin
        y_q[p][g].re <= round_sat(ProdW'(prod_cos_q[p][g].re) + ProdW'(prod_sin_q[p][g].im));
        y_q[p][g].im <= round_sat(ProdW'(prod_cos_q[p][g].im) - ProdW'(prod_sin_q[p][g].re));
      end
    end
  end

  assign y_o = y_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  localparam int NormNominal   = 1023 * 1023;
  localparam int NormTolerance = 2048;

  // Every table entry lies on the circle of radius 1023 within rounding
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_check
    int   norm;
    logic on_circle;

    assign norm      = int'(cos_d[p]) * int'(cos_d[p]) + int'(sin_d[p]) * int'(sin_d[p]);
    assign on_circle = norm >= NormNominal - NormTolerance && norm <= NormNominal + NormTolerance;

    a_table_norm : assert property (
      @(posedge clk)
      !$isunknown(index_q[p]) |-> on_circle
    );
  end
  // verilog_format: on
`endif

endmodule

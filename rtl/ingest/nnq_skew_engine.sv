// =============================================================================
// nnq_skew_engine.sv : Lagrange fractional-delay coefficient engine
// =============================================================================

module nnq_skew_engine
  import nnq_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Start and skew values
    input  logic                                 start_i,
    input  logic [NNQ_LANES-1:0][NNQ_SKEW_W-1:0] skew_i,
    output logic                                 busy_o,

    // Coefficient writes, one per tap
    output logic                           coef_we_o,
    output logic [  $clog2(NNQ_LANES)-1:0] coef_lane_o,
    output logic [$clog2(NNQ_FD_TAPS)-1:0] coef_tap_o,
    output logic [         NNQ_COEF_W-1:0] coef_o,

    // Integer delays
    output logic                                     int_we_o,
    output logic [NNQ_LANES-1:0][NNQ_SKEW_INT_W-1:0] skew_int_o
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LaneW = $clog2(NNQ_LANES);
  localparam int unsigned TapW = $clog2(NNQ_FD_TAPS);
  localparam int unsigned NodeSelW = 3;
  localparam int unsigned NodeW = NNQ_SKEW_FRC_W + 3;
  localparam int unsigned OpAW = 12;
  localparam int unsigned OpBW = 18;
  localparam int unsigned ProdW = OpAW + OpBW;
  localparam int unsigned StepShift = 8;
  localparam int unsigned LastShift = 16;
  localparam int unsigned HighW = ProdW - LastShift;

  // Four multiply steps per tap
  typedef enum logic [1:0] {
    StepPair  = 2'd0,
    StepNodeC = 2'd1,
    StepNodeD = 2'd2,
    StepRecip = 2'd3
  } step_e;

  localparam logic [LaneW-1:0] LaneLast = LaneW'(NNQ_LANES - 1);
  localparam logic [TapW-1:0] TapLast = TapW'(NNQ_FD_TAPS - 1);

  localparam int unsigned EngineCycles = NNQ_LANES * NNQ_FD_TAPS * 4;

  // Lagrange denominator reciprocals (65536 is 1.0)
  function automatic logic signed [OpBW-1:0] recip(input logic [TapW-1:0] tap);
    unique case (tap)
      3'd0, 3'd4: return 18'sd10923;
      3'd1, 3'd3: return -18'sd43691;
      3'd2:       return 18'sd65536;
      default:    return '0;
    endcase
  endfunction

  localparam logic signed [ProdW-1:0] StepRound = ProdW'(128);
  localparam logic signed [ProdW-1:0] LastRound = ProdW'(32768);

  localparam logic signed [HighW-1:0] CoefMax = HighW'((1 << (NNQ_COEF_W - 1)) - 1);
  localparam logic signed [HighW-1:0] CoefMin = -HighW'(1 << (NNQ_COEF_W - 1));

  // ---------------------------------------------------------------------------
  // Node values
  // ---------------------------------------------------------------------------

  // t_i = 512 + u - 256 i, formed by placing 2 - i above the fraction bits
  function automatic logic signed [NodeW-1:0] node(input logic [NNQ_SKEW_FRC_W-1:0] frac,
                                                   input logic [TapW-1:0] index);
    logic [2:0] whole;
    whole = 3'd2 - index;
    return signed'({whole, frac});
  endfunction

  // The j-th node of tap k skips node k
  function automatic logic [TapW-1:0] node_index(input logic [TapW-1:0] tap,
                                                 input logic [NodeSelW-1:0] j);
    logic [TapW-1:0] position;
    position = TapW'(j);
    return (position < tap) ? position : position + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                            busy_q;
  logic        [    LaneW-1:0]                     lane_q;
  logic        [     TapW-1:0]                     tap_q;
  step_e                                           step_q;
  logic signed [     OpAW-1:0]                     op_a_q;
  logic signed [     OpBW-1:0]                     op_b_q;
  logic        [NNQ_LANES-1:0][NNQ_SKEW_FRC_W-1:0] frac_q;
  logic        [NNQ_LANES-1:0][NNQ_SKEW_INT_W-1:0] int_q;

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------

  logic signed [    ProdW-1:0]                     product;
  logic signed [    ProdW-1:0]                     scaled;
  logic signed [     OpAW-1:0]                     partial;

  // The rounding constant of either step enters the product tree
  always_comb begin
    product = ProdW'(op_a_q) * ProdW'(op_b_q) + ((step_q == StepRecip) ? LastRound : StepRound);
    scaled  = product >>> StepShift;
    partial = scaled[OpAW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic                             last_coef;
  logic        [         LaneW-1:0] next_lane;
  logic        [          TapW-1:0] next_tap;
  logic        [NNQ_SKEW_FRC_W-1:0] lane_frac;
  logic        [NNQ_SKEW_FRC_W-1:0] next_frac;
  logic signed [          OpBW-1:0] next_op_b;

  assign last_coef = (lane_q == LaneLast) && (tap_q == TapLast);
  assign next_lane = (tap_q == TapLast) ? lane_q + 1'b1 : lane_q;
  assign next_tap  = (tap_q == TapLast) ? '0 : tap_q + 1'b1;
  assign lane_frac = frac_q[lane_q];
  assign next_frac = frac_q[next_lane];

  // Next operand B
  always_comb begin
    unique case (step_q)
      StepPair:  next_op_b = OpBW'(node(lane_frac, node_index(tap_q, 3'd2)));
      StepNodeC: next_op_b = OpBW'(node(lane_frac, node_index(tap_q, 3'd3)));
      default:   next_op_b = recip(tap_q);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      lane_q <= '0;
      tap_q  <= '0;
      step_q <= StepPair;
      op_a_q <= '0;
      op_b_q <= '0;
      frac_q <= '0;
      int_q  <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      lane_q <= '0;
      tap_q  <= '0;
      step_q <= StepPair;
      for (int lane = 0; lane < NNQ_LANES; lane++) begin
        frac_q[lane] <= skew_i[lane][NNQ_SKEW_FRC_W-1:0];
        int_q[lane]  <= skew_i[lane][NNQ_SKEW_W-1:NNQ_SKEW_FRC_W];
      end
      op_a_q <= OpAW'(node(skew_i[0][NNQ_SKEW_FRC_W-1:0], node_index('0, 3'd0)));
      op_b_q <= OpBW'(node(skew_i[0][NNQ_SKEW_FRC_W-1:0], node_index('0, 3'd1)));
    end else if (busy_q) begin
      if (step_q == StepRecip) begin
        step_q <= StepPair;
        lane_q <= next_lane;
        tap_q  <= next_tap;
        op_a_q <= OpAW'(node(next_frac, node_index(next_tap, 3'd0)));
        op_b_q <= OpBW'(node(next_frac, node_index(next_tap, 3'd1)));
        if (last_coef) begin
          busy_q <= 1'b0;
        end
      end else begin
        step_q <= step_e'(step_q + 1'b1);
        op_a_q <= partial;
        op_b_q <= next_op_b;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The last product is registered, then shifted and saturated in the next
  // cycle, so the multiplier and the saturation take a cycle each.
  logic                    high_we_q;
  logic                    high_last_q;
  logic        [LaneW-1:0] high_lane_q;
  logic        [ TapW-1:0] high_tap_q;
  logic signed [HighW-1:0] high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_we_q   <= 1'b0;
      high_last_q <= 1'b0;
      high_lane_q <= '0;
      high_tap_q  <= '0;
      high_q      <= '0;
    end else begin
      high_we_q   <= busy_q && (step_q == StepRecip);
      high_last_q <= busy_q && (step_q == StepRecip) && last_coef;
      high_lane_q <= lane_q;
      high_tap_q  <= tap_q;
      high_q      <= product[ProdW-1:LastShift];
    end
  end

  logic [NNQ_COEF_W-1:0] coef;

  always_comb begin
    if (high_q > CoefMax) begin
      coef = CoefMax[NNQ_COEF_W-1:0];
    end else if (high_q < CoefMin) begin
      coef = CoefMin[NNQ_COEF_W-1:0];
    end else begin
      coef = high_q[NNQ_COEF_W-1:0];
    end
  end

  logic                  coef_we_q;
  logic                  int_we_q;
  logic [     LaneW-1:0] coef_lane_q;
  logic [      TapW-1:0] coef_tap_q;
  logic [NNQ_COEF_W-1:0] coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_we_q   <= 1'b0;
      int_we_q    <= 1'b0;
      coef_lane_q <= '0;
      coef_tap_q  <= '0;
      coef_q      <= '0;
    end else begin
      coef_we_q   <= high_we_q;
      int_we_q    <= high_last_q;
      coef_lane_q <= high_lane_q;
      coef_tap_q  <= high_tap_q;
      coef_q      <= coef;
    end
  end

  assign busy_o      = busy_q || high_we_q || coef_we_q;
  assign coef_we_o   = coef_we_q;
  assign coef_lane_o = coef_lane_q;
  assign coef_tap_o  = coef_tap_q;
  assign coef_o      = coef_q;
  assign int_we_o    = int_we_q;
  assign skew_int_o  = int_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Intermediate products of the Lagrange nodes stay within operand A
  a_partial_fits :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    busy_q && (step_q != StepRecip) |->
      (scaled >= -ProdW'(1 << (OpAW - 1))) && (scaled < ProdW'(1 << (OpAW - 1)))
  );

  a_busy_bounded :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_i ##1 (!start_i) [* EngineCycles + 2] |=> !busy_o
  );

  a_write_follows_multiply :
  assert property (@(posedge clk) disable iff (!rst_n) coef_we_q |-> $past(busy_q, 2));

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> (tap_q <= TapLast));
`endif

endmodule

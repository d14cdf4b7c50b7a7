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
  localparam int unsigned SplitW = 9;
  localparam int unsigned PartW = OpAW + SplitW + 1;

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

  // Three coefficients are in flight and the last round holds only two, so
  // a run ends four cycles later than one multiply per cycle would
  localparam int unsigned RunCycles = EngineCycles + 4;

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

  // One multiply step of one coefficient
  typedef struct packed {
    logic             valid;
    step_e            step;
    logic [LaneW-1:0] lane;
    logic [TapW-1:0]  tap;
  } issue_t;

  logic                                            busy_q;
  logic                                            started_all_q;
  logic        [    LaneW-1:0]                     start_lane_q;
  logic        [     TapW-1:0]                     start_tap_q;
  issue_t                                          issue_q;
  logic signed [     OpAW-1:0]                     op_a_q;
  logic signed [     OpBW-1:0]                     op_b_q;
  issue_t                                          mult_issue_q;
  logic signed [    PartW-1:0]                     part_low_q;
  logic signed [    PartW-1:0]                     part_high_q;
  issue_t                                          product_issue_q;
  logic signed [    ProdW-1:0]                     product_q;
  logic        [NNQ_LANES-1:0][NNQ_SKEW_FRC_W-1:0] frac_q;
  logic        [NNQ_LANES-1:0][NNQ_SKEW_INT_W-1:0] int_q;

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------

  // Operand B is split in two, and the two partial products and their sum
  // take a cycle each, so a step of one coefficient takes three cycles. Three
  // coefficients are computed interleaved to keep one multiply in every cycle.
  logic signed [    ProdW-1:0]                     product;
  logic signed [    ProdW-1:0]                     scaled;
  logic signed [     OpAW-1:0]                     partial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_issue_q <= '0;
      part_low_q   <= '0;
      part_high_q  <= '0;
    end else begin
      mult_issue_q <= start_i ? '0 : issue_q;
      part_low_q   <= PartW'(op_a_q) * PartW'($signed({1'b0, op_b_q[SplitW-1:0]}));
      part_high_q  <= PartW'(op_a_q) * PartW'($signed(op_b_q[OpBW-1:SplitW]));
    end
  end

  // The rounding constant of either step enters the sum
  assign product = (ProdW'(part_high_q) <<< SplitW) + ProdW'(part_low_q)
      + ((mult_issue_q.step == StepRecip) ? LastRound : StepRound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_issue_q <= '0;
      product_q       <= '0;
    end else begin
      product_issue_q <= start_i ? '0 : mult_issue_q;
      product_q       <= product;
    end
  end

  assign scaled  = product_q >>> StepShift;
  assign partial = scaled[OpAW-1:0];

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // The next issue continues the coefficient whose product is in product_q,
  // or starts the next coefficient in order once that one is done.
  logic                             last_start;
  logic                             continue_coef;
  logic                             start_coef;
  logic        [NNQ_SKEW_FRC_W-1:0] product_frac;
  logic        [NNQ_SKEW_FRC_W-1:0] start_frac;
  logic signed [          OpBW-1:0] next_op_b;

  assign last_start    = (start_lane_q == LaneLast) && (start_tap_q == TapLast);
  assign continue_coef = product_issue_q.valid && (product_issue_q.step != StepRecip);
  assign start_coef    = !continue_coef && !started_all_q;
  assign product_frac  = frac_q[product_issue_q.lane];
  assign start_frac    = frac_q[start_lane_q];

  // Operand B of the step after the one in product_q
  always_comb begin
    unique case (product_issue_q.step)
      StepPair:  next_op_b = OpBW'(node(product_frac, node_index(product_issue_q.tap, 3'd2)));
      StepNodeC: next_op_b = OpBW'(node(product_frac, node_index(product_issue_q.tap, 3'd3)));
      default:   next_op_b = recip(product_issue_q.tap);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      started_all_q <= 1'b1;
      start_lane_q  <= '0;
      start_tap_q   <= '0;
      issue_q       <= '0;
      op_a_q        <= '0;
      op_b_q        <= '0;
      frac_q        <= '0;
      int_q         <= '0;
    end else if (start_i) begin
      busy_q        <= 1'b1;
      started_all_q <= 1'b0;
      start_lane_q  <= '0;
      start_tap_q   <= TapW'(1);
      issue_q       <= '{valid: 1'b1, step: StepPair, lane: '0, tap: '0};
      for (int lane = 0; lane < NNQ_LANES; lane++) begin
        frac_q[lane] <= skew_i[lane][NNQ_SKEW_FRC_W-1:0];
        int_q[lane]  <= skew_i[lane][NNQ_SKEW_W-1:NNQ_SKEW_FRC_W];
      end
      op_a_q <= OpAW'(node(skew_i[0][NNQ_SKEW_FRC_W-1:0], node_index('0, 3'd0)));
      op_b_q <= OpBW'(node(skew_i[0][NNQ_SKEW_FRC_W-1:0], node_index('0, 3'd1)));
    end else begin
      if (issue_q.valid && issue_q.step == StepRecip && issue_q.lane == LaneLast
          && issue_q.tap == TapLast) begin
        busy_q <= 1'b0;
      end

      if (continue_coef) begin
        issue_q <= '{
            valid: 1'b1,
            step: step_e'(product_issue_q.step + 1'b1),
            lane: product_issue_q.lane,
            tap: product_issue_q.tap
        };
        op_a_q <= partial;
        op_b_q <= next_op_b;
      end else if (start_coef) begin
        issue_q <= '{valid: 1'b1, step: StepPair, lane: start_lane_q, tap: start_tap_q};
        op_a_q <= OpAW'(node(start_frac, node_index(start_tap_q, 3'd0)));
        op_b_q <= OpBW'(node(start_frac, node_index(start_tap_q, 3'd1)));
        started_all_q <= last_start;
        if (start_tap_q == TapLast) begin
          start_lane_q <= start_lane_q + 1'b1;
          start_tap_q  <= '0;
        end else begin
          start_tap_q <= start_tap_q + 1'b1;
        end
      end else begin
        issue_q.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The last product is saturated in the cycle after the multiply
  logic                    high_we;
  logic                    high_last;
  logic signed [HighW-1:0] high;

  assign high_we = product_issue_q.valid && (product_issue_q.step == StepRecip);
  assign high_last = high_we && (product_issue_q.lane == LaneLast)
      && (product_issue_q.tap == TapLast);
  assign high = product_q[ProdW-1:LastShift];

  logic [NNQ_COEF_W-1:0] coef;

  always_comb begin
    if (high > CoefMax) begin
      coef = CoefMax[NNQ_COEF_W-1:0];
    end else if (high < CoefMin) begin
      coef = CoefMin[NNQ_COEF_W-1:0];
    end else begin
      coef = high[NNQ_COEF_W-1:0];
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
      coef_we_q   <= high_we;
      int_we_q    <= high_last;
      coef_lane_q <= product_issue_q.lane;
      coef_tap_q  <= product_issue_q.tap;
      coef_q      <= coef;
    end
  end

  assign busy_o      = busy_q || mult_issue_q.valid || product_issue_q.valid || coef_we_q;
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
    continue_coef |->
      (scaled >= -ProdW'(1 << (OpAW - 1))) && (scaled < ProdW'(1 << (OpAW - 1)))
  );

  a_busy_bounded :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    start_i ##1 (!start_i) [* RunCycles + 2] |=> !busy_o
  );

  a_write_follows_multiply :
  assert property (@(posedge clk) disable iff (!rst_n) coef_we_q |-> $past(issue_q.valid, 3));

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_q.valid |-> (issue_q.tap <= TapLast));

  a_issue_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && !started_all_q |-> issue_q.valid);
`endif

endmodule

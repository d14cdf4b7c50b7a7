// =============================================================================
// nnq_freq_est_fine.sv : sub-block term of the frequency estimate
// =============================================================================

module nnq_freq_est_fine
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned LOW_BIT = P & ~(P - 1),
    localparam int unsigned SUB_LEN = LOW_BIT < 16 ? LOW_BIT : 16,
    localparam int unsigned NUM_SUB = P / SUB_LEN,
    localparam int unsigned LAG_W   = 33,
    localparam int unsigned FINE_W  = 30 - nnq_freq_gain(P)
) (
    input  logic                                               clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                               rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic        [NNQ_PH_W-3:0]                         dphi_i,
    input  logic                                               freq_en_i,
    input  logic        [NNQ_POLS-1:0][NUM_SUB-1:0][LAG_W-1:0] lag_re_i,
    input  logic        [NNQ_POLS-1:0][NUM_SUB-1:0][LAG_W-1:0] lag_im_i,
    output logic signed [  FINE_W-1:0]                         fine_re_o,
    output logic signed [  FINE_W-1:0]                         fine_im_o,
    output logic                                               backward_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned SubShift = $clog2(SUB_LEN);
  localparam int unsigned RestW = 4;
  // 201 / 2^13 is 4 * 64 * 2 pi / 65536, the turn of the fourfold phasor for
  // one unit of dphi, in radians at the phasor's scale of 64
  localparam int unsigned StepFactor = 201;
  localparam int unsigned CoefW = 11;
  localparam int unsigned StepW = RestW + 8;
  localparam int unsigned StepProdW = CoefW + StepW;
  localparam int unsigned StepDrop = 12;
  localparam int unsigned StepHighW = StepProdW - StepDrop;
  localparam int unsigned StepScale = 6;
  localparam int unsigned PhasorW = CoefW + StepScale + 1;
  localparam int unsigned SteerReW = LAG_W + PhasorW;
  localparam int unsigned SteerImW = LAG_W - SubShift + PhasorW;
  localparam int unsigned FineSumW = SteerReW + $clog2(NNQ_POLS * NUM_SUB) + 2;
  localparam int unsigned FineRound = 22;
  localparam int unsigned IndexW = 10;
  localparam int unsigned QuarterW = 8;
  localparam int unsigned TableW = 10;

  typedef struct packed {
    logic signed [LAG_W-1:0] re;
    logic signed [LAG_W-1:0] im;
  } lag_t;

  typedef struct packed {
    logic signed [CoefW-1:0] cos;
    logic signed [CoefW-1:0] sin;
  } phasor_t;

  typedef struct packed {
    logic signed [PhasorW-1:0] cos;
    logic signed [PhasorW-1:0] sin;
  } steer_phasor_t;

  typedef struct packed {
    logic signed [SteerReW-1:0] re;
    logic signed [SteerImW-1:0] im;
  } steer_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  // Full-turn table entry from the first-quadrant table and the quadrant
  function automatic phasor_t table_entry(logic [1:0] quadrant, logic [TableW-1:0] cos_r,
                                          logic [TableW-1:0] sin_r);
    phasor_t e;
    logic signed [CoefW-1:0] c;
    logic signed [CoefW-1:0] s;
    c = signed'({1'b0, cos_r});
    s = signed'({1'b0, sin_r});
    unique case (quadrant)
      2'd0: begin
        e.cos = c;
        e.sin = s;
      end
      2'd1: begin
        e.cos = -s;
        e.sin = c;
      end
      2'd2: begin
        e.cos = -c;
        e.sin = -s;
      end
      default: begin
        e.cos = s;
        e.sin = -c;
      end
    endcase
    return e;
  endfunction

  // Table index of four times a phase, ((4 phi + 32) >>> 6) mod 1024
  function automatic logic [IndexW-1:0] index_of_fourfold(logic [NNQ_PH_W-3:0] phase);
    logic [NNQ_PH_W-1:0] fourfold;
    fourfold = {phase, 2'b00};
    return fourfold[NNQ_PH_W-1-:IndexW] + IndexW'(fourfold[NNQ_PH_W-IndexW-1]);
  endfunction

  // Bits of coef * step that the rounding to the phasor's scale reads
  function automatic logic signed [StepHighW-1:0] step_high(logic signed [CoefW-1:0] coef,
                                                            logic signed [StepW-1:0] step);
    logic signed [StepProdW-1:0] product;
    product = StepProdW'(coef) * StepProdW'(step);
    return StepHighW'(product >>> StepDrop);
  endfunction

  // (coef * step + 2^12) >>> 13 from the bits above 2^12
  function automatic logic signed [StepHighW-1:0] round_step(logic signed [StepHighW-1:0] high);
    logic signed [StepHighW:0] sum;
    sum = {high[StepHighW-1], high} + (StepHighW + 1)'(1);
    return StepHighW'(sum >>> 1);
  endfunction

  function automatic logic signed [FINE_W-1:0] sat_fine(logic signed [FineSumW-1:0] value);
    logic signed [FineSumW-1:0] rounded;
    logic signed [  FINE_W-1:0] result;
    rounded = (value + FineSumW'(1 <<< (FineRound - 1))) >>> FineRound;
    if (rounded > FineSumW'(2 ** (FINE_W - 1) - 1)) begin
      result = FINE_W'(2 ** (FINE_W - 1) - 1);
    end else if (rounded < -FineSumW'(2 ** (FINE_W - 1))) begin
      result = -FINE_W'(2 ** (FINE_W - 1));
    end else begin
      result = FINE_W'(rounded);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Applied frequency
  // ---------------------------------------------------------------------------

  // Fourfold dphi as a phasor. The table entry is turned on by the rest of
  // the index to first order, because the 64-unit steps of the table alone
  // bias the estimate by several units.
  logic          [ NNQ_PH_W-3:0] dphi_beat_q;
  logic          [   IndexW-1:0] dphi_index_q;
  logic signed   [    RestW-1:0] dphi_rest_q;
  logic          [   TableW-1:0] dphi_cos;
  logic          [   TableW-1:0] dphi_sin;
  phasor_t                       dphi_entry_q;
  phasor_t                       dphi_entry_d4_q;
  phasor_t                       dphi_entry_d5_q;
  logic signed   [    StepW-1:0] dphi_step_q;
  logic signed   [StepHighW-1:0] step_cos_high_q;
  logic signed   [StepHighW-1:0] step_sin_high_q;
  logic signed   [StepHighW-1:0] step_cos_q;
  logic signed   [StepHighW-1:0] step_sin_q;
  steer_phasor_t                 dphi_phasor_q;
  steer_phasor_t                 dphi_phasor_late;

  // The rest of four times dphi below the table step is the low bits of dphi.
  // Every stage holds only bits that can change, so that synthesis merges or
  // removes no flop that the equivalence checker would then have to pair.
  always_ff @(posedge clk) begin
    dphi_beat_q  <= freq_en_i ? dphi_i : '0;
    dphi_index_q <= index_of_fourfold(dphi_beat_q);
    dphi_rest_q  <= dphi_beat_q[RestW-1:0];
  end

  nnq_sincos_rom u_dphi_rom (
      .index_i(dphi_index_q[QuarterW-1:0]),
      .cos_o  (dphi_cos),
      .sin_o  (dphi_sin)
  );

  always_ff @(posedge clk) begin
    dphi_entry_q <= table_entry(dphi_index_q[IndexW-1:QuarterW], dphi_cos, dphi_sin);
    dphi_step_q <= StepW'(dphi_rest_q) * $signed(StepW'(StepFactor));
    step_cos_high_q <= step_high(dphi_entry_q.cos, dphi_step_q);
    step_sin_high_q <= step_high(dphi_entry_q.sin, dphi_step_q);
    dphi_entry_d4_q <= dphi_entry_q;
    step_cos_q <= round_step(step_cos_high_q);
    step_sin_q <= round_step(step_sin_high_q);
    dphi_entry_d5_q <= dphi_entry_d4_q;
    dphi_phasor_q.cos <= (PhasorW'(dphi_entry_d5_q.cos) <<< StepScale) - PhasorW'(step_sin_q);
    dphi_phasor_q.sin <= (PhasorW'(dphi_entry_d5_q.sin) <<< StepScale) + PhasorW'(step_cos_q);
  end

  // Two stages, one of them for the border register of the lag products
  nnq_carrier_delay #(
      .data_t(steer_phasor_t),
      .DEPTH (2),
      .RESET (1'b0)
  ) u_dphi_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(dphi_phasor_q),
      .data_o(dphi_phasor_late)
  );

  // ---------------------------------------------------------------------------
  // Lag products
  // ---------------------------------------------------------------------------

  // Registered as they arrive from the polarization slices
  lag_t [NNQ_POLS-1:0][NUM_SUB-1:0] lag_q;
  logic                             backward;
  logic                             backward_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        lag_q[pol][s].re <= lag_re_i[pol][s];
        lag_q[pol][s].im <= lag_im_i[pol][s];
      end
    end
  end

  // A lag product with a negative real part lies outside the range in which
  // its imaginary part over L follows the residual, so its beat takes the
  // ring pairs
  always_comb begin
    backward = 1'b0;
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        backward |= lag_q[pol][s].re[LAG_W-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    backward_q <= backward;
  end

  assign backward_o = backward_q;

  // ---------------------------------------------------------------------------
  // Steer products
  // ---------------------------------------------------------------------------

  // Lag products with the imaginary part over L, turned by +4 dphi. The
  // products are registered apart from their sums, which the beat sum
  // takes.
  steer_t [NNQ_POLS-1:0][NUM_SUB-1:0] steer_cos_q;
  steer_t [NNQ_POLS-1:0][NUM_SUB-1:0] steer_sin_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        logic signed [LAG_W-SubShift-1:0] scaled_im;
        scaled_im = lag_q[pol][s].im[LAG_W-1:SubShift];
        steer_cos_q[pol][s].re <= SteerReW'(lag_q[pol][s].re) * SteerReW'(dphi_phasor_late.cos);
        steer_cos_q[pol][s].im <= SteerImW'(scaled_im) * SteerImW'(dphi_phasor_late.cos);
        steer_sin_q[pol][s].re <= SteerReW'(lag_q[pol][s].re) * SteerReW'(dphi_phasor_late.sin);
        steer_sin_q[pol][s].im <= SteerImW'(scaled_im) * SteerImW'(dphi_phasor_late.sin);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------

  logic signed [FINE_W-1:0] fine_re_q;
  logic signed [FINE_W-1:0] fine_im_q;

  always_ff @(posedge clk) begin
    logic signed [FineSumW-1:0] sum_re;
    logic signed [FineSumW-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        sum_re = sum_re + FineSumW'(steer_cos_q[pol][s].re) - FineSumW'(steer_sin_q[pol][s].im);
        sum_im = sum_im + FineSumW'(steer_cos_q[pol][s].im) + FineSumW'(steer_sin_q[pol][s].re);
      end
    end
    fine_re_q <= sat_fine(sum_re);
    fine_im_q <= sat_fine(sum_im);
  end

  assign fine_re_o = fine_re_q;
  assign fine_im_o = fine_im_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned PhasorStages = 6;
  localparam logic signed [PhasorW-1:0] RestCos = PhasorW'(2 ** TableW - 1) <<< StepScale;

  initial begin
    assert (FineSumW - FineRound >= FINE_W)
    else $fatal(1, "rounded beat sum is narrower than the %0d-bit term", FINE_W);
  end

  // With the estimate off the steer phasor is the table's entry at angle 0
  a_phasor_at_rest : assert property (
    @(posedge clk) disable iff (!rst_n)
    !freq_en_i |-> ##PhasorStages dphi_phasor_q.cos == RestCos && dphi_phasor_q.sin == '0
  );
  // verilog_format: on
`endif

endmodule

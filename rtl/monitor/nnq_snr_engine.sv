// =============================================================================
// nnq_snr_engine.sv : window power ratio to decibels, sequential
// =============================================================================

module nnq_snr_engine
  import nnq_pkg::*;
#(
    parameter int unsigned SYMS_PER_CLK = 48,
    parameter int unsigned ABS_W        = 30,
    parameter int unsigned SQUARE_W     = 38,
    parameter int unsigned POWER_W      = 42,
    parameter int unsigned LOG2_W       = 4,
    parameter int unsigned SPLIT_W      = 20,
    parameter int unsigned SNR_W        = 16
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       start_i,
    input  nnq_fmt_e                   fmt_i,
    input  logic        [  LOG2_W-1:0] log2_i,
    input  logic        [   ABS_W-1:0] abs_i,
    input  logic        [SQUARE_W-1:0] square_i,
    input  logic                       square_carry_i,
    input  logic        [ POWER_W-1:0] dec_i,
    input  logic                       dec_carry_i,
    input  logic        [ POWER_W-1:0] err_i,
    input  logic                       err_carry_i,
    output logic signed [   SNR_W-1:0] snr_o,
    output logic                       done_o,
    output logic                       busy_o
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------

  localparam int unsigned P = SYMS_PER_CLK;

  // The square always takes SquareSteps cycles, so the latency is the same in
  // every build and format
  localparam int unsigned SquareSteps = 32;
  localparam int unsigned StepW = $clog2(SquareSteps);

  localparam int unsigned ScaledW = SQUARE_W + $clog2(P + 1) + (1 << LOG2_W);
  localparam int unsigned ValueW0 = (2 * ABS_W > ScaledW) ? 2 * ABS_W : ScaledW;
  localparam int unsigned ValueW = (ValueW0 > POWER_W) ? ValueW0 : POWER_W;
  localparam int unsigned HalfW = ValueW / 2;
  localparam int unsigned PartW = SQUARE_W - SPLIT_W + $clog2(P + 1);
  localparam int unsigned LeadW = $clog2(ValueW);
  localparam int unsigned FracW = 8;
  localparam int unsigned TableW = 18;
  localparam int unsigned LogW = 24;
  localparam int unsigned DiffW = LogW + 1;
  localparam int unsigned RoundShift = 8;
  localparam int unsigned ShiftedW = DiffW + 1 - RoundShift;

  // Square-sum scaling steps
  localparam logic [StepW-1:0] ScaleLowStep = StepW'(0);
  localparam logic [StepW-1:0] ScaleHighStep = StepW'(1);
  localparam logic [StepW-1:0] ScaleAddStep = StepW'(2);
  localparam logic [StepW-1:0] ScaleShiftStep = StepW'(3);

  // 10 log10(2) in units of 2^-16 dB
  localparam logic [TableW-1:0] DbPerOctave = TableW'(197283);

  localparam logic signed [DiffW:0] RoundBias = (DiffW + 1)'(1 << (RoundShift - 1));
  localparam logic signed [ShiftedW-1:0] SnrMax = ShiftedW'((1 << (SNR_W - 1)) - 1);
  localparam logic signed [ShiftedW-1:0] SnrMin = -ShiftedW'(1 << (SNR_W - 1));

  typedef logic [ValueW-1:0] value_t;
  typedef logic [LeadW-1:0] lead_t;
  typedef logic [FracW-1:0] frac_t;
  typedef logic [LogW-1:0] log_t;

  typedef enum logic [3:0] {
    IDLE,
    SQUARE,
    SUBTRACT_LOW,
    SUBTRACT_HIGH,
    NORMALIZE,
    LOOKUP,
    ACCUMULATE,
    DIFFERENCE,
    OUTPUT
  } state_e;

  function automatic lead_t leading_one(value_t value);
    lead_t lead;
    lead = '0;
    for (int i = 0; i < ValueW; i++) begin
      if (value[i]) begin
        lead = lead_t'(i);
      end
    end
    return lead;
  endfunction

  // The eight bits below the leading one, zero-filled for short values
  function automatic frac_t mantissa(value_t value, lead_t lead);
    return frac_t'({value, FracW'(0)} >> lead);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  state_e             state_q;
  logic   [StepW-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      step_q  <= '0;
    end else begin
      case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q <= SQUARE;
            step_q  <= '0;
          end
        end
        SQUARE: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(SquareSteps - 1)) begin
            state_q <= SUBTRACT_LOW;
          end
        end
        SUBTRACT_LOW:  state_q <= SUBTRACT_HIGH;
        SUBTRACT_HIGH: state_q <= NORMALIZE;
        NORMALIZE:     state_q <= LOOKUP;
        LOOKUP:        state_q <= ACCUMULATE;
        ACCUMULATE:    state_q <= DIFFERENCE;
        DIFFERENCE:    state_q <= OUTPUT;
        default:       state_q <= IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------

  // The split sums arrive with the carry out of their low part still pending.
  // It is added to the high part in the first step of the square loop.
  nnq_fmt_e                   fmt_q;
  logic     [     LOG2_W-1:0] log2_q;
  logic     [      ABS_W-1:0] abs_q;
  logic     [   SQUARE_W-1:0] square_q;
  logic     [    POWER_W-1:0] dec_q;
  logic     [    POWER_W-1:0] err_q;
  logic                       square_carry_q;
  logic                       dec_carry_q;
  logic                       err_carry_q;
  logic     [SquareSteps-1:0] multiplier_q;
  logic                       first_step;

  assign first_step = state_q == SQUARE && step_q == ScaleLowStep;

  always_ff @(posedge clk) begin
    if (state_q == IDLE && start_i) begin
      fmt_q          <= fmt_i;
      log2_q         <= log2_i;
      abs_q          <= abs_i;
      square_q       <= square_i;
      dec_q          <= dec_i;
      err_q          <= err_i;
      square_carry_q <= square_carry_i;
      dec_carry_q    <= dec_carry_i;
      err_carry_q    <= err_carry_i;
      multiplier_q   <= SquareSteps'(abs_i);
    end else if (state_q == SQUARE) begin
      multiplier_q <= multiplier_q >> 1;
      if (first_step) begin
        square_q[SQUARE_W-1:SPLIT_W] <= square_q[SQUARE_W-1:SPLIT_W] + square_carry_q;
        dec_q[POWER_W-1:SPLIT_W]     <= dec_q[POWER_W-1:SPLIT_W] + dec_carry_q;
        err_q[POWER_W-1:SPLIT_W]     <= err_q[POWER_W-1:SPLIT_W] + err_carry_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Square of the absolute sum
  // ---------------------------------------------------------------------------

  // Least significant bit first, so each step adds only ABS_W bits. After the
  // last step the product is {acc_q, low_q}.
  logic   [      ABS_W-1:0] acc_q;
  logic   [SquareSteps-1:0] low_q;
  logic   [        ABS_W:0] acc_sum;
  value_t                   product;

  // The add is split in two with the upper half formed for both carries,
  // because a plain ripple add of ABS_W bits misses the clock
  localparam int unsigned AccLowW = ABS_W / 2;
  localparam int unsigned AccHighW = ABS_W - AccLowW;

  logic [ ABS_W-1:0] addend;
  logic [ AccLowW:0] acc_low;
  logic [AccHighW:0] acc_high0;
  logic [AccHighW:0] acc_high1;

  assign addend = multiplier_q[0] ? abs_q : '0;
  assign acc_low = (AccLowW + 1)'(acc_q[AccLowW-1:0]) + (AccLowW + 1)'(addend[AccLowW-1:0]);
  assign acc_high0 = (AccHighW + 1)'(acc_q[ABS_W-1:AccLowW]) + (AccHighW + 1)'(addend[ABS_W-1:AccLowW]);
  assign acc_high1 = (AccHighW + 1)'(acc_q[ABS_W-1:AccLowW]) + (AccHighW + 1)'(addend[ABS_W-1:AccLowW])
                   + 1'b1;
  assign acc_sum = {acc_low[AccLowW] ? acc_high1 : acc_high0, acc_low[AccLowW-1:0]};
  assign product = value_t'({acc_q, low_q});

  always_ff @(posedge clk) begin
    if (state_q == IDLE) begin
      acc_q <= '0;
    end else if (state_q == SQUARE) begin
      acc_q <= acc_sum[ABS_W:1];
      low_q <= {acc_sum[0], low_q[SquareSteps-1:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Numerator and denominator
  // ---------------------------------------------------------------------------

  // The denominator scales the square sum by 2 N P in four steps, low part,
  // high part, their sum and the shift, while the square loop runs. The
  // subtraction then takes one cycle for each half.
  value_t             num_q;
  value_t             den_q;
  logic   [PartW-1:0] part_q;
  logic               borrow_q;
  logic   [  HalfW:0] low_diff;

  assign low_diff = (HalfW + 1)'(den_q[HalfW-1:0]) - (HalfW + 1)'(product[HalfW-1:0]);

  always_ff @(posedge clk) begin
    case (state_q)
      SQUARE: begin
        if (step_q == ScaleLowStep) begin
          den_q <= value_t'(square_q[SPLIT_W-1:0]) * value_t'(P);
        end else if (step_q == ScaleHighStep) begin
          part_q <= PartW'(square_q[SQUARE_W-1:SPLIT_W]) * PartW'(P);
        end else if (step_q == ScaleAddStep) begin
          den_q <= den_q + (value_t'(part_q) << SPLIT_W);
        end else if (step_q == ScaleShiftStep) begin
          den_q <= den_q << ((LOG2_W + 1)'(log2_q) + 1'b1);
        end
      end
      SUBTRACT_LOW: begin
        if (fmt_q == NNQ_FMT_16QAM) begin
          num_q    <= value_t'(dec_q);
          den_q    <= value_t'(err_q);
          borrow_q <= 1'b0;
        end else begin
          num_q            <= product;
          den_q[HalfW-1:0] <= low_diff[HalfW-1:0];
          borrow_q         <= low_diff[HalfW];
        end
      end
      SUBTRACT_HIGH: begin
        if (fmt_q != NNQ_FMT_16QAM) begin
          den_q[ValueW-1:HalfW] <= den_q[ValueW-1:HalfW] - num_q[ValueW-1:HalfW] - borrow_q;
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Leading one and mantissa
  // ---------------------------------------------------------------------------

  lead_t lead_num;
  lead_t lead_den;
  lead_t lead_num_q;
  lead_t lead_den_q;
  logic  num_zero_q;
  logic  den_zero_q;
  frac_t frac_num_q;
  frac_t frac_den_q;

  assign lead_num = leading_one(num_q);
  assign lead_den = leading_one(den_q);

  always_ff @(posedge clk) begin
    if (state_q == NORMALIZE) begin
      lead_num_q <= lead_num;
      lead_den_q <= lead_den;
      num_zero_q <= num_q == '0;
      den_zero_q <= den_q == '0;
      frac_num_q <= mantissa(num_q, lead_num);
      frac_den_q <= mantissa(den_q, lead_den);
    end
  end

  // ---------------------------------------------------------------------------
  // Logarithms
  // ---------------------------------------------------------------------------

  logic        [TableW-1:0] table_num;
  logic        [TableW-1:0] table_den;
  logic        [TableW-1:0] table_num_q;
  logic        [TableW-1:0] table_den_q;
  log_t                     base_num_q;
  log_t                     base_den_q;
  log_t                     log_num_q;
  log_t                     log_den_q;
  logic signed [ DiffW-1:0] diff_q;

  nnq_snr_log_rom u_rom_num (
      .index_i(frac_num_q),
      .value_o(table_num)
  );

  nnq_snr_log_rom u_rom_den (
      .index_i(frac_den_q),
      .value_o(table_den)
  );

  always_ff @(posedge clk) begin
    case (state_q)
      LOOKUP: begin
        table_num_q <= table_num;
        table_den_q <= table_den;
        base_num_q  <= log_t'(lead_num_q) * log_t'(DbPerOctave);
        base_den_q  <= log_t'(lead_den_q) * log_t'(DbPerOctave);
      end
      ACCUMULATE: begin
        log_num_q <= base_num_q + log_t'(table_num_q);
        log_den_q <= base_den_q + log_t'(table_den_q);
      end
      DIFFERENCE: begin
        diff_q <= DiffW'(log_num_q) - DiffW'(log_den_q);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  logic signed [ShiftedW-1:0] shifted;
  logic signed [SNR_W-1:0]    snr_q;

  assign shifted = ShiftedW'(((DiffW + 1)'(diff_q) + RoundBias) >>> RoundShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_q <= '0;
    end else if (state_q == OUTPUT) begin
      if (num_zero_q) begin
        snr_q <= SnrMin[SNR_W-1:0];
      end else if (den_zero_q) begin
        snr_q <= SnrMax[SNR_W-1:0];
      end else if (shifted > SnrMax) begin
        snr_q <= SnrMax[SNR_W-1:0];
      end else if (shifted < SnrMin) begin
        snr_q <= SnrMin[SNR_W-1:0];
      end else begin
        snr_q <= shifted[SNR_W-1:0];
      end
    end
  end

  assign snr_o  = snr_q;
  assign done_o = state_q == OUTPUT;
  assign busy_o = state_q != IDLE;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (ABS_W <= SquareSteps)
    else $fatal(1, "absolute sum of %0d bits is longer than the square loop", ABS_W);
    assert (SPLIT_W < SQUARE_W && SPLIT_W < POWER_W)
    else $fatal(1, "split at bit %0d leaves no high part", SPLIT_W);
    assert (ValueW <= (1 << LeadW))
    else $fatal(1, "leading-one position does not fit %0d bits", LeadW);
    assert (longint'(ValueW) * 197283 + (1 << TableW) < (longint'(1) << LogW))
    else $fatal(1, "logarithm does not fit %0d bits", LogW);
  end

  // verilog_format: off
  a_start_when_idle : assert property (
    @(posedge clk) disable iff (!rst_n)
    start_i |-> state_q == IDLE
  );

  a_qpsk_error_not_negative : assert property (
    @(posedge clk) disable iff (!rst_n)
    state_q == SUBTRACT_LOW && fmt_q == NNQ_FMT_QPSK |-> den_q >= product
  );

  a_snr_held : assert property (
    @(posedge clk) disable iff (!rst_n)
    state_q != OUTPUT |=> $stable(snr_q)
  );
  // verilog_format: on
`endif

endmodule

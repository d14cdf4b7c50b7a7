// =============================================================================
// nnq_cdc_output.sv : overlap drop, output beats and saturation counters
// =============================================================================

module nnq_cdc_output
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type time_block_t = struct packed {
      nnq_cdc_tag_t                                       tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE-1:0] points;
    },
    parameter type beat_t = struct packed {
      logic                                                              valid;
      logic [NNQ_CDC_LANES-1:0][3*CFG.FFT_SIZE/8-1:0][NNQ_CDC_SMP_W-1:0] lanes;
    }
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Time block, cycle Y
    // verilator lint_off UNUSEDSIGNAL
    // The overlap points, the tag's kind and stamp are not sent on
    input time_block_t block_i,
    // verilator lint_on UNUSEDSIGNAL

    // Output beats, cycles Y + 1 and Y + 2
    output beat_t beat_o,

    // Saturation counters
    output logic [NNQ_CDC_POLS-1:0][NNQ_CDC_SATCNT_W-1:0] sat_count_o,
    input  logic [NNQ_CDC_POLS-1:0]                       sat_clear_i,
    output logic                                          sat_event_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned M = cdc_overlap(CFG);
  localparam int unsigned S = cdc_samples(CFG);

  localparam int unsigned Beats = 2;
  localparam int unsigned Parts = 2;

  // Values of one polarization in a beat, and their count in groups
  localparam int unsigned Values = Parts * S;
  localparam int unsigned GroupSize = 12;
  localparam int unsigned Groups = (Values + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = $clog2(GroupSize + 1);
  localparam int unsigned CountW = $clog2(Values + 1);
  localparam int unsigned MaxRows = (GroupSize > Groups) ? GroupSize : Groups;

  localparam int unsigned ShiftedW = NNQ_CDC_SPEC_W - NNQ_CDC_OUT_SHIFT;

  typedef logic signed [NNQ_CDC_SMP_W-1:0] smp_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic [NNQ_CDC_LANES-1:0][S-1:0][NNQ_CDC_SMP_W-1:0] lanes_t;
  typedef logic [NNQ_CDC_POLS-1:0][Groups-1:0][GroupW-1:0] parts_t;
  typedef logic [NNQ_CDC_POLS-1:0][CountW-1:0] counts_t;
  typedef logic [MaxRows-1:0][CountW-1:0] rows_t;
  typedef logic [NNQ_CDC_SATCNT_W-1:0] sat_count_t;

  localparam shifted_t OutMax = shifted_t'((1 << (NNQ_CDC_SMP_W - 1)) - 1);
  localparam shifted_t OutMin = -shifted_t'(1 << (NNQ_CDC_SMP_W - 1));

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic saturated;
    smp_t value;
  } converted_t;

  // The saturation flag is decided from the truncated value and the rounding
  // bit, so the group counts below do not wait for the increment.
  function automatic converted_t convert(logic signed [NNQ_CDC_SPEC_W-1:0] y);
    shifted_t   shifted;
    logic       half;
    logic       high;
    logic       low;
    converted_t result;
    shifted = y[NNQ_CDC_SPEC_W-1:NNQ_CDC_OUT_SHIFT];
    half    = y[NNQ_CDC_OUT_SHIFT-1];
    high    = shifted > OutMax || (shifted == OutMax && half);
    low     = shifted < OutMin - 1 || (shifted == OutMin - 1 && !half);
    if (high) begin
      result.value = smp_t'(OutMax);
    end else if (low) begin
      result.value = smp_t'(OutMin);
    end else begin
      result.value = smp_t'(shifted) + smp_t'({1'b0, half});
    end
    result.saturated = high || low;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Carry-save count
  // ---------------------------------------------------------------------------

  function automatic int unsigned rows_after_level(int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned csa_levels(int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (rows > 2) begin
      rows = rows_after_level(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned MaxLevels = csa_levels(MaxRows);

  // Sum of the first `rows` rows: 3:2 compressors down to two rows, then one
  // carry-propagate add. The row counts follow from `rows`, a constant at
  // every call, so the loops unroll to a fixed tree.
  function automatic logic [CountW-1:0] row_sum(rows_t rows_in, int unsigned rows);
    rows_t                    level;
    logic        [CountW-1:0] a;
    logic        [CountW-1:0] b;
    logic        [CountW-1:0] c;
    int unsigned              live;
    int unsigned              triples;
    level = rows_in;
    live  = rows;
    for (int unsigned l = 0; l < MaxLevels; l++) begin
      if (live > 2) begin
        triples = live / 3;
        for (int unsigned g = 0; g < MaxRows / 3; g++) begin
          if (g < triples) begin
            a            = level[3*g];
            b            = level[3*g+1];
            c            = level[3*g+2];
            level[2*g]   = a ^ b ^ c;
            level[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
          end
        end
        for (int unsigned r = 0; r < 2; r++) begin
          if (r < live % 3) begin
            level[2*triples+r] = level[3*triples+r];
          end
        end
        live = rows_after_level(live);
      end
    end
    if (live < 2) begin
      level[1] = '0;
    end
    return level[0] + level[1];
  endfunction

  // Stage 1: counts of groups of GroupSize flags
  function automatic logic [Groups-1:0][GroupW-1:0] group_counts(
      logic [Groups*GroupSize-1:0] flags);
    logic  [Groups-1:0][GroupW-1:0] counts;
    rows_t                          rows;
    for (int unsigned g = 0; g < Groups; g++) begin
      rows = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        rows[i] = CountW'(flags[g*GroupSize+i]);
      end
      counts[g] = GroupW'(row_sum(rows, GroupSize));
    end
    return counts;
  endfunction

  // Stage 2: sum of the group counts
  function automatic logic [CountW-1:0] beat_count(logic [Groups-1:0][GroupW-1:0] counts);
    rows_t rows;
    rows = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      rows[g] = CountW'(counts[g]);
    end
    return row_sum(rows, Groups);
  endfunction

  // ---------------------------------------------------------------------------
  // Repack, convert and count groups
  // ---------------------------------------------------------------------------

  // Beat b takes y[M + b S] to y[M + b S + S - 1]
  lanes_t [Beats-1:0]                                         converted;
  logic   [Beats-1:0][NNQ_CDC_POLS-1:0][Groups*GroupSize-1:0] sat_flags;
  parts_t [Beats-1:0]                                         parts;

  always_comb begin
    converted_t re;
    converted_t im;
    sat_flags = '0;
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
        for (int unsigned i = 0; i < S; i++) begin
          re                              = convert(block_i.points[pol][M+beat*S+i].re);
          im                              = convert(block_i.points[pol][M+beat*S+i].im);
          converted[beat][2*pol][i]       = re.value;
          converted[beat][2*pol+1][i]     = im.value;
          sat_flags[beat][pol][Parts*i]   = re.saturated;
          sat_flags[beat][pol][Parts*i+1] = im.saturated;
        end
        parts[beat][pol] = group_counts(sat_flags[beat][pol]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------

  // The second beat and its group counts wait one cycle
  logic   out_valid_q;
  lanes_t out_lanes_q;
  parts_t out_parts_q;
  logic   next_valid_q;
  lanes_t next_lanes_q;
  parts_t next_parts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= block_i.tag.valid || next_valid_q;
      next_valid_q <= block_i.tag.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (block_i.tag.valid) begin
      out_lanes_q  <= converted[0];
      out_parts_q  <= parts[0];
      next_lanes_q <= converted[1];
      next_parts_q <= parts[1];
    end else if (next_valid_q) begin
      out_lanes_q <= next_lanes_q;
      out_parts_q <= next_parts_q;
    end
  end

  assign beat_o.valid = out_valid_q;
  assign beat_o.lanes = out_lanes_q;

  // ---------------------------------------------------------------------------
  // Saturation counters
  // ---------------------------------------------------------------------------

  // Stage 2 runs in the cycle the beat is presented, the addition one later
  counts_t    count_q;
  sat_count_t [NNQ_CDC_POLS-1:0] counter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned pol = 0; pol < NNQ_CDC_POLS; pol++) begin
        count_q[pol] <= out_valid_q ? beat_count(out_parts_q[pol]) : '0;
      end
    end
  end

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_counter
    logic [NNQ_CDC_SATCNT_W:0] sum;

    assign sum = {1'b0, counter_q[pol]} + (NNQ_CDC_SATCNT_W + 1)'(count_q[pol]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[pol] <= '0;
      end else if (sat_clear_i[pol]) begin
        counter_q[pol] <= '0;
      end else if (sum[NNQ_CDC_SATCNT_W]) begin
        counter_q[pol] <= '1;
      end else begin
        counter_q[pol] <= sum[NNQ_CDC_SATCNT_W-1:0];
      end
    end
  end

  assign sat_count_o = counter_q;
  assign sat_event_o = |count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (GroupSize < (1 << GroupW) && Values < (1 << CountW))
    else $fatal(1, "count widths too narrow");
  end

  function automatic logic [CountW-1:0] plain_sum(logic [Groups-1:0][GroupW-1:0] counts);
    logic [CountW-1:0] sum;
    sum = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      sum += CountW'(counts[g]);
    end
    return sum;
  endfunction

  // verilog_format: off
  for (genvar beat = 0; beat < Beats; beat++) begin : g_group_check
    for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
      for (genvar g = 0; g < Groups; g++) begin : g_group
        a_group_count : assert property (
          @(posedge clk) disable iff (!rst_n)
          block_i.tag.valid |-> parts[beat][pol][g]
              == GroupW'($countones(sat_flags[beat][pol][g*GroupSize+:GroupSize]))
        );
      end
    end
  end

  a_blocks_apart : assert property (
    @(posedge clk) disable iff (!rst_n)
    block_i.tag.valid |=> !block_i.tag.valid
  );

  a_two_beats_per_block : assert property (
    @(posedge clk) disable iff (!rst_n)
    block_i.tag.valid |=> beat_o.valid ##1 beat_o.valid
  );

  a_beats_only_from_blocks : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && beat_o.valid
    |-> $past(block_i.tag.valid) || $past(next_valid_q)
  );

  a_count_only_for_beats : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && count_q != '0 |-> $past(out_valid_q)
  );

  for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_counter_check
    a_counter_holds_at_top : assert property (
      @(posedge clk) disable iff (!rst_n)
      counter_q[pol] == '1 && !sat_clear_i[pol] |=> counter_q[pol] == '1
    );

    a_clear_wins : assert property (
      @(posedge clk) disable iff (!rst_n)
      sat_clear_i[pol] |=> counter_q[pol] == '0
    );

    a_count_is_sum_of_groups : assert property (
      @(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $past(out_valid_q)
      |-> count_q[pol] == $past(plain_sum(out_parts_q[pol]))
    );
  end
  // verilog_format: on
`endif

endmodule

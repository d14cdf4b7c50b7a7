// =============================================================================
// nnq_timing.sv : Gardner timing detector and loop filter
// =============================================================================

module nnq_timing
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned S       = 2 * P,
    localparam int unsigned SHIFT_W = 5,
    localparam int unsigned INTEG_W = 32
) (
    input  logic                                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic        [NNQ_LANES-1:0][S-1:0][NNQ_BFI_W-1:0] samples_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid flag of the tag is used
    input  nnq_tag_t                                          tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              ted_en_i,
    input  logic        [  SHIFT_W-1:0]                       kp_shift_i,
    input  logic        [  SHIFT_W-1:0]                       ki_shift_i,
    output logic signed [NNQ_TED_W-1:0]                       ted_o,
    output logic                                              ted_valid_o,
    output logic signed [  INTEG_W-1:0]                       integ_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Terms = NNQ_LANES * P;
  localparam int unsigned DiffW = NNQ_BFI_W + 1;
  localparam int unsigned ProdW = DiffW + NNQ_BFI_W;
  localparam int unsigned Rows = Terms + 1;
  localparam int unsigned SumW = ProdW + $clog2(Rows);
  localparam int unsigned SumShift = $clog2(Terms);
  localparam int unsigned ShiftedW = SumW - SumShift;

  localparam logic [SumW-1:0] RoundBias = SumW'(1 << (SumShift - 1));

  localparam logic signed [ShiftedW-1:0] WordMax = ShiftedW'((1 << (NNQ_TED_W - 1)) - 1);
  localparam logic signed [ShiftedW-1:0] WordMin = -ShiftedW'(1 << (NNQ_TED_W - 1));

  typedef logic signed [NNQ_BFI_W-1:0] sample_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProdW-1:0] prod_t;

  // ---------------------------------------------------------------------------
  // Stage 1: symbol differences (cycle t + 8)
  // ---------------------------------------------------------------------------

  // Samples of even index are on time and odd ones fall between symbols. The
  // first symbol of a beat reaches back to the last two samples of the
  // previous valid beat.
  sample_t [NNQ_LANES-1:0][1:0] history_q;
  diff_t [NNQ_LANES-1:0][P-1:0] diff_d;
  diff_t [NNQ_LANES-1:0][P-1:0] diff_s1;
  sample_t [NNQ_LANES-1:0][P-1:0] mid_d;
  sample_t [NNQ_LANES-1:0][P-1:0] mid_s1;
  logic valid_s1;

  always_comb begin
    for (int lane = 0; lane < NNQ_LANES; lane++) begin
      diff_d[lane][0] = DiffW'($signed(samples_i[lane][0])) - DiffW'(history_q[lane][0]);
      mid_d[lane][0]  = history_q[lane][1];
      for (int n = 1; n < P; n++) begin
        diff_d[lane][n] = DiffW'($signed(samples_i[lane][2*n])) -
            DiffW'($signed(samples_i[lane][2*n-2]));
        mid_d[lane][n] = samples_i[lane][2*n-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      valid_s1  <= 1'b0;
    end else begin
      if (tag_i.valid) begin
        for (int lane = 0; lane < NNQ_LANES; lane++) begin
          history_q[lane][0] <= samples_i[lane][S-2];
          history_q[lane][1] <= samples_i[lane][S-1];
        end
      end
      valid_s1 <= tag_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    diff_s1 <= diff_d;
    mid_s1  <= mid_d;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products (cycle t + 9)
  // ---------------------------------------------------------------------------

  prod_t [Terms-1:0] prod_s2;
  logic              valid_s2;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NNQ_LANES; lane++) begin
      for (int n = 0; n < P; n++) begin
        prod_s2[lane*P+n] <= ProdW'(diff_s1[lane][n]) * ProdW'(mid_s1[lane][n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: compression (cycle t + 10)
  // ---------------------------------------------------------------------------

  logic [Rows-1:0][SumW-1:0] rows;
  logic [     1:0][SumW-1:0] pair;
  logic [     1:0][SumW-1:0] pair_s3;
  logic                      valid_s3;

  // The rounding bias rides in the tree, so the scaling below is a shift
  always_comb begin
    rows[0] = RoundBias;
    for (int t = 0; t < Terms; t++) begin
      rows[t+1] = SumW'(prod_s2[t]);
    end
  end

  nnq_bf_csa #(
      .ROWS_IN (Rows),
      .ROWS_OUT(2),
      .WIDTH   (SumW)
  ) u_csa (
      .rows_i(rows),
      .rows_o(pair)
  );

  always_ff @(posedge clk) begin
    pair_s3 <= pair;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: beat sum (cycle t + 11)
  // ---------------------------------------------------------------------------

  logic signed [SumW-1:0] sum_s4;
  logic                   valid_s4;

  always_ff @(posedge clk) begin
    sum_s4 <= pair_s3[0] + pair_s3[1];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: scale and saturate (cycle t + 12)
  // ---------------------------------------------------------------------------

  logic signed [ ShiftedW-1:0] shifted;
  logic signed [NNQ_TED_W-1:0] detect_s5;
  logic                        valid_s5;

  assign shifted = ShiftedW'(sum_s4 >>> SumShift);

  always_ff @(posedge clk) begin
    if (shifted > WordMax) begin
      detect_s5 <= WordMax[NNQ_TED_W-1:0];
    end else if (shifted < WordMin) begin
      detect_s5 <= WordMin[NNQ_TED_W-1:0];
    end else begin
      detect_s5 <= shifted[NNQ_TED_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filter (cycles t + 13 to t + 16)
  // ---------------------------------------------------------------------------

  nnq_timing_filter #(
      .SHIFT_W(SHIFT_W),
      .INTEG_W(INTEG_W)
  ) u_filter (
      .clk        (clk),
      .rst_n      (rst_n),
      .detect_i   (detect_s5),
      .valid_i    (valid_s5),
      .ted_en_i   (ted_en_i),
      .kp_shift_i (kp_shift_i),
      .ki_shift_i (ki_shift_i),
      .ted_o      (ted_o),
      .ted_valid_o(ted_valid_o),
      .integ_o    (integ_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = 9;

  initial begin
    assert (SumShift >= 1)
    else $fatal(1, "beat sum needs a rounding shift");
    assert ((1 << SumShift) >= Terms)
    else $fatal(1, "scaling shift %0d is short of %0d terms", SumShift, Terms);
  end

  // Counts the cycles since reset so the latency check starts with a full pipe
  logic [Latency-1:0] out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= '0;
    end else begin
      out_of_reset_q <= {out_of_reset_q[Latency-2:0], 1'b1};
    end
  end

  // verilog_format: off
  a_history_held_in_gaps : assert property (
    @(posedge clk) disable iff (!rst_n)
    !tag_i.valid |=> $stable(history_q)
  );

  a_word_latency : assert property (
    @(posedge clk) disable iff (!rst_n)
    out_of_reset_q[Latency-1] |-> ted_valid_o == $past(tag_i.valid, Latency)
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_freq_est_pol.sv : frequency estimate terms of one polarization
// =============================================================================

module nnq_freq_est_pol
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned INDEX_W = 10,
    localparam int unsigned SUM_W   = 2 * NNQ_Y_W + 1 + $clog2(P),
    localparam int unsigned LOW_BIT = P & ~(P - 1),
    localparam int unsigned SUB_LEN = LOW_BIT < 16 ? LOW_BIT : 16,
    localparam int unsigned NUM_SUB = P / SUB_LEN,
    localparam int unsigned LAG_W   = 33
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t      [       P-1:0]              y_i,
    input  logic                                    valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The format, the ring thresholds and the table indexes are read only in a
    // build with 16QAM
    input  logic                                    qam_i,
    input  logic        [NNQ_R2_W-1:0]              th12_i,
    input  logic        [NNQ_R2_W-1:0]              th23_i,
    input  logic                                    first_i,
    input  logic        [       P-1:0][INDEX_W-1:0] index4_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    restart_i,
    output logic signed [   SUM_W-1:0]              sum_re_o,
    output logic signed [   SUM_W-1:0]              sum_im_o,
    output logic        [ NUM_SUB-1:0][  LAG_W-1:0] lag_re_o,
    output logic        [ NUM_SUB-1:0][  LAG_W-1:0] lag_im_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned ProdW = 2 * NNQ_Y_W + 1;
  localparam int unsigned Arity = 8;
  localparam int unsigned TreeStages = 2;
  localparam int unsigned BlockLat = 6;
  localparam int unsigned DiffShift = 6;
  localparam int unsigned RadiusW = NNQ_R2_W + 2;
  localparam int unsigned SquareShift = 7;

  localparam int YMax = 2 ** (NNQ_Y_W - 1) - 1;
  localparam int YMin = -(2 ** (NNQ_Y_W - 1));

  typedef struct packed {
    logic signed [ProdW-1:0] re;
    logic signed [ProdW-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  function automatic prod_t mul_conj(nnq_y_t a, nnq_y_t b);
    prod_t p;
    p.re = ProdW'(a.re) * ProdW'(b.re) + ProdW'(a.im) * ProdW'(b.im);
    p.im = ProdW'(a.im) * ProdW'(b.re) - ProdW'(a.re) * ProdW'(b.im);
    return p;
  endfunction

  function automatic prod_t square(nnq_y_t a);
    prod_t p;
    p.re = ProdW'(a.re) * ProdW'(a.re) - ProdW'(a.im) * ProdW'(a.im);
    p.im = (ProdW'(a.re) * ProdW'(a.im)) <<< 1;
    return p;
  endfunction

  function automatic logic signed [NNQ_Y_W-1:0] round_sat(logic signed [ProdW-1:0] value,
                                                          int unsigned shift);
    int rounded;
    rounded = (int'(value) + (1 <<< (shift - 1))) >>> shift;
    if (rounded > YMax) begin
      return NNQ_Y_W'(YMax);
    end else if (rounded < YMin) begin
      return NNQ_Y_W'(YMin);
    end
    return NNQ_Y_W'(rounded);
  endfunction

  function automatic prod_t half(prod_t value);
    prod_t h;
    h.re = value.re >>> 1;
    h.im = value.im >>> 1;
    return h;
  endfunction

  function automatic logic signed [RadiusW-1:0] radius_excess(logic [NNQ_R2_W-1:0] threshold,
                                                              nnq_y_t y);
    return RadiusW'(y.re) * RadiusW'(y.re) + RadiusW'(y.im) * RadiusW'(y.im) -
        $signed({2'b00, threshold});
  endfunction

  function automatic nnq_y_t round_sat_pair(prod_t value, int unsigned shift);
    nnq_y_t y;
    y.re = round_sat(value.re, shift);
    y.im = round_sat(value.im, shift);
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------

  logic [BlockLat:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BlockLat-1:1], valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol differences
  // ---------------------------------------------------------------------------

  nnq_y_t [P-1:0] y_q;
  nnq_y_t         last_q;
  nnq_y_t [  P:0] sequence_d;
  prod_t  [P-1:0] diff_q;
  nnq_y_t [P-1:0] diff_sat_q;

  // Input register, so no multiplier hangs off the slice's ports
  always_ff @(posedge clk) begin
    y_q <= y_i;
  end

  // Last symbol of the previous valid beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (restart_i) begin
      last_q <= '0;
    end else if (valid_q[1]) begin
      last_q <= y_q[P-1];
    end
  end

  always_comb begin
    sequence_d[0] = last_q;
    for (int n = 0; n < P; n++) begin
      sequence_d[n+1] = y_q[n];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      diff_q[n] <= mul_conj(sequence_d[n+1], sequence_d[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring selection
  // ---------------------------------------------------------------------------

  logic         qam_diff;
  logic [P-1:0] keep_q;

  if (CFG.EN_16QAM) begin : g_rings
    logic                qam_q;
    logic                qam_ring_q;
    logic [NNQ_R2_W-1:0] th12_q;
    logic [NNQ_R2_W-1:0] th23_q;
    logic [         P:0] ring_q;

    // The thresholds and the format are taken with the symbols
    always_ff @(posedge clk) begin
      qam_q      <= qam_i;
      th12_q     <= th12_i;
      th23_q     <= th23_i;
      qam_ring_q <= qam_q;
    end

    // Inner or outer ring, |y|^2 < TH12 or not |y|^2 < TH23, each test the
    // sign of one sum of squares
    always_ff @(posedge clk) begin
      for (int k = 0; k <= P; k++) begin
        logic signed [RadiusW-1:0] over12;
        logic signed [RadiusW-1:0] over23;
        over12 = radius_excess(th12_q, sequence_d[k]);
        over23 = radius_excess(th23_q, sequence_d[k]);
        ring_q[k] <= over12[RadiusW-1] || !over23[RadiusW-1];
      end
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        keep_q[n] <= !qam_ring_q || (ring_q[n+1] && ring_q[n]);
      end
    end

    assign qam_diff = qam_ring_q;

    // -------------------------------------------------------------------------
    // Sub-block term
    // -------------------------------------------------------------------------

    // Sub-blocks of the largest power of two that divides P, at most 16
    localparam int unsigned SubShift = $clog2(SUB_LEN);
    localparam int unsigned SquareRound = 6;
    localparam int unsigned CoefW = 11;
    localparam int unsigned TurnedW = ProdW + CoefW + 1;
    localparam int unsigned BlockSumW = TurnedW + SubShift + 1;
    localparam int unsigned BlockRound = 15;
    localparam int unsigned BlockW = 16;
    localparam int unsigned QuarterW = 8;
    localparam int unsigned TableW = 10;

    typedef struct packed {
      logic signed [CoefW-1:0] cos;
      logic signed [CoefW-1:0] sin;
    } phasor_t;

    typedef struct packed {
      logic signed [TurnedW-1:0] re;
      logic signed [TurnedW-1:0] im;
    } turned_t;

    typedef struct packed {
      logic signed [BlockW-1:0] re;
      logic signed [BlockW-1:0] im;
    } block_t;

    typedef struct packed {
      logic signed [LAG_W-1:0] re;
      logic signed [LAG_W-1:0] im;
    } lag_t;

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

    // One return at the end, so coverage counts the saturating arms
    function automatic logic signed [BlockW-1:0] sat_block(logic signed [BlockSumW-1:0] value);
      logic signed [BlockSumW-1:0] rounded;
      logic signed [   BlockW-1:0] result;
      rounded = (value + BlockSumW'(1 <<< (BlockRound - 1))) >>> BlockRound;
      if (rounded > BlockSumW'(2 ** (BlockW - 1) - 1)) begin
        result = {1'b0, {(BlockW - 1) {1'b1}}};
      end else if (rounded < -BlockSumW'(2 ** (BlockW - 1))) begin
        result = {1'b1, {(BlockW - 1) {1'b0}}};
      end else begin
        result = BlockW'(rounded);
      end
      return result;
    endfunction

    // Beat flags
    logic [  3:1] qam_pipe_q;
    logic [  5:1] first_q;
    logic [P-1:0] ring_late_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qam_pipe_q <= '0;
        first_q    <= '0;
      end else begin
        qam_pipe_q <= {qam_pipe_q[2:1], qam_i};
        first_q    <= {first_q[4:1], first_i};
      end
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        ring_late_q[n] <= ring_q[n+1];
      end
    end

    // Fourth powers
    prod_t  [P-1:0] fine_sq_q;
    nnq_y_t [P-1:0] fine_sq_sat_q;
    prod_t  [P-1:0] fine_fourth_q;

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        fine_sq_q[n]     <= square(y_q[n]);
        fine_sq_sat_q[n] <= round_sat_pair(fine_sq_q[n], SquareRound);
        if (qam_pipe_q[3] && ring_late_q[n]) begin
          fine_fourth_q[n] <= square(fine_sq_sat_q[n]);
        end else begin
          fine_fourth_q[n] <= '0;
        end
      end
    end

    // Four times the NCO phase of each symbol, from the table. The NCO gives
    // the table index, so the port is followed by the table alone.
    logic    [P-1:0][TableW-1:0] symbol_cos;
    logic    [P-1:0][TableW-1:0] symbol_sin;
    phasor_t [P-1:0]             symbol_phasor_q;

    for (genvar n = 0; n < P; n++) begin : g_symbol_table
      nnq_sincos_rom u_rom (
          .index_i(index4_i[n][QuarterW-1:0]),
          .cos_o  (symbol_cos[n]),
          .sin_o  (symbol_sin[n])
      );
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        symbol_phasor_q[n] <=
            table_entry(index4_i[n][INDEX_W-1:QuarterW], symbol_cos[n], symbol_sin[n]);
      end
    end

    // Fourth powers turned by -4 phi[n]. The four products are registered
    // apart from their sums, which the sub-block sum takes.
    turned_t [P-1:0] turned_cos_q;
    turned_t [P-1:0] turned_sin_q;

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        turned_cos_q[n].re <= TurnedW'(fine_fourth_q[n].re) * TurnedW'(symbol_phasor_q[n].cos);
        turned_cos_q[n].im <= TurnedW'(fine_fourth_q[n].im) * TurnedW'(symbol_phasor_q[n].cos);
        turned_sin_q[n].re <= TurnedW'(fine_fourth_q[n].re) * TurnedW'(symbol_phasor_q[n].sin);
        turned_sin_q[n].im <= TurnedW'(fine_fourth_q[n].im) * TurnedW'(symbol_phasor_q[n].sin);
      end
    end

    // Sub-block sums
    block_t [NUM_SUB-1:0] block_q;

    always_ff @(posedge clk) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        logic signed [BlockSumW-1:0] sum_re;
        logic signed [BlockSumW-1:0] sum_im;
        sum_re = '0;
        sum_im = '0;
        for (int k = 0; k < SUB_LEN; k++) begin
          sum_re = sum_re + BlockSumW'(turned_cos_q[s*SUB_LEN+k].re) +
              BlockSumW'(turned_sin_q[s*SUB_LEN+k].im);
          sum_im = sum_im + BlockSumW'(turned_cos_q[s*SUB_LEN+k].im) -
              BlockSumW'(turned_sin_q[s*SUB_LEN+k].re);
        end
        block_q[s].re <= sat_block(sum_re);
        block_q[s].im <= sat_block(sum_im);
      end
    end

    // Last sub-block of the previous valid beat
    block_t             block_last_q;
    block_t             block_last_next;
    block_t             block_before_q;
    block_t [NUM_SUB:0] block_chain;

    always_comb begin
      if (restart_i) begin
        block_last_next = '0;
      end else if (valid_q[BlockLat]) begin
        block_last_next = block_q[NUM_SUB-1];
      end else begin
        block_last_next = block_last_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_last_q <= '0;
      end else begin
        block_last_q <= block_last_next;
      end
    end

    // The sum before sub-block 0 is chosen a cycle ahead, so the lag
    // products start from registers
    always_ff @(posedge clk) begin
      block_before_q <= first_q[5] ? '0 : block_last_next;
    end

    always_comb begin
      block_chain[0] = block_before_q;
      for (int s = 0; s < NUM_SUB; s++) begin
        block_chain[s+1] = block_q[s];
      end
    end

    // Lag products
    lag_t [NUM_SUB-1:0] lag_q;

    always_ff @(posedge clk) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        lag_q[s].re <=
            LAG_W'(block_chain[s+1].re) * LAG_W'(block_chain[s].re) +
            LAG_W'(block_chain[s+1].im) * LAG_W'(block_chain[s].im);
        lag_q[s].im <=
            LAG_W'(block_chain[s+1].im) * LAG_W'(block_chain[s].re) -
            LAG_W'(block_chain[s+1].re) * LAG_W'(block_chain[s].im);
      end
    end

    always_comb begin
      for (int s = 0; s < NUM_SUB; s++) begin
        lag_re_o[s] = lag_q[s].re;
        lag_im_o[s] = lag_q[s].im;
      end
    end

  end else begin : g_no_rings
    logic unused_valid;

    assign qam_diff     = 1'b0;
    assign keep_q       = '1;
    assign lag_re_o     = '0;
    assign lag_im_o     = '0;
    assign unused_valid = ^valid_q[BlockLat:2];
  end

  // A 16QAM product is rounded one bit lower, so the outer-ring pairs stay
  // clear of the saturation of z2. rnd(z, 7) equals rnd(z >>> 1, 6).
  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      diff_sat_q[n] <= round_sat_pair(qam_diff ? half(diff_q[n]) : diff_q[n], DiffShift);
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth power
  // ---------------------------------------------------------------------------

  prod_t  [P-1:0] square_q;
  nnq_y_t [P-1:0] square_sat_q;
  prod_t  [P-1:0] fourth_q;

  // A dropped pair has its square zeroed here, so its z4 is 0
  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      square_q[n]     <= keep_q[n] ? square(diff_sat_q[n]) : '0;
      square_sat_q[n] <= round_sat_pair(square_q[n], SquareShift);
      fourth_q[n]     <= square(square_sat_q[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the polarization's symbols
  // ---------------------------------------------------------------------------

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = P;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + Arity - 1) / Arity;
    end
    return count;
  endfunction

  // Levels beyond the last real one pass the single sum through, so the sum
  // always lands TreeStages clocks after the fourth powers
  sum_t node_d [TreeStages+1][P];
  sum_t level_d[  TreeStages][P];
  sum_t level_q[  TreeStages][P];

  always_comb begin
    for (int n = 0; n < P; n++) begin
      node_d[0][n].re = SUM_W'(fourth_q[n].re);
      node_d[0][n].im = SUM_W'(fourth_q[n].im);
    end
    for (int l = 1; l <= TreeStages; l++) begin
      node_d[l] = level_q[l-1];
    end

    for (int l = 0; l < TreeStages; l++) begin
      for (int j = 0; j < P; j++) begin
        level_d[l][j] = '0;
        for (int k = 0; k < Arity; k++) begin
          if (j * Arity + k < level_count(l)) begin
            level_d[l][j].re = level_d[l][j].re + node_d[l][j*Arity+k].re;
            level_d[l][j].im = level_d[l][j].im + node_d[l][j*Arity+k].im;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    level_q <= level_d;
  end

  assign sum_re_o = level_q[TreeStages-1][0].re;
  assign sum_im_o = level_q[TreeStages-1][0].im;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (level_count(TreeStages) == 1)
    else $fatal(1, "sum of %0d terms does not fit %0d levels", P, TreeStages);
  end

  a_qpsk_keeps_pairs : assert property (
    @(posedge clk) disable iff (!rst_n)
    !qam_diff |=> &keep_q
  );

  a_last_restart : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> last_q == '0
  );

  a_last_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_q[1] && !restart_i |=> $stable(last_q)
  );

  if (CFG.EN_16QAM) begin : g_fine_checks
    a_block_last_restart : assert property (
      @(posedge clk) disable iff (!rst_n)
      restart_i |=> g_rings.block_last_q == '0
    );

    a_block_last_holds : assert property (
      @(posedge clk) disable iff (!rst_n)
      !valid_q[BlockLat] && !restart_i |=> $stable(g_rings.block_last_q)
    );
  end
  // verilog_format: on
`endif

endmodule

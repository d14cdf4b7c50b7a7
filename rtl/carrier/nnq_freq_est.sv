// =============================================================================
// nnq_freq_est.sv : fourth-power carrier frequency estimate
// =============================================================================

module nnq_freq_est
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned SHIFT_W = 4,
    localparam int unsigned INDEX_W = 10
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_y_t      [NNQ_POLS-1:0][      P-1:0] y_i,
    input  logic                                    valid_i,
    input  logic                                    hold_i,
    // verilator lint_off UNUSEDSIGNAL
    // The format and the ring thresholds are read only in a build with 16QAM
    input  logic                                    qam_i,
    input  logic        [NNQ_R2_W-1:0]              th12_i,
    input  logic        [NNQ_R2_W-1:0]              th23_i,
    input  nnq_sup_state_e                          sup_state_i,
    input  logic                                    first_i,
    input  logic        [       P-1:0][INDEX_W-1:0] index4_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    restart_i,
    input  logic                                    freq_en_i,
    input  logic        [ SHIFT_W-1:0]              freq_shift_i,
    output logic signed [NNQ_PH_W-1:0]              dphi_o
);

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------

  // A beat reaches this unit in cycle t + InputOffset, its accumulator update
  // is made in cycle t + UpdateOffset, and it is rotated with the accumulator
  // of cycle t - (NNQ_L_FREQ - UpdateOffset - 1)
  localparam int unsigned InputOffset = NNQ_LAT_ING + NNQ_LAT_BF;
  localparam int unsigned UpdateOffset = 23;
  localparam int unsigned EstimateLat = UpdateOffset - InputOffset;
  localparam int unsigned FreqDelay = InputOffset + NNQ_L_FREQ - UpdateOffset - 1;
  localparam int unsigned CordicLat = NNQ_CORDIC_IT + 1;
  localparam int unsigned FreqPad = FreqDelay - CordicLat;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Syms = NNQ_POLS * P;
  localparam int unsigned ProdW = 2 * NNQ_Y_W + 1;
  localparam int unsigned SumW = ProdW + $clog2(Syms);
  localparam int unsigned AccW = 32;
  localparam int unsigned GainShift = nnq_freq_gain(P);
  localparam int unsigned Arity = 8;
  localparam int unsigned TreeStages = 3;
  localparam int unsigned DiffShift = 6;
  localparam int unsigned RadiusW = NNQ_R2_W + 2;
  localparam int unsigned SquareShift = 7;
  localparam int unsigned ShiftCount = 2 ** SHIFT_W;
  localparam int unsigned CountW = 16;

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

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_t;

  typedef logic [ShiftCount-1:0] shift_sel_t;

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

  // acc + ((target - acc) >>> shift) in one carry-propagate add. With
  // acc = ah 2^s + al and target = th 2^s + tl the shifted difference is
  // th - ah - (tl < al), so the sum is acc + th + ~ah + (tl >= al). The borrow
  // compare runs beside the add and picks one of two finished sums.
  function automatic logic signed [AccW-1:0] leaky_step(
      logic signed [AccW-1:0] acc, logic signed [AccW-1:0] target_high, logic [AccW-1:0] target_low,
      shift_sel_t select, logic [AccW-1:0] low_mask);
    logic signed [AccW-1:0] shifted;
    logic signed [AccW-1:0] acc_high;
    logic signed [AccW-1:0] base;
    logic                   no_borrow;
    acc_high = '0;
    for (int j = 0; j < ShiftCount; j++) begin
      shifted = acc >>> j;
      acc_high |= shifted & {AccW{select[j]}};
    end
    no_borrow = target_low >= (acc & low_mask);
    base      = acc + target_high + ~acc_high;
    return no_borrow ? base + AccW'(1) : base;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------

  logic [EstimateLat:1] valid_q;
  logic [EstimateLat:1] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      hold_q  <= '0;
    end else begin
      valid_q <= {valid_q[EstimateLat-1:1], valid_i};
      hold_q  <= {hold_q[EstimateLat-1:1], hold_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol differences
  // ---------------------------------------------------------------------------

  nnq_y_t [NNQ_POLS-1:0][P-1:0] y_q;
  nnq_y_t [NNQ_POLS-1:0]        last_q;
  nnq_y_t [NNQ_POLS-1:0][  P:0] sequence_d;
  prod_t  [NNQ_POLS-1:0][P-1:0] diff_q;
  nnq_y_t [NNQ_POLS-1:0][P-1:0] diff_sat_q;

  // Input register, so no multiplier hangs off the unit's ports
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
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        last_q[pol] <= y_q[pol][P-1];
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      sequence_d[pol][0] = last_q[pol];
      for (int n = 0; n < P; n++) begin
        sequence_d[pol][n+1] = y_q[pol][n];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        diff_q[pol][n] <= mul_conj(sequence_d[pol][n+1], sequence_d[pol][n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring selection
  // ---------------------------------------------------------------------------

  logic                       qam_diff;
  logic [NNQ_POLS-1:0][P-1:0] keep_q;
  acc_t                       fine_term;
  logic                       use_fine;
  logic                       settled_next;

  if (CFG.EN_16QAM) begin : g_rings
    logic                     qam_q;
    logic                     qam_ring_q;
    logic [NNQ_R2_W-1:0]      th12_q;
    logic [NNQ_R2_W-1:0]      th23_q;
    logic [NNQ_POLS-1:0][P:0] ring_q;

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
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int k = 0; k <= P; k++) begin
          logic signed [RadiusW-1:0] over12;
          logic signed [RadiusW-1:0] over23;
          over12 = radius_excess(th12_q, sequence_d[pol][k]);
          over23 = radius_excess(th23_q, sequence_d[pol][k]);
          ring_q[pol][k] <= over12[RadiusW-1] || !over23[RadiusW-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int n = 0; n < P; n++) begin
          keep_q[pol][n] <= !qam_ring_q || (ring_q[pol][n+1] && ring_q[pol][n]);
        end
      end
    end

    assign qam_diff = qam_ring_q;

    // -------------------------------------------------------------------------
    // Sub-block term
    // -------------------------------------------------------------------------

    // Sub-blocks of the largest power of two that divides P, at most 16
    localparam int unsigned LowBit = P & ~(P - 1);
    localparam int unsigned SubLen = LowBit < 16 ? LowBit : 16;
    localparam int unsigned SubShift = $clog2(SubLen);
    localparam int unsigned NumSub = P / SubLen;
    localparam int unsigned SquareRound = 6;
    localparam int unsigned CoefW = 11;
    localparam int unsigned TurnedW = ProdW + CoefW + 1;
    localparam int unsigned BlockSumW = TurnedW + SubShift + 1;
    localparam int unsigned BlockRound = 15;
    localparam int unsigned BlockW = 16;
    localparam int unsigned LagW = 2 * BlockW + 1;
    localparam int unsigned RestW = 6;
    // 201 / 2^15 is 64 * 2 pi / 65536, one unit of angle in radians at the
    // phasor's scale of 64
    localparam int unsigned StepFactor = 201;
    localparam int unsigned StepW = RestW + 9;
    localparam int unsigned StepProdW = CoefW + StepW;
    localparam int unsigned StepRound = 15;
    localparam int unsigned StepScale = 6;
    localparam int unsigned PhasorW = CoefW + StepScale + 1;
    localparam int unsigned SteerW = LagW + PhasorW + 1;
    localparam int unsigned FineSumW = SteerW + $clog2(NNQ_POLS * NumSub) + 1;
    localparam int unsigned FineRound = 22;
    localparam int unsigned FineW = 30 - GainShift;
    localparam int unsigned IndexW = 10;
    localparam int unsigned QuarterW = 8;
    localparam int unsigned TableW = 10;

    typedef struct packed {
      logic signed [CoefW-1:0] cos;
      logic signed [CoefW-1:0] sin;
    } phasor_t;

    typedef struct packed {
      logic signed [PhasorW-1:0] cos;
      logic signed [PhasorW-1:0] sin;
    } steer_phasor_t;

    typedef struct packed {
      logic signed [TurnedW-1:0] re;
      logic signed [TurnedW-1:0] im;
    } turned_t;

    typedef struct packed {
      logic signed [BlockW-1:0] re;
      logic signed [BlockW-1:0] im;
    } block_t;

    typedef struct packed {
      logic signed [LagW-1:0] re;
      logic signed [LagW-1:0] im;
    } lag_t;

    typedef struct packed {
      logic signed [SteerW-1:0] re;
      logic signed [SteerW-1:0] im;
    } steer_t;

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
    function automatic logic [IndexW-1:0] index_of_fourfold(logic [NNQ_PH_W-1:0] phase);
      logic [NNQ_PH_W-1:0] fourfold;
      fourfold = phase << 2;
      return fourfold[NNQ_PH_W-1-:IndexW] + IndexW'(fourfold[NNQ_PH_W-IndexW-1]);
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

    function automatic logic signed [AccW-1:0] sat_fine(logic signed [FineSumW-1:0] value);
      logic signed [FineSumW-1:0] rounded;
      logic signed [    AccW-1:0] result;
      rounded = (value + FineSumW'(1 <<< (FineRound - 1))) >>> FineRound;
      if (rounded > FineSumW'(2 ** (FineW - 1) - 1)) begin
        result = AccW'(2 ** (FineW - 1) - 1);
      end else if (rounded < -FineSumW'(2 ** (FineW - 1))) begin
        result = -AccW'(2 ** (FineW - 1));
      end else begin
        result = AccW'(rounded);
      end
      return result;
    endfunction

    // Beat flags
    logic [EstimateLat:1]        qam_pipe_q;
    logic [          5:1]        first_q;
    logic [ NNQ_POLS-1:0][P-1:0] ring_late_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qam_pipe_q <= '0;
        first_q    <= '0;
      end else begin
        qam_pipe_q <= {qam_pipe_q[EstimateLat-1:1], qam_i};
        first_q    <= {first_q[4:1], first_i};
      end
    end

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int n = 0; n < P; n++) begin
          ring_late_q[pol][n] <= ring_q[pol][n+1];
        end
      end
    end

    // Fourth powers
    prod_t  [NNQ_POLS-1:0][P-1:0] fine_sq_q;
    nnq_y_t [NNQ_POLS-1:0][P-1:0] fine_sq_sat_q;
    prod_t  [NNQ_POLS-1:0][P-1:0] fine_fourth_q;

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int n = 0; n < P; n++) begin
          fine_sq_q[pol][n]     <= square(y_q[pol][n]);
          fine_sq_sat_q[pol][n] <= round_sat_pair(fine_sq_q[pol][n], SquareRound);
          if (qam_pipe_q[3] && ring_late_q[pol][n]) begin
            fine_fourth_q[pol][n] <= square(fine_sq_sat_q[pol][n]);
          end else begin
            fine_fourth_q[pol][n] <= '0;
          end
        end
      end
    end

    // Four times the NCO phase of each symbol, from the table. The NCO gives
    // the table index, so the port is followed by the table alone.
    logic [P-1:0][TableW-1:0] symbol_cos;
    logic [P-1:0][TableW-1:0] symbol_sin;
    logic [P-1:0][IndexW-1:0] symbol_index;

    assign symbol_index = index4_i;
    phasor_t [P-1:0] symbol_phasor_q;

    for (genvar n = 0; n < P; n++) begin : g_symbol_table
      nnq_sincos_rom u_rom (
          .index_i(symbol_index[n][QuarterW-1:0]),
          .cos_o  (symbol_cos[n]),
          .sin_o  (symbol_sin[n])
      );
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < P; n++) begin
        symbol_phasor_q[n] <=
            table_entry(symbol_index[n][IndexW-1:QuarterW], symbol_cos[n], symbol_sin[n]);
      end
    end

    // Fourth powers turned by -4 phi[n]. The four products are registered
    // apart from their sums, which the sub-block sum takes.
    turned_t [NNQ_POLS-1:0][P-1:0] turned_cos_q;
    turned_t [NNQ_POLS-1:0][P-1:0] turned_sin_q;

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int n = 0; n < P; n++) begin
          turned_cos_q[pol][n].re <=
              TurnedW'(fine_fourth_q[pol][n].re) * TurnedW'(symbol_phasor_q[n].cos);
          turned_cos_q[pol][n].im <=
              TurnedW'(fine_fourth_q[pol][n].im) * TurnedW'(symbol_phasor_q[n].cos);
          turned_sin_q[pol][n].re <=
              TurnedW'(fine_fourth_q[pol][n].re) * TurnedW'(symbol_phasor_q[n].sin);
          turned_sin_q[pol][n].im <=
              TurnedW'(fine_fourth_q[pol][n].im) * TurnedW'(symbol_phasor_q[n].sin);
        end
      end
    end

    // Sub-block sums
    block_t [NNQ_POLS-1:0][NumSub-1:0] block_q;

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int s = 0; s < NumSub; s++) begin
          logic signed [BlockSumW-1:0] sum_re;
          logic signed [BlockSumW-1:0] sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int k = 0; k < SubLen; k++) begin
            sum_re = sum_re + BlockSumW'(turned_cos_q[pol][s*SubLen+k].re) +
                BlockSumW'(turned_sin_q[pol][s*SubLen+k].im);
            sum_im = sum_im + BlockSumW'(turned_cos_q[pol][s*SubLen+k].im) -
                BlockSumW'(turned_sin_q[pol][s*SubLen+k].re);
          end
          block_q[pol][s].re <= sat_block(sum_re);
          block_q[pol][s].im <= sat_block(sum_im);
        end
      end
    end

    // Last sub-block of the previous valid beat
    block_t [NNQ_POLS-1:0]           block_last_q;
    block_t [NNQ_POLS-1:0]           block_last_next;
    block_t [NNQ_POLS-1:0]           block_before_q;
    block_t [NNQ_POLS-1:0][NumSub:0] block_chain;

    always_comb begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        if (restart_i) begin
          block_last_next[pol] = '0;
        end else if (valid_q[6]) begin
          block_last_next[pol] = block_q[pol][NumSub-1];
        end else begin
          block_last_next[pol] = block_last_q[pol];
        end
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
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        block_chain[pol][0] = block_before_q[pol];
        for (int s = 0; s < NumSub; s++) begin
          block_chain[pol][s+1] = block_q[pol][s];
        end
      end
    end

    // Lag products
    lag_t [NNQ_POLS-1:0][NumSub-1:0] lag_q;
    logic                            backward;
    logic                            backward_q;

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int s = 0; s < NumSub; s++) begin
          lag_q[pol][s].re <=
              LagW'(block_chain[pol][s+1].re) * LagW'(block_chain[pol][s].re) +
              LagW'(block_chain[pol][s+1].im) * LagW'(block_chain[pol][s].im);
          lag_q[pol][s].im <=
              LagW'(block_chain[pol][s+1].im) * LagW'(block_chain[pol][s].re) -
              LagW'(block_chain[pol][s+1].re) * LagW'(block_chain[pol][s].im);
        end
      end
    end

    // Applied frequency, fourfold. The table entry is turned on by the rest
    // of the index to first order, because the 64-unit steps of the table
    // alone bias the estimate by several units.
    logic signed   [ NNQ_PH_W-1:0] dphi_beat_q;
    logic          [   IndexW-1:0] dphi_index_q;
    logic signed   [    RestW-1:0] dphi_rest_q;
    logic          [   TableW-1:0] dphi_cos;
    logic          [   TableW-1:0] dphi_sin;
    phasor_t                       dphi_entry_q;
    phasor_t                       dphi_entry_d4_q;
    phasor_t                       dphi_entry_d5_q;
    logic signed   [    StepW-1:0] dphi_step_q;
    logic signed   [StepProdW-1:0] step_cos_prod_q;
    logic signed   [StepProdW-1:0] step_sin_prod_q;
    logic signed   [  PhasorW-1:0] step_cos_q;
    logic signed   [  PhasorW-1:0] step_sin_q;
    steer_phasor_t                 dphi_phasor_q;
    steer_phasor_t                 dphi_phasor_late;

    // The rest of four times dphi below the table step is the low bits of dphi
    always_ff @(posedge clk) begin
      dphi_beat_q  <= freq_en_i ? dphi_o : '0;
      dphi_index_q <= index_of_fourfold(dphi_beat_q);
      dphi_rest_q  <= {dphi_beat_q[RestW-3:0], 2'b00};
    end

    nnq_sincos_rom u_dphi_rom (
        .index_i(dphi_index_q[QuarterW-1:0]),
        .cos_o  (dphi_cos),
        .sin_o  (dphi_sin)
    );

    always_ff @(posedge clk) begin
      dphi_entry_q <= table_entry(dphi_index_q[IndexW-1:QuarterW], dphi_cos, dphi_sin);
      dphi_step_q <= StepW'(dphi_rest_q) * $signed(StepW'(StepFactor));
      step_cos_prod_q <= StepProdW'(dphi_entry_q.cos) * StepProdW'(dphi_step_q);
      step_sin_prod_q <= StepProdW'(dphi_entry_q.sin) * StepProdW'(dphi_step_q);
      dphi_entry_d4_q <= dphi_entry_q;
      step_cos_q <= PhasorW'((step_cos_prod_q + StepProdW'(1 <<< (StepRound - 1))) >>> StepRound);
      step_sin_q <= PhasorW'((step_sin_prod_q + StepProdW'(1 <<< (StepRound - 1))) >>> StepRound);
      dphi_entry_d5_q <= dphi_entry_d4_q;
      dphi_phasor_q.cos <= (PhasorW'(dphi_entry_d5_q.cos) <<< StepScale) - step_sin_q;
      dphi_phasor_q.sin <= (PhasorW'(dphi_entry_d5_q.sin) <<< StepScale) + step_cos_q;
    end

    nnq_carrier_delay #(
        .data_t(steer_phasor_t),
        .DEPTH (1),
        .RESET (1'b0)
    ) u_dphi_delay (
        .clk   (clk),
        .rst_n (rst_n),
        .data_i(dphi_phasor_q),
        .data_o(dphi_phasor_late)
    );

    // A lag product with a negative real part lies outside the range in which
    // its imaginary part over L follows the residual, so its beat takes the
    // ring pairs
    always_comb begin
      backward = 1'b0;
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int s = 0; s < NumSub; s++) begin
          backward |= lag_q[pol][s].re[LagW-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      backward_q <= backward;
    end

    // Lag products with the imaginary part over L, turned by +4 dphi. The
    // products are registered apart from their sums, which the beat sum
    // takes.
    steer_t [NNQ_POLS-1:0][NumSub-1:0] steer_cos_q;
    steer_t [NNQ_POLS-1:0][NumSub-1:0] steer_sin_q;

    always_ff @(posedge clk) begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int s = 0; s < NumSub; s++) begin
          logic signed [LagW-1:0] scaled_im;
          scaled_im = lag_q[pol][s].im >>> SubShift;
          steer_cos_q[pol][s].re <= SteerW'(lag_q[pol][s].re) * SteerW'(dphi_phasor_late.cos);
          steer_cos_q[pol][s].im <= SteerW'(scaled_im) * SteerW'(dphi_phasor_late.cos);
          steer_sin_q[pol][s].re <= SteerW'(lag_q[pol][s].re) * SteerW'(dphi_phasor_late.sin);
          steer_sin_q[pol][s].im <= SteerW'(scaled_im) * SteerW'(dphi_phasor_late.sin);
        end
      end
    end

    // Beat sum
    acc_t fine_q;

    always_ff @(posedge clk) begin
      logic signed [FineSumW-1:0] sum_re;
      logic signed [FineSumW-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        for (int s = 0; s < NumSub; s++) begin
          sum_re = sum_re + FineSumW'(steer_cos_q[pol][s].re) - FineSumW'(steer_sin_q[pol][s].im);
          sum_im = sum_im + FineSumW'(steer_cos_q[pol][s].im) + FineSumW'(steer_sin_q[pol][s].re);
        end
      end
      fine_q.re <= sat_fine(sum_re);
      fine_q.im <= sat_fine(sum_im);
    end

    // Term select, registered a cycle ahead of the update
    logic use_fine_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_fine_q <= 1'b0;
      end else begin
        use_fine_q <= qam_pipe_q[EstimateLat-1] && !backward_q && settled_next;
      end
    end

    assign fine_term = fine_q;
    assign use_fine  = use_fine_q;

  end else begin : g_no_rings
    logic unused_settled;

    assign qam_diff       = 1'b0;
    assign keep_q         = '1;
    assign fine_term      = '0;
    assign use_fine       = 1'b0;
    assign unused_settled = settled_next;
  end

  // A 16QAM product is rounded one bit lower, so the outer-ring pairs stay
  // clear of the saturation of z2. rnd(z, 7) equals rnd(z >>> 1, 6).
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        diff_sat_q[pol][n] <=
            round_sat_pair(qam_diff ? half(diff_q[pol][n]) : diff_q[pol][n], DiffShift);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth power
  // ---------------------------------------------------------------------------

  prod_t  [NNQ_POLS-1:0][P-1:0] square_q;
  nnq_y_t [NNQ_POLS-1:0][P-1:0] square_sat_q;
  prod_t  [NNQ_POLS-1:0][P-1:0] fourth_q;

  // A dropped pair has its square zeroed here, so its z4 is 0
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        square_q[pol][n]     <= keep_q[pol][n] ? square(diff_sat_q[pol][n]) : '0;
        square_sat_q[pol][n] <= round_sat_pair(square_q[pol][n], SquareShift);
        fourth_q[pol][n]     <= square(square_sat_q[pol][n]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = Syms;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + Arity - 1) / Arity;
    end
    return count;
  endfunction

  // Levels beyond the last real one pass the single sum through, so the sum
  // always lands TreeStages clocks after the fourth powers
  sum_t node_d [TreeStages+1][Syms];
  sum_t level_d[  TreeStages][Syms];
  sum_t level_q[  TreeStages][Syms];

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      for (int n = 0; n < P; n++) begin
        node_d[0][pol*P+n].re = SumW'(fourth_q[pol][n].re);
        node_d[0][pol*P+n].im = SumW'(fourth_q[pol][n].im);
      end
    end
    for (int l = 1; l <= TreeStages; l++) begin
      node_d[l] = level_q[l-1];
    end

    for (int l = 0; l < TreeStages; l++) begin
      for (int j = 0; j < Syms; j++) begin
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

  // ---------------------------------------------------------------------------
  // Leaky accumulator
  // ---------------------------------------------------------------------------

  acc_t                  target;
  acc_t                  target_high;
  acc_t                  target_low;
  acc_t                  freq_q;
  shift_sel_t            shift_sel_q;
  logic       [AccW-1:0] low_mask_q;

  // The shift is taken one clock before the update as a one-hot word, so the
  // accumulator reaches its own adder through one AND-OR level
  always_ff @(posedge clk) begin
    shift_sel_q <= shift_sel_t'(1) << freq_shift_i;
    low_mask_q  <= ~({AccW{1'b1}} << freq_shift_i);
  end

  acc_t              term;
  logic              track_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic [CountW-1:0] low_mask_next;

  always_comb begin
    term.re = AccW'(level_q[TreeStages-1][0].re);
    term.im = AccW'(level_q[TreeStages-1][0].im);
    if (use_fine) begin
      term = fine_term;
    end
  end

  assign target.re = term.re <<< GainShift;
  assign target.im = term.im <<< GainShift;

  // The target is not in the loop, so a plain shifter serves
  always_comb begin
    target_high = '0;
    for (int j = 0; j < ShiftCount; j++) begin
      if (shift_sel_q[j]) begin
        target_high.re = target.re >>> j;
        target_high.im = target.im >>> j;
      end
    end
    target_low.re = target.re & low_mask_q;
    target_low.im = target.im & low_mask_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
    end else if (restart_i || !freq_en_i) begin
      freq_q <= '0;
    end else if (valid_q[EstimateLat] && !hold_q[EstimateLat]) begin
      freq_q.re <= leaky_step(freq_q.re, target_high.re, target_low.re, shift_sel_q, low_mask_q);
      freq_q.im <= leaky_step(freq_q.im, target_high.im, target_low.im, shift_sel_q, low_mask_q);
    end
  end

  // Updates since F was last cleared with the supervisor in TRACK in the
  // cycle before, so 16QAM waits for an F that settled on equalized symbols.
  // The state is registered first, because it comes from another unit, and
  // decoded here, so that no logic sits between the two layouts.
  logic track;

  assign track = sup_state_i == NNQ_SUP_TRACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      count_q <= '0;
    end else begin
      track_q <= track;
      count_q <= count_next;
    end
  end

  always_comb begin
    count_next = count_q;
    if (restart_i || !freq_en_i || !track_q) begin
      count_next = '0;
    end else if (valid_q[EstimateLat] && !hold_q[EstimateLat] && !(&count_q)) begin
      count_next = count_q + CountW'(1);
    end
  end

  // Settled for the update of the next cycle, with its FREQ_SHIFT
  assign low_mask_next = ~({CountW{1'b1}} << freq_shift_i);
  assign settled_next  = track && |(count_next & ~low_mask_next);

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------

  acc_t                freq_late;
  logic [NNQ_PH_W-1:0] freq_angle;

  nnq_carrier_delay #(
      .data_t(acc_t),
      .DEPTH (FreqPad),
      .RESET (1'b1)
  ) u_freq_delay (
      .clk   (clk),
      .rst_n (rst_n),
      .data_i(freq_q),
      .data_o(freq_late)
  );

  nnq_cordic_atan #(
      .IN_W       (AccW),
      .RESET_STATE(1'b1)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .re_i   (freq_late.re),
      .im_i   (freq_late.im),
      .angle_o(freq_angle)
  );

  assign dphi_o = $signed(freq_angle) >>> 2;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  initial begin
    assert (EstimateLat == 6 + TreeStages)
    else $fatal(1, "frequency estimate needs %0d stages, has %0d", EstimateLat, 6 + TreeStages);
    assert (level_count(TreeStages) == 1)
    else $fatal(1, "beat sum of %0d terms does not fit %0d levels", Syms, TreeStages);
    assert (SumW + GainShift <= AccW)
    else $fatal(1, "scaled beat sum does not fit the accumulator");
    assert (FreqDelay >= CordicLat)
    else $fatal(1, "frequency delay is shorter than the CORDIC");
  end

  a_qpsk_keeps_pairs : assert property (
    @(posedge clk) disable iff (!rst_n)
    !qam_diff |=> &keep_q
  );

  a_freq_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    !freq_en_i |=> freq_q == '0
  );

  a_freq_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    freq_en_i && !restart_i && (!valid_q[EstimateLat] || hold_q[EstimateLat]) |=> $stable(freq_q)
  );

  a_freq_restart : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> freq_q == '0 && last_q == '0
  );

  a_count_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i || !freq_en_i || !track_q |=> count_q == '0
  );

  a_count_saturates : assert property (
    @(posedge clk) disable iff (!rst_n)
    &count_q && freq_en_i && track_q && !restart_i |=> &count_q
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
      !valid_q[6] && !restart_i |=> $stable(g_rings.block_last_q)
    );

    a_fine_after_settling : assert property (
      @(posedge clk) disable iff (!rst_n)
      use_fine |-> track_q && |(count_q & ~low_mask_q[CountW-1:0]) &&
          g_rings.qam_pipe_q[EstimateLat] && $past(g_rings.backward_q) == 1'b0
    );
  end
  // verilog_format: on
`endif

endmodule

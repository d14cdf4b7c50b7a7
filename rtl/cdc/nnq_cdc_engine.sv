// =============================================================================
// nnq_cdc_engine.sv : coefficient engine of the compensator
// =============================================================================

module nnq_cdc_engine
  import nnq_cdc_pkg::*;
  import nnq_cdc_sin_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG    = NNQ_CDC_CFG_DEFAULT,
    localparam int unsigned  N      = CFG.FFT_SIZE,
    localparam int unsigned  ADDR_W = $clog2(N)
) (
    input  logic                         clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                         rst_n,
    // verilator lint_on SYNCASYNCNET
    input  nnq_cdc_commit_t              commit_i,
    output logic                         busy_o,
    output logic                         write_o,
    output logic            [ADDR_W-1:0] addr_o,
    output nnq_cdc_coef_t                data_o,
    output logic                         done_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned PhaseW = NNQ_CDC_PHASE_W;
  localparam int unsigned TableW = NNQ_CDC_TABLE_W;
  localparam int unsigned IndexW = TableW - 1;
  localparam int unsigned OffsetW = TableW - 2;
  localparam int unsigned MagW = NNQ_CDC_QSIN_W;
  localparam int unsigned ProdW = NNQ_CDC_GAIN_W + MagW;
  localparam int unsigned SignedW = ProdW + 1;

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [TableW-1:0] table_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [MagW-1:0] mag_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic signed [SignedW-1:0] signed_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // Delay term -k_s / 8 turn, and the table phase rounding
  localparam phase_t DelayStep = phase_t'(1) << NNQ_CDC_DELAY_TERM;
  localparam int unsigned TableShift = PhaseW - TableW;
  localparam signed_t RoundHalf = signed_t'(1) << (NNQ_CDC_TW_FRAC - 1);
  localparam addr_t LastBin = addr_t'(N - 1);
  localparam addr_t MidBin = addr_t'(N / 2 - 1);

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  logic signed [NNQ_CDC_BETA_W-1:0] beta_q;
  logic        [NNQ_CDC_GAIN_W-1:0] gain_q;
  logic                             start_q;
  logic                             busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beta_q  <= '0;
      gain_q  <= NNQ_CDC_GAIN_W'(NNQ_CDC_GAIN_ONE);
      start_q <= 1'b0;
      busy_q  <= 1'b0;
    end else begin
      start_q <= commit_i.start;
      busy_q  <= commit_i.start || (busy_q && !done_o);
      if (commit_i.start) begin
        beta_q <= commit_i.beta;
        gain_q <= commit_i.gain;
      end
    end
  end

  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Phase walk
  // ---------------------------------------------------------------------------

  // Second-difference walk of phi = B k_s^2 - k_s 2^21 over k = 0 to N - 1.
  // The step from k_s to k_s + 1 is B (2 k_s + 1) - 2^21 and grows by 2B.
  // At k = N/2 the signed bin jumps to -N/2, so phase and step are reloaded
  // with B N^2/4 and B (1 - N) - 2^21. The term N/2 2^21 of that phase is a
  // multiple of 2^24 for N >= 16 and drops out.
  phase_t beta_ext;
  phase_t mid_phase;
  phase_t mid_partial_q;
  phase_t mid_step_q;

  assign beta_ext  = phase_t'(beta_q);
  assign mid_phase = beta_ext << (2 * (ADDR_W - 1));

  always_ff @(posedge clk) begin
    mid_partial_q <= beta_ext - (beta_ext << ADDR_W);
    mid_step_q    <= mid_partial_q - DelayStep;
  end

  logic   walk_valid_q;
  logic   walk_last_q;
  addr_t  walk_bin_q;
  phase_t walk_phase_q;
  phase_t walk_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_last_q  <= 1'b0;
      walk_bin_q   <= '0;
    end else if (commit_i.start) begin
      walk_valid_q <= 1'b0;
      walk_last_q  <= 1'b0;
    end else if (start_q) begin
      walk_valid_q <= 1'b1;
      walk_last_q  <= 1'b0;
      walk_bin_q   <= '0;
    end else if (walk_valid_q) begin
      walk_valid_q <= !walk_last_q;
      walk_last_q  <= walk_bin_q == LastBin - 1'b1;
      walk_bin_q   <= walk_bin_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      walk_phase_q <= '0;
      walk_step_q  <= beta_ext - DelayStep;
    end else if (walk_bin_q == MidBin) begin
      walk_phase_q <= mid_phase;
      walk_step_q  <= mid_step_q;
    end else begin
      walk_phase_q <= walk_phase_q + walk_step_q;
      walk_step_q  <= walk_step_q + (beta_ext << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Table phase
  // ---------------------------------------------------------------------------

  logic   table_valid_q;
  logic   table_last_q;
  addr_t  table_bin_q;
  table_t table_phase_q;

  always_ff @(posedge clk) begin
    table_bin_q   <= walk_bin_q;
    table_phase_q <= walk_phase_q[PhaseW-1:TableShift] + table_t'(walk_phase_q[TableShift-1]);
  end

  // ---------------------------------------------------------------------------
  // Quadrant fold
  // ---------------------------------------------------------------------------

  // Cosine is the sine a quarter turn on, so both share the mirrored offset
  logic                 fold_valid_q;
  logic                 fold_last_q;
  addr_t                fold_bin_q;
  index_t               fold_cos_index_q;
  index_t               fold_sin_index_q;
  logic                 fold_cos_neg_q;
  logic                 fold_sin_neg_q;
  logic   [OffsetW-1:0] offset;
  index_t               direct;
  index_t               mirror;

  assign offset = table_phase_q[OffsetW-1:0];
  assign direct = index_t'(offset);
  assign mirror = index_t'(NNQ_CDC_QSIN_LAST) - index_t'(offset);

  always_ff @(posedge clk) begin
    fold_bin_q       <= table_bin_q;
    fold_sin_index_q <= table_phase_q[OffsetW] ? mirror : direct;
    fold_cos_index_q <= table_phase_q[OffsetW] ? direct : mirror;
    fold_sin_neg_q   <= table_phase_q[TableW-1];
    fold_cos_neg_q   <= table_phase_q[TableW-1] ^ table_phase_q[OffsetW];
  end

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------

  logic  lookup_valid_q;
  logic  lookup_last_q;
  addr_t lookup_bin_q;
  mag_t  lookup_cos_q;
  mag_t  lookup_sin_q;
  logic  lookup_cos_neg_q;
  logic  lookup_sin_neg_q;

  // The folded index runs from 0 to 256, and its top bit is set for 256
  // alone, so the last entry is picked apart and the read stays in the table
  function automatic mag_t quarter_sine(index_t index);
    if (index[OffsetW]) begin
      return NNQ_CDC_QSIN[NNQ_CDC_QSIN_LAST];
    end
    return NNQ_CDC_QSIN[{1'b0, index[OffsetW-1:0]}];
  endfunction

  always_ff @(posedge clk) begin
    lookup_bin_q     <= fold_bin_q;
    lookup_cos_q     <= quarter_sine(fold_cos_index_q);
    lookup_sin_q     <= quarter_sine(fold_sin_index_q);
    lookup_cos_neg_q <= fold_cos_neg_q;
    lookup_sin_neg_q <= fold_sin_neg_q;
  end

  // ---------------------------------------------------------------------------
  // Gain product
  // ---------------------------------------------------------------------------

  logic  prod_valid_q;
  logic  prod_last_q;
  addr_t prod_bin_q;
  prod_t prod_re_q;
  prod_t prod_im_q;
  logic  prod_re_neg_q;
  logic  prod_im_neg_q;

  always_ff @(posedge clk) begin
    prod_bin_q    <= lookup_bin_q;
    prod_re_q     <= prod_t'(gain_q) * prod_t'(lookup_cos_q);
    prod_im_q     <= prod_t'(gain_q) * prod_t'(lookup_sin_q);
    prod_re_neg_q <= lookup_cos_neg_q;
    prod_im_neg_q <= lookup_sin_neg_q;
  end

  // ---------------------------------------------------------------------------
  // Sign
  // ---------------------------------------------------------------------------

  // The sign goes on before the rounding, because rnd() is not odd-symmetric
  logic    sign_valid_q;
  logic    sign_last_q;
  addr_t   sign_bin_q;
  signed_t sign_re_q;
  signed_t sign_im_q;

  always_ff @(posedge clk) begin
    sign_bin_q <= prod_bin_q;
    sign_re_q  <= prod_re_neg_q ? -signed_t'(prod_re_q) : signed_t'(prod_re_q);
    sign_im_q  <= prod_im_neg_q ? -signed_t'(prod_im_q) : signed_t'(prod_im_q);
  end

  // ---------------------------------------------------------------------------
  // Rounding and output
  // ---------------------------------------------------------------------------

  logic    out_valid_q;
  logic    out_last_q;
  addr_t   out_bin_q;
  nnq_cdc_coef_t out_data_q;

  always_ff @(posedge clk) begin
    out_bin_q     <= sign_bin_q;
    out_data_q.re <= NNQ_CDC_COEF_W'((sign_re_q + RoundHalf) >>> NNQ_CDC_TW_FRAC);
    out_data_q.im <= NNQ_CDC_COEF_W'((sign_im_q + RoundHalf) >>> NNQ_CDC_TW_FRAC);
  end

  assign write_o = out_valid_q;
  assign addr_o  = out_bin_q;
  assign data_o  = out_data_q;
  assign done_o  = out_valid_q && out_last_q;

  // ---------------------------------------------------------------------------
  // Valid and last flags
  // ---------------------------------------------------------------------------

  // A commit empties the pipeline, so a restarted run writes only on its own
  // schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q  <= 1'b0;
      fold_valid_q   <= 1'b0;
      lookup_valid_q <= 1'b0;
      prod_valid_q   <= 1'b0;
      sign_valid_q   <= 1'b0;
      out_valid_q    <= 1'b0;
      table_last_q   <= 1'b0;
      fold_last_q    <= 1'b0;
      lookup_last_q  <= 1'b0;
      prod_last_q    <= 1'b0;
      sign_last_q    <= 1'b0;
      out_last_q     <= 1'b0;
    end else begin
      table_valid_q  <= walk_valid_q && !commit_i.start;
      fold_valid_q   <= table_valid_q && !commit_i.start;
      lookup_valid_q <= fold_valid_q && !commit_i.start;
      prod_valid_q   <= lookup_valid_q && !commit_i.start;
      sign_valid_q   <= prod_valid_q && !commit_i.start;
      out_valid_q    <= sign_valid_q && !commit_i.start;
      table_last_q   <= walk_last_q;
      fold_last_q    <= table_last_q;
      lookup_last_q  <= fold_last_q;
      prod_last_q    <= lookup_last_q;
      sign_last_q    <= prod_last_q;
      out_last_q     <= sign_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (N >= 16 && (N & (N - 1)) == 0)
    else $fatal(1, "the phase walk needs a power of two of at least 16 bins");
  end

  // Coefficient of the write from the spec's formula, by multiplication
  function automatic nnq_cdc_coef_t expected_coef(logic signed [NNQ_CDC_BETA_W-1:0] beta,
                                                  logic [NNQ_CDC_GAIN_W-1:0] gain, addr_t bin);
    longint signed bin_s;
    longint signed phi;
    table_t        table_phase;
    bin_s       = (bin < addr_t'(N / 2)) ? longint'(bin) : longint'(bin) - longint'(N);
    phi         = longint'(beta) * bin_s * bin_s - bin_s * (longint'(1) << NNQ_CDC_DELAY_TERM);
    phi         = phi & ((longint'(1) << PhaseW) - 1);
    table_phase = table_t'((phi + (longint'(1) << (TableShift - 1))) >>> TableShift);
    return cdc_coef(gain, table_phase);
  endfunction

  a_busy_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i.start |=> busy_o);

  a_quiet_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_i.start |=> !write_o [* 7]);

  a_first_write :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    commit_i.start ##1 !commit_i.start [* 7] |=> write_o && addr_o == '0
  );

  a_next_write :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    write_o && !done_o && !commit_i.start |=> write_o && addr_o == $past(
      addr_o
  ) + 1'b1);

  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> write_o && addr_o == LastBin);

  a_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_o && !commit_i.start |=> !busy_o);

  // The last commit's run writes its last bin and requests the swap N + 7
  // cycles after the commit, and the engine is idle one cycle later
  a_done_in_time :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    commit_i.start ##1 !commit_i.start [* N + 6] |=> done_o
  );

  a_idle_in_time :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    commit_i.start ##1 !commit_i.start [* N + 7] |=> !busy_o
  );

  // verilator lint_off TICKCOUNT
  // The check looks back over a whole run
  a_done_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> $past(commit_i.start, N + 7));
  // verilator lint_on TICKCOUNT

  a_write_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) write_o |-> busy_o);

  a_coef_value :
  assert property (@(posedge clk) disable iff (!rst_n) write_o |-> data_o == expected_coef(
      beta_q, gain_q, addr_o
  ));
`endif

endmodule

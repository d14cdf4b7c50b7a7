// =============================================================================
// nnq_regs_taps.sv : tap snapshot and load windows
// =============================================================================

module nnq_regs_taps
  import nnq_pkg::*;
#(
    localparam int unsigned DATA_W       = NNQ_APB_DW,
    localparam int unsigned TAP_IDX_W    = 4,
    localparam int unsigned FILTER_IDX_W = 2
) (
    input  logic                             clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input  logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                             snap_i,
    input  nnq_tap_set_t                     tap_bank_i,
    input  logic                             load_write_i,
    input  logic          [FILTER_IDX_W-1:0] filter_i,
    input  logic          [   TAP_IDX_W-1:0] tap_i,
    input  nnq_tap_t                         write_tap_i,
    input  nnq_tap_t                         write_mask_i,
    input  logic          [FILTER_IDX_W-1:0] read_filter_i,
    input  logic          [   TAP_IDX_W-1:0] read_tap_i,
    input  logic                             snap_read_i,
    input  logic                             load_read_i,
    output logic          [      DATA_W-1:0] read_data_o,
    output logic                             snap_phase_o,
    output nnq_tap_bank_t                    load_taps_o
);

  localparam int unsigned TapHalfW = DATA_W / 2;

  typedef logic [DATA_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Tap select
  // ---------------------------------------------------------------------------

  logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0] selected;
  logic [NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0] read_selected;

  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter_select
    for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_tap_select
      assign selected[f][k] = filter_i == FILTER_IDX_W'(f) && tap_i == TAP_IDX_W'(k);
      assign read_selected[f][k] = read_filter_i == FILTER_IDX_W'(f) && read_tap_i == TAP_IDX_W'(k);
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------

  nnq_tap_bank_t snap_taps_q;
  logic          snap_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taps_q  <= '0;
      snap_phase_q <= 1'b0;
    end else if (snap_i) begin
      snap_taps_q  <= tap_bank_i.taps;
      snap_phase_q <= tap_bank_i.phase;
    end
  end

  assign snap_phase_o = snap_phase_q;

  // ---------------------------------------------------------------------------
  // Load buffer
  // ---------------------------------------------------------------------------

  nnq_tap_bank_t load_taps_q;

  function automatic nnq_tap_t merge_tap(nnq_tap_t current, nnq_tap_t data, nnq_tap_t mask);
    return (current & ~mask) | (data & mask);
  endfunction

  for (genvar f = 0; f < NNQ_FILTERS; f++) begin : g_filter_load
    for (genvar k = 0; k < NNQ_NUM_TAPS; k++) begin : g_tap_load
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_taps_q[f][k] <= '0;
        end else if (load_write_i && selected[f][k]) begin
          load_taps_q[f][k] <= merge_tap(load_taps_q[f][k], write_tap_i, write_mask_i);
        end
      end
    end
  end

  assign load_taps_o = load_taps_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  function automatic word_t tap_word(nnq_tap_t tap);
    return {
      {(TapHalfW - NNQ_TAP_W) {tap.im[NNQ_TAP_W-1]}},
      tap.im,
      {(TapHalfW - NNQ_TAP_W) {tap.re[NNQ_TAP_W-1]}},
      tap.re
    };
  endfunction

  always_comb begin
    read_data_o = '0;
    for (int unsigned f = 0; f < NNQ_FILTERS; f++) begin
      for (int unsigned k = 0; k < NNQ_NUM_TAPS; k++) begin
        if (read_selected[f][k]) begin
          read_data_o |= snap_read_i ? tap_word(snap_taps_q[f][k]) : '0;
          read_data_o |= load_read_i ? tap_word(load_taps_q[f][k]) : '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_snapshot_taken : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && snap_i |=> snap_taps_q == $past(tap_bank_i.taps) && snap_phase_q == $past(tap_bank_i.phase)
  );

  a_one_tap_written : assert property (
    @(posedge clk) disable iff (!rst_n)
    load_write_i |-> $onehot(selected)
  );
  // verilog_format: on
`endif

endmodule

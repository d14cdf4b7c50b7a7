// =============================================================================
// nnq_sup_grid.sv : decision error test of 16QAM windows
// =============================================================================

module nnq_sup_grid
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG        = NNQ_CFG_DEFAULT,
    localparam int unsigned POWER_W    = nnq_qam_power_w(CFG.SYMS_PER_CLK),
    localparam int unsigned LIMIT_W    = 8,
    localparam int unsigned MaxWinLog2 = 15
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Window membership of the beat counted in the cycle before
    input logic beat_i,
    input logic first_i,
    input logic last_i,

    // Decision and error powers of the SNR estimate (cycle t + 56)
    input logic [NNQ_POLS-1:0][POWER_W-1:0] dec_i,
    input logic [NNQ_POLS-1:0][POWER_W-1:0] err_i,
    input logic                             valid_i,

    input logic [LIMIT_W-1:0] dec_good_i,
    input logic [LIMIT_W-1:0] dec_keep_i,
    input logic               cr_bypass_i,

    // Per window, from cycle t_bN + 64
    output logic off_grid_o,
    output logic off_grid_keep_o
);

  // ---------------------------------------------------------------------------
  // Widths and timing
  // ---------------------------------------------------------------------------

  localparam int unsigned WinW = POWER_W + MaxWinLog2;
  localparam int unsigned NormW = 16;
  localparam int unsigned KeepW = NormW - 1;
  localparam int unsigned FracBits = 10;
  localparam int unsigned HalfW = LIMIT_W / 2;
  localparam int unsigned PartW = HalfW + KeepW;
  localparam int unsigned DiffW = KeepW + FracBits + 1;

  // Window sums are kept in two parts, each one add stage wide
  localparam int unsigned SplitW = (WinW + 1) / 2;
  localparam int unsigned HighW = WinW - SplitW;

  // Membership is taken from the counting cycle t_b + 21 to the port
  // register of the powers at t_b + 56
  localparam int unsigned MemberDelay = NNQ_SUP_QAM_SEEN - NNQ_SUP_SEEN - 1;

  typedef struct packed {
    logic beat;
    logic first;
    logic last;
  } member_t;

  // A sum reads {high, low} plus the carry pending at bit SplitW
  typedef struct packed {
    logic [HighW-1:0]  high;
    logic              carry;
    logic [SplitW-1:0] low;
  } split_t;

  // The first beat of a window is selected after the add, so the select
  // fans out while the add settles
  function automatic split_t add_split(split_t sum, logic restart, logic [POWER_W-1:0] beat);
    nnq_split_sum_t added;
    split_t         summed;
    split_t         fresh;
    added = nnq_split_add(NNQ_SPLIT_SUM_W'({sum.high, sum.low}), sum.carry, NNQ_SPLIT_SUM_W'(beat),
                          SplitW);
    summed = '{
        high: added.value[WinW-1:SplitW],
        carry: added.carry,
        low: added.value[SplitW-1:0]
    };
    fresh = '{high: HighW'(beat >> SplitW), carry: 1'b0, low: SplitW'(beat)};
    return restart ? fresh : summed;
  endfunction

  // ---------------------------------------------------------------------------
  // Membership delay
  // ---------------------------------------------------------------------------

  member_t member_q  [MemberDelay];
  member_t member_in;

  assign member_in = '{beat: beat_i, first: beat_i && first_i, last: beat_i && last_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < MemberDelay; i++) begin
        member_q[i] <= '0;
      end
    end else begin
      member_q[0] <= member_in;
      for (int i = 1; i < MemberDelay; i++) begin
        member_q[i] <= member_q[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port register (cycle t + 56)
  // ---------------------------------------------------------------------------

  logic    [NNQ_POLS-1:0][POWER_W-1:0] dec_q;
  logic    [NNQ_POLS-1:0][POWER_W-1:0] err_q;
  member_t                             member_s1;

  always_ff @(posedge clk) begin
    dec_q <= dec_i;
    err_q <= err_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_s1 <= '0;
    end else begin
      member_s1 <= member_q[MemberDelay-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums (cycle t + 57)
  // ---------------------------------------------------------------------------

  // A beat still in flight when its window was aborted adds to the dead sums,
  // and the first beat of the next window drops them.
  split_t [NNQ_POLS-1:0] dec_sum;
  split_t [NNQ_POLS-1:0] err_sum;
  split_t [NNQ_POLS-1:0] dec_acc_q;
  split_t [NNQ_POLS-1:0] err_acc_q;
  split_t [NNQ_POLS-1:0] dec_last_q;
  split_t [NNQ_POLS-1:0] err_last_q;

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      dec_sum[pol] = add_split(dec_acc_q[pol], member_s1.first, dec_q[pol]);
      err_sum[pol] = add_split(err_acc_q[pol], member_s1.first, err_q[pol]);
    end
  end

  always_ff @(posedge clk) begin
    if (member_s1.beat) begin
      dec_acc_q <= dec_sum;
      err_acc_q <= err_sum;
    end
    if (member_s1.last) begin
      dec_last_q <= dec_sum;
      err_last_q <= err_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Window values (cycle t + 58)
  // ---------------------------------------------------------------------------

  logic [NNQ_POLS-1:0][WinW-1:0] dec_win_q;
  logic [NNQ_POLS-1:0][WinW-1:0] err_win_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      dec_win_q[pol] <= {dec_last_q[pol].high + HighW'(dec_last_q[pol].carry), dec_last_q[pol].low};
      err_win_q[pol] <= {err_last_q[pol].high + HighW'(err_last_q[pol].carry), err_last_q[pol].low};
    end
  end

  // ---------------------------------------------------------------------------
  // Shifted pairs (cycles t + 59 to t + 61)
  // ---------------------------------------------------------------------------

  // Each output's pair shares one shift, taken from the larger of the two
  logic [NNQ_POLS-1:0][1:0][NormW-1:0] pair;

  for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_norm
    nnq_sup_norm #(
        .N    (2),
        .IN_W (WinW + 1),
        .OUT_W(NormW)
    ) u_norm (
        .clk    (clk),
        .value_i({1'b0, err_win_q[pol], 1'b0, dec_win_q[pol]}),
        .value_o(pair[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Limits (cycle t + 61)
  // ---------------------------------------------------------------------------

  // Without carrier recovery the symbols are not derotated, so no window is
  // tested
  logic [LIMIT_W-1:0] good_limit_q;
  logic [LIMIT_W-1:0] keep_limit_q;
  logic               tested_q;
  logic               tested_q2;

  always_ff @(posedge clk) begin
    good_limit_q <= dec_good_i;
    keep_limit_q <= dec_keep_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tested_q  <= 1'b0;
      tested_q2 <= 1'b0;
    end else begin
      tested_q  <= !cr_bypass_i;
      tested_q2 <= tested_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Products (cycle t + 62)
  // ---------------------------------------------------------------------------

  // Each limit times D' is registered as the products of the limit's two
  // halves, which the compare adds. A carry-save pair in their place was
  // rebuilt by synthesis into another split of the same sum, which the
  // equivalence proof cannot follow from an unknown start.
  typedef struct packed {
    logic [PartW-1:0] high;
    logic [PartW-1:0] low;
  } halves_t;

  function automatic halves_t product_halves(logic [LIMIT_W-1:0] limit, logic [KeepW-1:0] dec);
    halves_t halves;
    halves.high = PartW'(limit[LIMIT_W-1:HalfW]) * PartW'(dec);
    halves.low  = PartW'(limit[HalfW-1:0]) * PartW'(dec);
    return halves;
  endfunction

  logic    [NNQ_POLS-1:0][KeepW-1:0] err_norm;
  logic    [NNQ_POLS-1:0][KeepW-1:0] dec_norm;
  halves_t [NNQ_POLS-1:0]            good_prod_q;
  halves_t [NNQ_POLS-1:0]            keep_prod_q;
  logic    [NNQ_POLS-1:0][KeepW-1:0] err_norm_q;

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      err_norm[pol] = pair[pol][1][KeepW-1:0];
      dec_norm[pol] = pair[pol][0][KeepW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      good_prod_q[pol] <= product_halves(good_limit_q, dec_norm[pol]);
      keep_prod_q[pol] <= product_halves(keep_limit_q, dec_norm[pol]);
    end
    err_norm_q <= err_norm;
  end

  // ---------------------------------------------------------------------------
  // Compares (cycle t + 63)
  // ---------------------------------------------------------------------------

  // 1024 E' > limit * D' exactly when 1024 E' - limit * D' - 1 is not
  // negative, so each compare is one three-operand add and its sign
  function automatic logic above(logic [KeepW-1:0] err, halves_t product);
    logic signed [DiffW-1:0] diff;
    diff = DiffW'({err, FracBits'(0)}) - (DiffW'(product.high) << HalfW) - DiffW'(product.low) -
        DiffW'(1);
    return !diff[DiffW-1];
  endfunction

  logic [NNQ_POLS-1:0] off_good;
  logic [NNQ_POLS-1:0] off_keep;
  logic                off_grid_q;
  logic                off_grid_keep_q;

  always_comb begin
    for (int pol = 0; pol < NNQ_POLS; pol++) begin
      off_good[pol] = above(err_norm_q[pol], good_prod_q[pol]);
      off_keep[pol] = above(err_norm_q[pol], keep_prod_q[pol]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_grid_q      <= 1'b0;
      off_grid_keep_q <= 1'b0;
    end else begin
      off_grid_q      <= tested_q2 && |off_good;
      off_grid_keep_q <= tested_q2 && |off_keep;
    end
  end

  assign off_grid_o      = off_grid_q;
  assign off_grid_keep_o = off_grid_keep_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (MemberDelay >= 1 && NNQ_SUP_DECIDE - NNQ_SUP_QAM_SEEN == 8)
    else
      $fatal(
          1,
          "16QAM beat sums at t + %0d do not fit the decision at t + %0d",
          NNQ_SUP_QAM_SEEN,
          NNQ_SUP_DECIDE
      );
  end

  // verilog_format: off
  a_member_has_powers : assert property (
    @(posedge clk) disable iff (!rst_n)
    member_q[MemberDelay-1].beat |-> valid_i
  );

  a_first_and_last_are_beats : assert property (
    @(posedge clk) disable iff (!rst_n)
    (member_s1.first || member_s1.last) |-> member_s1.beat
  );

  a_powers_known : assert property (
    @(posedge clk) disable iff (!rst_n)
    member_s1.beat |-> !$isunknown({dec_q, err_q})
  );

  // The snapshot holds until the compares of its decision are registered
  a_window_held : assert property (
    @(posedge clk) disable iff (!rst_n)
    member_s1.last |=> !member_s1.last [*6]
  );

  a_untested_in_bypass : assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(cr_bypass_i, 3) && $past(rst_n, 3) |-> !off_grid_o && !off_grid_keep_o
  );

  a_pairs_fit : assert property (
    @(posedge clk) disable iff (!rst_n)
    $past(member_s1.last, 5) |-> pair[0][0][NormW-1] == 1'b0 && pair[0][1][NormW-1] == 1'b0
        && pair[1][0][NormW-1] == 1'b0 && pair[1][1][NormW-1] == 1'b0
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_cdc_monitor.sv : clock-tone dispersion monitor
// =============================================================================

module nnq_cdc_monitor
  import nnq_cdc_pkg::*;
#(
    parameter nnq_cdc_cfg_t CFG = NNQ_CDC_CFG_DEFAULT,
    parameter type spec_half_t = struct packed {
      nnq_cdc_tag_t                                         tag;
      nnq_cdc_spec_t [NNQ_CDC_POLS-1:0][CFG.FFT_SIZE/2-1:0] points;
    },
    localparam int unsigned N = CFG.FFT_SIZE
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  spec_half_t       half_i,
    input  nnq_cdc_mon_cfg_t cfg_i,
    input  logic             restart_i,
    output nnq_cdc_mon_res_t res_o,
    output logic             done_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned Units = NNQ_CDC_MON_SLOTS;
  localparam int unsigned Groups = Units / 2;
  localparam int unsigned PairW = $clog2(N / 4);
  localparam int unsigned SpecW = NNQ_CDC_SPEC_W;
  localparam int unsigned ProdW = 2 * SpecW;
  localparam int unsigned GroupW = ProdW + 2;
  localparam int unsigned ToneW = GroupW + $clog2(2 * Groups);
  localparam int unsigned ShiftW = ToneW - NNQ_CDC_MON_SUM_SHIFT;
  localparam int unsigned SumW = NNQ_CDC_MON_SUM_W;
  localparam int unsigned SquareW = 2 * SumW - 1;
  localparam int unsigned EnergyW = SquareW + 1;
  localparam int unsigned AccW = NNQ_CDC_MON_ACC_W;
  localparam int unsigned WindowW = (1 << NNQ_CDC_MON_T_W);
  localparam int unsigned Align = NNQ_CDC_LAT_MUL;

  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [ToneW-1:0] tone_t;
  typedef logic signed [ShiftW-1:0] shift_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [2*SumW-1:0] wide_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [EnergyW-1:0] energy_t;
  typedef logic [AccW-1:0] acc_t;
  typedef logic [AccW:0] acc_sum_t;
  typedef logic [WindowW-1:0] window_t;
  typedef logic [NNQ_CDC_STAMP_W-1:0] stamp_t;

  typedef struct packed {
    tone_t re;
    tone_t im;
  } tone_c_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } sum_c_t;

  typedef struct packed {
    group_t re;
    group_t im;
  } group_c_t;

  // Per block: window settings and stamp as they were at the multiply
  typedef struct packed {
    logic                       valid;
    logic                       restart;
    logic                       enable;
    logic [NNQ_CDC_MON_T_W-1:0] log2_blocks;
    stamp_t                     stamp;
  } block_t;

  localparam shift_t SumMax = shift_t'({1'b0, {(SumW - 1) {1'b1}}});
  localparam shift_t SumMin = -SumMax - shift_t'(1);

  // ---------------------------------------------------------------------------
  // Alignment to the multiply cycle
  // ---------------------------------------------------------------------------

  // A half arrives Align cycles after its multiply cycle m. The settings and
  // restarts are delayed by as much, so each block sees them as they were in
  // its own cycle m, and a write in cycle X reaches the blocks with m > X.
  nnq_cdc_mon_cfg_t [Align-1:0] cfg_delay_q;
  logic             [Align-1:0] restart_delay_q;
  nnq_cdc_mon_cfg_t             cfg_m;
  logic                         restart_m;
  logic                         restart_pending_q;
  logic                         even_in;
  logic                         odd_in;

  assign cfg_m     = cfg_delay_q[Align-1];
  assign restart_m = restart_delay_q[Align-1];
  assign even_in   = half_i.tag.valid && !half_i.tag.odd;
  assign odd_in    = half_i.tag.valid && half_i.tag.odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_delay_q       <= '0;
      restart_delay_q   <= '0;
      restart_pending_q <= 1'b0;
    end else begin
      cfg_delay_q       <= {cfg_delay_q[Align-2:0], cfg_i};
      restart_delay_q   <= {restart_delay_q[Align-2:0], restart_i};
      restart_pending_q <= even_in ? restart_m : restart_pending_q || restart_m;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair select
  // ---------------------------------------------------------------------------

  // Unit u takes select u with the even half and select u + 8 with the odd
  // half. The odd selects are held from the even half's cycle, so a block
  // never mixes two settings.
  nnq_cdc_mon_sel_t [Units-1:0] odd_sel_q;
  nnq_cdc_mon_sel_t [Units-1:0] even_sel;
  block_t                       block_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_sel_q <= '0;
    end else if (even_in) begin
      odd_sel_q <= cfg_m.sel[NNQ_CDC_MON_SELS-1:Units];
    end
  end

  // Each slice picks the even or the odd selects by the tag itself
  assign even_sel = cfg_m.sel[Units-1:0];

  assign block_in.valid = even_in;
  assign block_in.restart = restart_pending_q;
  assign block_in.enable = cfg_m.enable;
  assign block_in.log2_blocks = cfg_m.log2_blocks;
  assign block_in.stamp = half_i.tag.stamp;

  logic pair_odd_q;

  // ---------------------------------------------------------------------------
  // Products and group sums
  // ---------------------------------------------------------------------------

  // Two slices of four units, laid out alone. Each holds the pair select, the
  // products and the first level of the adder tree of its units.
  localparam int unsigned SliceUnits = Units / 2;
  localparam int unsigned SliceGroups = SliceUnits / 2;

  logic                                    prod_odd_q;
  logic                                    group_odd_q;
  group_c_t [NNQ_CDC_POLS-1:0][Groups-1:0] group_q;
  tone_c_t  [NNQ_CDC_POLS-1:0]             tone_q;

  for (genvar slice = 0; slice < 2; slice++) begin : g_slice
    group_c_t [NNQ_CDC_POLS-1:0][SliceGroups-1:0] slice_group;

    nnq_cdc_monitor_slice #(
        .CFG  (CFG),
        .UNITS(SliceUnits)
    ) u_slice (
        .clk       (clk),
        .points_i  (half_i.points),
        .odd_i     (half_i.tag.odd),
        .even_sel_i(even_sel[slice*SliceUnits+:SliceUnits]),
        .odd_sel_i (odd_sel_q[slice*SliceUnits+:SliceUnits]),
        .group_o   (slice_group)
    );

    for (genvar pol = 0; pol < NNQ_CDC_POLS; pol++) begin : g_pol
      assign group_q[pol][slice*SliceGroups+:SliceGroups] = slice_group[pol];
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------

  // The second level adds the groups of the odd half to the sum of its even
  // half, so it holds the block's C in the cycle after the odd half.
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      tone_c_t total;
      total = group_odd_q ? tone_q[pol] : '0;
      for (int g = 0; g < Groups; g++) begin
        total.re = total.re + tone_t'(group_q[pol][g].re);
        total.im = total.im + tone_t'(group_q[pol][g].im);
      end
      tone_q[pol] <= total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_odd_q  <= 1'b0;
      prod_odd_q  <= 1'b0;
      group_odd_q <= 1'b0;
    end else begin
      pair_odd_q  <= odd_in;
      prod_odd_q  <= pair_odd_q;
      group_odd_q <= prod_odd_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Scaled tone, squares and block energy
  // ---------------------------------------------------------------------------

  function automatic sum_t saturate(tone_t value);
    shift_t shifted;
    shifted = shift_t'(value >>> NNQ_CDC_MON_SUM_SHIFT);
    if (shifted > SumMax) begin
      return sum_t'(SumMax);
    end
    if (shifted < SumMin) begin
      return sum_t'(SumMin);
    end
    return sum_t'(shifted);
  endfunction

  sum_c_t  [NNQ_CDC_POLS-1:0] scaled_q;
  square_t [NNQ_CDC_POLS-1:0] square_re_q;
  square_t [NNQ_CDC_POLS-1:0] square_im_q;
  energy_t [NNQ_CDC_POLS-1:0] energy_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      scaled_q[pol].re <= saturate(tone_q[pol].re);
      scaled_q[pol].im <= saturate(tone_q[pol].im);
      square_re_q[pol] <= square_t'(wide_t'(scaled_q[pol].re) * wide_t'(scaled_q[pol].re));
      square_im_q[pol] <= square_t'(wide_t'(scaled_q[pol].im) * wide_t'(scaled_q[pol].im));
      energy_q[pol]    <= energy_t'(square_re_q[pol]) + energy_t'(square_im_q[pol]);
    end
  end

  // ---------------------------------------------------------------------------
  // Block settings, carried to the accumulator
  // ---------------------------------------------------------------------------

  // Blocks are at least two cycles apart, so the window state read in the
  // energy stage already holds the previous block
  localparam int unsigned BlockStages = 7;

  block_t [BlockStages-1:0] block_q;
  block_t                   block_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else begin
      block_q <= {block_q[BlockStages-2:0], block_in};
    end
  end

  assign block_e = block_q[BlockStages-1];

  // ---------------------------------------------------------------------------
  // Window decision
  // ---------------------------------------------------------------------------

  logic    window_open_q;
  stamp_t  window_stamp_q;
  window_t window_count_q;
  logic    fresh;
  window_t base_count;
  window_t last_count;

  assign fresh      = !window_open_q || block_e.restart || block_e.stamp != window_stamp_q;
  assign base_count = fresh ? '0 : window_count_q;
  assign last_count = window_t'((window_t'(1) << block_e.log2_blocks) - 1'b1);

  logic    acc_valid_q;
  logic    acc_enable_q;
  logic    acc_keep_q;
  logic    acc_close_q;
  window_t acc_count_q;
  stamp_t  acc_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      acc_enable_q <= 1'b0;
      acc_keep_q   <= 1'b0;
      acc_close_q  <= 1'b0;
      acc_count_q  <= '0;
      acc_stamp_q  <= '0;
    end else begin
      acc_valid_q  <= block_e.valid;
      acc_enable_q <= block_e.enable;
      acc_keep_q   <= !fresh;
      acc_close_q  <= base_count == last_count;
      acc_count_q  <= base_count + 1'b1;
      acc_stamp_q  <= block_e.stamp;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator and results (cycle m + 12)
  // ---------------------------------------------------------------------------

  acc_t             [NNQ_CDC_POLS-1:0] acc_q;
  acc_t             [NNQ_CDC_POLS-1:0] acc_next;
  nnq_cdc_mon_res_t                    res_q;
  logic                                accumulate;
  logic                                close;

  assign accumulate = acc_valid_q && acc_enable_q;
  assign close      = accumulate && acc_close_q;

  always_comb begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      acc_sum_t total;
      total         = (acc_keep_q ? acc_sum_t'(acc_q[pol]) : '0) + acc_sum_t'(energy_q[pol]);
      acc_next[pol] = total[AccW] ? '1 : total[AccW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q  <= 1'b0;
      window_stamp_q <= '0;
      window_count_q <= '0;
      acc_q          <= '0;
      res_q          <= '0;
    end else if (acc_valid_q) begin
      if (!acc_enable_q || acc_close_q) begin
        window_open_q <= 1'b0;
      end else begin
        window_open_q  <= 1'b1;
        window_stamp_q <= acc_stamp_q;
        window_count_q <= acc_count_q;
        acc_q          <= acc_next;
      end
      if (close) begin
        res_q.power <= acc_next;
        res_q.stamp <= acc_stamp_q;
        res_q.count <= res_q.count + 1'b1;
      end
    end
  end

  assign res_o  = res_q;
  assign done_o = close;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Units % 2 == 0 && PairW <= NNQ_CDC_PAIR_W)
    else $fatal(1, "monitor selects do not fit the build");
  end

  a_odd_follows_even :
  assert property (@(posedge clk) disable iff (!rst_n) odd_in |-> $past(even_in));

  a_even_then_odd :
  assert property (@(posedge clk) disable iff (!rst_n) even_in |=> odd_in);

  a_stamp_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) odd_in |-> half_i.tag.stamp == $past(
      half_i.tag.stamp
  ));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> !done_o);

  a_results_only_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_o |=> $stable(res_o));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> res_o.count == $past(
      res_o.count
  ) + 1'b1);
`endif

endmodule

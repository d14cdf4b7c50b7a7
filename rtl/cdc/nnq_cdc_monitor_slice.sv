// =============================================================================
// nnq_cdc_monitor_slice.sv : pair products and group sums of monitor units
// =============================================================================

module nnq_cdc_monitor_slice
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG    = NNQ_CDC_CFG_DEFAULT,
    parameter  int unsigned  UNITS  = NNQ_CDC_MON_SLOTS / 2,
    localparam int unsigned  H      = CFG.FFT_SIZE / 2,
    localparam int unsigned  Groups = UNITS / 2,
    localparam int unsigned  GroupW = 2 * NNQ_CDC_SPEC_W + 2
) (
    input  logic                                                             clk,
    input  nnq_cdc_spec_t    [NNQ_CDC_POLS-1:0][     H-1:0]                  points_i,
    input  logic                                                             odd_i,
    // Selects of the even and of the odd half of each unit
    input  nnq_cdc_mon_sel_t [       UNITS-1:0]                              even_sel_i,
    input  nnq_cdc_mon_sel_t [       UNITS-1:0]                              odd_sel_i,
    // Real and imaginary sum of each group of two units
    output logic             [NNQ_CDC_POLS-1:0][Groups-1:0][1:0][GroupW-1:0] group_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned PairW = $clog2(CFG.FFT_SIZE / 4);
  localparam int unsigned ProdW = 2 * NNQ_CDC_SPEC_W;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [GroupW-1:0] group_t;

  typedef struct packed {
    group_t re;
    group_t im;
  } group_c_t;

  // Y[k] conj(Y[k + N/2]) = (a.re b.re + a.im b.im) + j (a.im b.re - a.re b.im)
  typedef struct packed {
    prod_t re_re;
    prod_t im_im;
    prod_t im_re;
    prod_t re_im;
  } partial_t;

  typedef struct packed {
    nnq_cdc_spec_t low;
    nnq_cdc_spec_t high;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Pair select
  // ---------------------------------------------------------------------------

  pair_t            [NNQ_CDC_POLS-1:0][UNITS-1:0] pair_q;
  nnq_cdc_mon_sel_t [       UNITS-1:0]            unit_sel;

  // The half is told from the tag here, beside the register it steers, so
  // the flops of the tag and of the selects drive the slice directly
  assign unit_sel = odd_i ? odd_sel_i : even_sel_i;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_sel[u].enable) begin
          pair_q[pol][u].low  <= points_i[pol][{unit_sel[u].pair[PairW-1:0], 1'b0}];
          pair_q[pol][u].high <= points_i[pol][{unit_sel[u].pair[PairW-1:0], 1'b1}];
        end else begin
          pair_q[pol][u] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------

  partial_t [NNQ_CDC_POLS-1:0][UNITS-1:0] prod_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int u = 0; u < UNITS; u++) begin
        prod_q[pol][u].re_re <= prod_t'(pair_q[pol][u].low.re) * prod_t'(pair_q[pol][u].high.re);
        prod_q[pol][u].im_im <= prod_t'(pair_q[pol][u].low.im) * prod_t'(pair_q[pol][u].high.im);
        prod_q[pol][u].im_re <= prod_t'(pair_q[pol][u].low.im) * prod_t'(pair_q[pol][u].high.re);
        prod_q[pol][u].re_im <= prod_t'(pair_q[pol][u].low.re) * prod_t'(pair_q[pol][u].high.im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group sums
  // ---------------------------------------------------------------------------

  group_c_t [NNQ_CDC_POLS-1:0][Groups-1:0] group_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      for (int g = 0; g < Groups; g++) begin
        group_q[pol][g].re <= group_t'(prod_q[pol][2*g].re_re) + group_t'(prod_q[pol][2*g].im_im)
            + group_t'(prod_q[pol][2*g+1].re_re) + group_t'(prod_q[pol][2*g+1].im_im);
        group_q[pol][g].im <= group_t'(prod_q[pol][2*g].im_re) - group_t'(prod_q[pol][2*g].re_im)
            + group_t'(prod_q[pol][2*g+1].im_re) - group_t'(prod_q[pol][2*g+1].re_im);
      end
    end
  end

  assign group_o = group_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (UNITS % 2 == 0 && PairW <= NNQ_CDC_PAIR_W)
    else $fatal(1, "monitor slice must hold whole groups of selects that fit the build");
  end
`endif

endmodule

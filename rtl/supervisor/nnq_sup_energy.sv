// =============================================================================
// nnq_sup_energy.sv : squared magnitude of every tap, two stages
// =============================================================================

module nnq_sup_energy
  import nnq_pkg::*;
#(
    parameter  int unsigned COMP_W   = NNQ_TAP_W,
    localparam int unsigned SQUARE_W = 2 * COMP_W - 1,
    localparam int unsigned ENERGY_W = 2 * COMP_W
) (
    input  logic                                                    clk,
    input  logic [ NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][  COMP_W-1:0] re_i,
    input  logic [ NNQ_FILTERS-1:0][NNQ_NUM_TAPS-1:0][  COMP_W-1:0] im_i,
    output logic [NNQ_NUM_TAPS-1:0][ NNQ_FILTERS-1:0][ENERGY_W-1:0] energy_o
);

  typedef logic signed [COMP_W-1:0] comp_t;

  // Squares
  logic [SQUARE_W-1:0] re_sq[NNQ_FILTERS][NNQ_NUM_TAPS];
  logic [SQUARE_W-1:0] im_sq[NNQ_FILTERS][NNQ_NUM_TAPS];

  always_ff @(posedge clk) begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        re_sq[f][k] <= SQUARE_W'(comp_t'(re_i[f][k]) * comp_t'(re_i[f][k]));
        im_sq[f][k] <= SQUARE_W'(comp_t'(im_i[f][k]) * comp_t'(im_i[f][k]));
      end
    end
  end

  // Sum of the two parts
  always_ff @(posedge clk) begin
    for (int f = 0; f < NNQ_FILTERS; f++) begin
      for (int k = 0; k < NNQ_NUM_TAPS; k++) begin
        energy_o[k][f] <= ENERGY_W'(re_sq[f][k]) + ENERGY_W'(im_sq[f][k]);
      end
    end
  end

endmodule

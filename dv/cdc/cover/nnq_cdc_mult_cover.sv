// =============================================================================
// nnq_cdc_mult_cover.sv : cover points of multiply saturation
// =============================================================================

module nnq_cdc_mult_cover
  import nnq_cdc_pkg::*;
#(
    parameter  nnq_cdc_cfg_t CFG   = NNQ_CDC_CFG_DEFAULT,
    localparam int unsigned  LANES = CFG.FFT_SIZE / 4,
    localparam int unsigned  ProdW = NNQ_CDC_SPEC_W + NNQ_CDC_COEF_W
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    valid,
    // Partial products re re, im im, re im and im re of every lane, by slice
    input logic [1:0][NNQ_CDC_POLS-1:0][LANES-1:0][3:0][ProdW-1:0] partial
);

  localparam int unsigned SumW = ProdW + 1;

  localparam logic signed [SumW-1:0] Round = SumW'(1) << (NNQ_CDC_COEF_FRAC - 1);
  localparam logic signed [SumW-1:0] Max = SumW'((1 << (NNQ_CDC_SPEC_W - 1)) - 1);
  localparam logic signed [SumW-1:0] Min = -Max - SumW'(1);

  typedef enum int unsigned {
    PART_IM_RE,
    PART_RE_IM,
    PART_IM_IM,
    PART_RE_RE
  } part_e;

  function automatic logic clipped(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    rounded = (value + Round) >>> NNQ_CDC_COEF_FRAC;
    return rounded > Max || rounded < Min;
  endfunction

  logic [NNQ_CDC_POLS-1:0] saturated;

  always_comb begin
    for (int pol = 0; pol < NNQ_CDC_POLS; pol++) begin
      saturated[pol] = 1'b0;
      for (int slice = 0; slice < 2; slice++) begin
        for (int i = 0; i < LANES; i++) begin
          saturated[pol] |= clipped(
              SumW'($signed(
                  partial[slice][pol][i][PART_RE_RE]
              )) - SumW'($signed(
                  partial[slice][pol][i][PART_IM_IM]))
          );
          saturated[pol] |= clipped(
              SumW'($signed(
                  partial[slice][pol][i][PART_RE_IM]
              )) + SumW'($signed(
                  partial[slice][pol][i][PART_IM_RE]))
          );
        end
      end
    end
  end

  c_mult_sat_x :
  cover property (@(posedge clk) disable iff (!rst_n) valid && saturated[NNQ_CDC_POL_X]);
  c_mult_sat_y :
  cover property (@(posedge clk) disable iff (!rst_n) valid && saturated[NNQ_CDC_POL_Y]);

endmodule

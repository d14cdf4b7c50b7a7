// =============================================================================
// nnq_sup_norm.sv : leading-one normalization of one ratio test
// =============================================================================

module nnq_sup_norm #(
    parameter int unsigned N = 3,
    parameter int unsigned IN_W = 30,
    parameter int unsigned OUT_W = 16,
    localparam int unsigned LengthW = $clog2(IN_W + 1)
) (
    input  logic                    clk,
    input  logic [N-1:0][ IN_W-1:0] value_i,
    output logic [N-1:0][OUT_W-1:0] value_o
);

  // Signed inputs keep OUT_W - 1 magnitude bits after the shift
  localparam int unsigned KeepBits = OUT_W - 1;

  typedef logic [N-1:0][IN_W-1:0] values_t;

  // ---------------------------------------------------------------------------
  // Stage 1: magnitudes
  // ---------------------------------------------------------------------------

  values_t value_q1;
  values_t mag_q1;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      value_q1[i] <= value_i[i];
      mag_q1[i]   <= value_i[i][IN_W-1] ? IN_W'(-value_i[i]) : value_i[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: bit length of the largest magnitude
  // ---------------------------------------------------------------------------

  // The OR of the magnitudes has the same leading one as their maximum
  logic [   IN_W-1:0] mag_any;
  logic [LengthW-1:0] length;
  logic [LengthW-1:0] shift;

  always_comb begin
    mag_any = '0;
    for (int i = 0; i < N; i++) begin
      mag_any |= mag_q1[i];
    end

    length = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (mag_any[b]) begin
        length = LengthW'(b + 1);
      end
    end

    shift = (length > LengthW'(KeepBits)) ? length - LengthW'(KeepBits) : '0;
  end

  values_t               value_q2;
  logic    [LengthW-1:0] shift_q2;

  always_ff @(posedge clk) begin
    value_q2 <= value_q1;
    shift_q2 <= shift;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: arithmetic shift
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      value_o[i] <= OUT_W'($signed(value_q2[i]) >>> shift_q2);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (IN_W > OUT_W)
    else $fatal(1, "normalizer input of %0d bits needs no shift to %0d", IN_W, OUT_W);
  end
`endif

endmodule

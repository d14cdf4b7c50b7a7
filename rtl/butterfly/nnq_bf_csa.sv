// =============================================================================
// nnq_bf_csa.sv : carry-save reduction of rows by 3:2 compressors
// =============================================================================

module nnq_bf_csa #(
    parameter int unsigned ROWS_IN  = 3,
    parameter int unsigned ROWS_OUT = 2,
    parameter int unsigned WIDTH    = 8
) (
    input  logic [ ROWS_IN-1:0][WIDTH-1:0] rows_i,
    output logic [ROWS_OUT-1:0][WIDTH-1:0] rows_o
);

  // ---------------------------------------------------------------------------
  // One level of compressors
  // ---------------------------------------------------------------------------

  localparam int GROUPS = ROWS_IN / 3;
  localparam int REST = ROWS_IN % 3;
  localparam int unsigned ROWS_NEXT = 2 * GROUPS + REST;

  if (ROWS_IN <= ROWS_OUT) begin : g_done

    always_comb begin
      rows_o              = '0;
      rows_o[ROWS_IN-1:0] = rows_i;
    end

  end else begin : g_level

    logic [ROWS_NEXT-1:0][WIDTH-1:0] level;

    // Carries wrap at WIDTH, which holds because every sum fits in WIDTH bits
    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        level[2*g] = rows_i[3*g] ^ rows_i[3*g+1] ^ rows_i[3*g+2];
        level[2*g+1] = ((rows_i[3*g] & rows_i[3*g+1]) |
                        (rows_i[3*g] & rows_i[3*g+2]) |
                        (rows_i[3*g+1] & rows_i[3*g+2])) << 1;
      end
      for (int r = 0; r < REST; r++) begin
        level[2*GROUPS+r] = rows_i[3*GROUPS+r];
      end
    end

    // Remaining levels
    nnq_bf_csa #(
        .ROWS_IN (ROWS_NEXT),
        .ROWS_OUT(ROWS_OUT),
        .WIDTH   (WIDTH)
    ) u_next (
        .rows_i(level),
        .rows_o(rows_o)
    );

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (ROWS_OUT >= 2)
    else $fatal(1, "carry-save reduction needs at least two output rows");
  end
`endif

endmodule

// =============================================================================
// nnq_carrier_delay.sv : fixed-depth delay line
// =============================================================================

module nnq_carrier_delay #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 1,
    parameter bit          RESET  = 1'b0
) (
    input  logic  clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  data_t data_i,
    output data_t data_o
);

  if (DEPTH == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = clk;
    assign data_o     = data_i;

  end else begin : g_stages
    data_t stage_q[DEPTH];

    if (RESET) begin : g_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < DEPTH; i++) begin
            stage_q[i] <= '0;
          end
        end else begin
          stage_q[0] <= data_i;
          for (int i = 1; i < DEPTH; i++) begin
            stage_q[i] <= stage_q[i-1];
          end
        end
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        stage_q[0] <= data_i;
        for (int i = 1; i < DEPTH; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

  if (!RESET) begin : g_no_reset
    logic unused_rst_n;

    assign unused_rst_n = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  if (DEPTH > 0) begin : g_check
    localparam int unsigned AgeW = $clog2(DEPTH + 1);

    logic [AgeW-1:0] age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else if (age_q != AgeW'(DEPTH)) begin
        age_q <= age_q + 1'b1;
      end
    end

    // verilator lint_off TICKCOUNT
    // The check looks back over the whole delay
    a_delay : assert property (
      @(posedge clk) disable iff (!rst_n)
      age_q == AgeW'(DEPTH) |-> data_o === $past(data_i, DEPTH)
    );
    // verilator lint_on TICKCOUNT
  end
  // verilog_format: on
`endif

endmodule

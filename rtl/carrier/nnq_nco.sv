// =============================================================================
// nnq_nco.sv : carrier NCO with per-symbol phases
// =============================================================================

module nnq_nco
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned INDEX_W = 10
) (
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                     valid_i,
    input  nnq_slip_e                                slip_i,
    input  logic                                     restart_i,
    input  logic                                     freq_en_i,
    input  logic signed [NNQ_PH_W-1:0]               dphi_i,
    output logic        [       P-1:0][NNQ_PH_W-1:0] phase_o,
    output logic        [       P-1:0][ INDEX_W-1:0] index4_o
);

  typedef logic [NNQ_PH_W-1:0] phase_t;

  logic      [  1:0] valid_q;
  nnq_slip_e         slip_q;
  phase_t            dphi_q;
  phase_t            step_q;
  phase_t    [P-1:0] offset_q;
  phase_t            base_q;
  phase_t    [P-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  // Frequency gate
  always_ff @(posedge clk) begin
    dphi_q <= freq_en_i ? dphi_i : '0;
    slip_q <= slip_i;
  end

  // Beat step and symbol offsets, all modulo one turn. A slipped beat counts
  // from one symbol later (SKIP) or earlier (REPEAT).
  always_ff @(posedge clk) begin
    unique case (slip_q)
      NNQ_SLIP_SKIP: begin
        step_q <= NNQ_PH_W'(P + 1) * dphi_q;
        for (int n = 0; n < P; n++) begin
          offset_q[n] <= NNQ_PH_W'(n + 1) * dphi_q;
        end
      end
      NNQ_SLIP_REPEAT: begin
        step_q <= NNQ_PH_W'(P - 1) * dphi_q;
        for (int n = 0; n < P; n++) begin
          offset_q[n] <= NNQ_PH_W'(n - 1) * dphi_q;
        end
      end
      default: begin
        step_q <= NNQ_PH_W'(P) * dphi_q;
        for (int n = 0; n < P; n++) begin
          offset_q[n] <= NNQ_PH_W'(n) * dphi_q;
        end
      end
    endcase
  end

  // Phase base, read and advanced by a beat two clocks after it arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (restart_i) begin
      base_q <= '0;
    end else if (valid_q[1]) begin
      base_q <= base_q + step_q;
    end
  end

  // Symbol phases, and the table index of four times each,
  // ((4 phi + 32) >>> 6) mod 1024, which is bits 13 to 4 of phi + 8
  phase_t [P-1:0] index_sum;
  logic [P-1:0][INDEX_W-1:0] index4_q;

  always_comb begin
    for (int n = 0; n < P; n++) begin
      index_sum[n] = base_q + offset_q[n] + phase_t'(8);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      phase_q[n]  <= base_q + offset_q[n];
      index4_q[n] <= index_sum[n][NNQ_PH_W-3-:INDEX_W];
    end
  end

  assign phase_o  = phase_q;
  assign index4_o = index4_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilog_format: off
  a_base_holds : assert property (
    @(posedge clk) disable iff (!rst_n)
    !valid_q[1] && !restart_i |=> $stable(base_q)
  );

  a_base_steps : assert property (
    @(posedge clk) disable iff (!rst_n)
    valid_q[1] && !restart_i |=> base_q == phase_t'($past(base_q) + $past(step_q))
  );

  a_base_cleared : assert property (
    @(posedge clk) disable iff (!rst_n)
    restart_i |=> base_q == '0
  );

  // Step and first offset share the slip, (P + m) d = m d + P d
  a_slip_steps : assert property (
    @(posedge clk) disable iff (!rst_n)
    !$isunknown($past({dphi_q, slip_q})) |-> step_q == phase_t'(offset_q[0] + NNQ_PH_W'(P) * $past(dphi_q))
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_sup_tree.sv : pipelined adder tree, one level per stage
// =============================================================================

module nnq_sup_tree #(
    parameter int unsigned N = 8,
    parameter int unsigned IN_W = 8,
    parameter int unsigned OUT_W = IN_W + $clog2(N),
    parameter bit SIGNED = 1'b1,
    localparam int unsigned Levels = $clog2(N)
) (
    input  logic                       clk,
    input  logic [    N-1:0][IN_W-1:0] in_i,
    output logic [OUT_W-1:0]           sum_o
);

  typedef logic [OUT_W-1:0] word_t;

  word_t leaf[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      leaf[i] = {{(OUT_W - IN_W) {SIGNED & in_i[i][IN_W-1]}}, in_i[i]};
    end
  end

  if (Levels == 0) begin : g_single
    assign sum_o = leaf[0];
  end else begin : g_tree
    // node[l][i] holds the sum of level l + 1, entry i
    word_t node[Levels][N];

    always_ff @(posedge clk) begin
      for (int i = 0; i < (N + 1) / 2; i++) begin
        node[0][i] <= (2 * i + 1 < N) ? leaf[2*i] + leaf[2*i+1] : leaf[2*i];
      end
      for (int l = 1; l < Levels; l++) begin
        for (int i = 0; i < ((N + (1 << (l + 1)) - 1) >> (l + 1)); i++) begin
          if (2 * i + 1 < ((N + (1 << l) - 1) >> l)) begin
            node[l][i] <= node[l-1][2*i] + node[l-1][2*i+1];
          end else begin
            node[l][i] <= node[l-1][2*i];
          end
        end
      end
    end

    assign sum_o = node[Levels-1][0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (N >= 1 && OUT_W >= IN_W)
    else $fatal(1, "adder tree of %0d inputs cannot widen %0d to %0d bits", N, IN_W, OUT_W);
  end
`endif

endmodule

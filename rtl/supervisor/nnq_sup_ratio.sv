// =============================================================================
// nnq_sup_ratio.sv : wide products of the two singularity tests
// =============================================================================

module nnq_sup_ratio
  import nnq_pkg::*;
#(
    parameter int unsigned CORR_W = 39,
    parameter int unsigned GAIN_W = 14,
    parameter int unsigned NORM_W = 26,
    localparam int unsigned Lags = 5,
    localparam int unsigned ResultW = 32
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic close_i,

    // Window sums
    input logic [  Lags-1:0][CORR_W-1:0] corr_re_i,
    input logic [  Lags-1:0][CORR_W-1:0] corr_im_i,
    input logic [CORR_W-2:0]             px_i,
    input logic [CORR_W-2:0]             py_i,

    // Tap metrics
    input logic [NNQ_FILTERS-1:0][GAIN_W-1:0] gain_re_i,
    input logic [NNQ_FILTERS-1:0][GAIN_W-1:0] gain_im_i,
    input logic [     NORM_W-1:0]             norm_i,

    // max over l of |C_l'|^2, PX' PY', |DET'|^2 and NRM'^2
    output logic [ResultW-1:0] corr_mag_o,
    output logic [ResultW-1:0] corr_pow_o,
    output logic [ResultW-1:0] det_mag_o,
    output logic [ResultW-1:0] norm_sq_o,
    output logic               done_o,
    output logic               busy_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned OpW = 16;
  localparam int unsigned ProdW = 2 * OpW;
  localparam int unsigned AccW = ProdW + 2;
  localparam int unsigned DetW = 2 * GAIN_W + 2;
  localparam int unsigned CorrValues = 2 * Lags + 2;
  localparam int unsigned DetValues = 3;

  // ---------------------------------------------------------------------------
  // Schedule, in cycles after the window close
  // ---------------------------------------------------------------------------

  // The normalizers take three cycles. Every product leaves the issue cycle
  // through the operand, product and accumulator registers and is written
  // back in the fourth cycle, so its result is read from the fifth.
  localparam int unsigned StepW = 6;
  localparam int unsigned CorrIssue = 4;
  localparam int unsigned PowIssue = CorrIssue + 2 * Lags;
  localparam int unsigned DetReIssue = PowIssue + 1;
  localparam int unsigned DetImIssue = DetReIssue + 4;
  localparam int unsigned DetReady = DetImIssue + 3 + 4;
  localparam int unsigned SquareIssue = DetReady + 3;
  localparam int unsigned NormIssue = SquareIssue + 2;
  localparam int unsigned LastStep = NormIssue + 4;

  typedef enum logic [2:0] {
    DEST_MAG_FIRST = 3'd0,
    DEST_MAG       = 3'd1,
    DEST_POW       = 3'd2,
    DEST_DET_RE    = 3'd3,
    DEST_DET_IM    = 3'd4,
    DEST_DET_MAG   = 3'd5,
    DEST_NORM_SQ   = 3'd6
  } dest_e;

  typedef struct packed {
    logic  valid;
    logic  first;
    logic  last;
    logic  negate;
    dest_e dest;
  } op_t;

  typedef struct packed {
    logic  valid;
    logic  last;
    dest_e dest;
  } write_t;

  typedef logic signed [OpW-1:0] operand_t;

  // ---------------------------------------------------------------------------
  // Step counter
  // ---------------------------------------------------------------------------

  logic [StepW-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (close_i) begin
      step_q <= StepW'(1);
    end else if (step_q == StepW'(LastStep)) begin
      step_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q + 1'b1;
    end
  end

  assign busy_o = (step_q != '0);

  // Every result is readable in the last step
  assign done_o = (step_q == StepW'(LastStep));

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------

  logic [CorrValues-1:0][CORR_W-1:0] corr_in;
  logic [CorrValues-1:0][   OpW-1:0] corr_norm;

  always_comb begin
    for (int l = 0; l < Lags; l++) begin
      corr_in[2*l]   = corr_re_i[l];
      corr_in[2*l+1] = corr_im_i[l];
    end
    corr_in[2*Lags]   = CORR_W'(px_i);
    corr_in[2*Lags+1] = CORR_W'(py_i);
  end

  nnq_sup_norm #(
      .N    (CorrValues),
      .IN_W (CORR_W),
      .OUT_W(OpW)
  ) u_corr_norm (
      .clk    (clk),
      .value_i(corr_in),
      .value_o(corr_norm)
  );

  logic [     DetW-1:0]           det_re_q;
  logic [     DetW-1:0]           det_im_q;
  logic [DetValues-1:0][DetW-1:0] det_in;
  logic [DetValues-1:0][ OpW-1:0] det_norm;

  assign det_in = {DetW'(norm_i), det_im_q, det_re_q};

  nnq_sup_norm #(
      .N    (DetValues),
      .IN_W (DetW),
      .OUT_W(OpW)
  ) u_det_norm (
      .clk    (clk),
      .value_i(det_in),
      .value_o(det_norm)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  op_t      issue;
  operand_t issue_a;
  operand_t issue_b;

  // H_xx H_yy - H_xy H_yx, real part then imaginary part
  localparam int unsigned DetTerms = 4;
  localparam logic [DetTerms-1:0] DetReNegate = 4'b0110;
  localparam logic [DetTerms-1:0] DetImNegate = 4'b1100;

  function automatic operand_t gain(input logic [GAIN_W-1:0] value);
    return operand_t'($signed(value));
  endfunction

  always_comb begin
    int unsigned term;

    issue   = '{valid: 1'b0, first: 1'b0, last: 1'b0, negate: 1'b0, dest: DEST_MAG};
    issue_a = '0;
    issue_b = '0;
    term    = 0;

    if (step_q >= StepW'(CorrIssue) && step_q < StepW'(PowIssue)) begin
      // |C_l'|^2, real square then imaginary square
      term = int'(step_q) - CorrIssue;
      // The guard always holds within the step range, and it shows synthesis the bound
      issue_a = (term < CorrValues) ? operand_t'(corr_norm[term]) : '0;
      issue_b = issue_a;
      issue = '{
          valid: 1'b1,
          first: term[0] == 1'b0,
          last: term[0] == 1'b1,
          negate: 1'b0,
          dest: (term < 2) ? DEST_MAG_FIRST : DEST_MAG
      };
    end else if (step_q == StepW'(PowIssue)) begin
      issue_a = operand_t'(corr_norm[2*Lags]);
      issue_b = operand_t'(corr_norm[2*Lags+1]);
      issue   = '{valid: 1'b1, first: 1'b1, last: 1'b1, negate: 1'b0, dest: DEST_POW};
    end else if (step_q >= StepW'(DetReIssue) && step_q < StepW'(DetImIssue)) begin
      term = int'(step_q) - DetReIssue;
      case (term)
        0: begin
          issue_a = gain(gain_re_i[NNQ_W_XX]);
          issue_b = gain(gain_re_i[NNQ_W_YY]);
        end
        1: begin
          issue_a = gain(gain_im_i[NNQ_W_XX]);
          issue_b = gain(gain_im_i[NNQ_W_YY]);
        end
        2: begin
          issue_a = gain(gain_re_i[NNQ_W_XY]);
          issue_b = gain(gain_re_i[NNQ_W_YX]);
        end
        default: begin
          issue_a = gain(gain_im_i[NNQ_W_XY]);
          issue_b = gain(gain_im_i[NNQ_W_YX]);
        end
      endcase
      issue = '{
          valid: 1'b1,
          first: term == 0,
          last: term == DetTerms - 1,
          negate: DetReNegate[term[1:0]],
          dest: DEST_DET_RE
      };
    end else if (step_q >= StepW'(DetImIssue) && step_q < StepW'(DetImIssue + DetTerms)) begin
      term = int'(step_q) - DetImIssue;
      case (term)
        0: begin
          issue_a = gain(gain_re_i[NNQ_W_XX]);
          issue_b = gain(gain_im_i[NNQ_W_YY]);
        end
        1: begin
          issue_a = gain(gain_im_i[NNQ_W_XX]);
          issue_b = gain(gain_re_i[NNQ_W_YY]);
        end
        2: begin
          issue_a = gain(gain_re_i[NNQ_W_XY]);
          issue_b = gain(gain_im_i[NNQ_W_YX]);
        end
        default: begin
          issue_a = gain(gain_im_i[NNQ_W_XY]);
          issue_b = gain(gain_re_i[NNQ_W_YX]);
        end
      endcase
      issue = '{
          valid: 1'b1,
          first: term == 0,
          last: term == DetTerms - 1,
          negate: DetImNegate[term[1:0]],
          dest: DEST_DET_IM
      };
    end else if (step_q == StepW'(SquareIssue) || step_q == StepW'(SquareIssue + 1)) begin
      term    = int'(step_q) - SquareIssue;
      issue_a = (term < DetValues) ? operand_t'(det_norm[term]) : '0;
      issue_b = issue_a;
      issue   = '{
          valid: 1'b1,
          first: term == 0,
          last: term == 1,
          negate: 1'b0,
          dest: DEST_DET_MAG
      };
    end else if (step_q == StepW'(NormIssue)) begin
      issue_a = operand_t'(det_norm[2]);
      issue_b = operand_t'(det_norm[2]);
      issue   = '{valid: 1'b1, first: 1'b1, last: 1'b1, negate: 1'b0, dest: DEST_NORM_SQ};
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply and accumulate
  // ---------------------------------------------------------------------------

  op_t                     op_q;
  op_t                     prod_op_q;
  write_t                  write_q;
  operand_t                a_q;
  operand_t                b_q;
  logic signed [ProdW-1:0] prod_q;
  logic signed [ AccW-1:0] acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q      <= '0;
      prod_op_q <= '0;
      write_q   <= '0;
    end else begin
      op_q      <= issue;
      prod_op_q <= op_q;
      write_q   <= '{valid: prod_op_q.valid, last: prod_op_q.last, dest: prod_op_q.dest};
    end
  end

  always_ff @(posedge clk) begin
    a_q    <= issue_a;
    b_q    <= issue_b;
    prod_q <= a_q * b_q;
  end

  logic signed [AccW-1:0] acc_base;
  logic signed [AccW-1:0] acc_term;

  assign acc_base = prod_op_q.first ? '0 : acc_q;
  assign acc_term = AccW'(prod_q);

  always_ff @(posedge clk) begin
    if (prod_op_q.valid) begin
      acc_q <= prod_op_q.negate ? acc_base - acc_term : acc_base + acc_term;
    end
  end

  // ---------------------------------------------------------------------------
  // Write back
  // ---------------------------------------------------------------------------

  logic [ResultW-1:0] acc_result;

  assign acc_result = ResultW'(acc_q);

  always_ff @(posedge clk) begin
    if (write_q.valid && write_q.last) begin
      case (write_q.dest)
        DEST_MAG_FIRST: corr_mag_o <= acc_result;
        DEST_MAG: begin
          if (acc_result > corr_mag_o) begin
            corr_mag_o <= acc_result;
          end
        end
        DEST_POW:       corr_pow_o <= acc_result;
        DEST_DET_RE:    det_re_q <= DetW'(acc_q);
        DEST_DET_IM:    det_im_q <= DetW'(acc_q);
        DEST_DET_MAG:   det_mag_o <= acc_result;
        default:        norm_sq_o <= acc_result;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned DecideStep = NNQ_SUP_DECIDE - NNQ_SUP_SEEN;

  initial begin
    assert (LastStep < DecideStep && DetReady >= 16)
    else $fatal(1, "ratio schedule of %0d steps misses the decision", LastStep);
  end

  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) busy_o |-> !close_i);

  // The products of one test are exact in the accumulator
  a_acc_range :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    write_q.valid && write_q.last |-> acc_q[AccW-1] == 1'b0 || write_q.dest inside {DEST_DET_RE, DEST_DET_IM}
  );
`endif

endmodule

// =============================================================================
// nnq_prbs_check.sv : self-synchronizing PRBS checker on the hard bits
// =============================================================================

module nnq_prbs_check
  import nnq_pkg::*;
#(
    parameter  nnq_cfg_t    CFG     = NNQ_CFG_DEFAULT,
    localparam int unsigned P       = CFG.SYMS_PER_CLK,
    localparam int unsigned POLY_W  = 2,
    localparam int unsigned COUNT_W = 32
) (
    input  logic                                                 clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input  logic                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // The tag gives the format and, for the assertions, the valid flag
    input  nnq_tag_t                                             tag_i,
    // verilator lint_on UNUSEDSIGNAL
    // Valid flag and bits one clock before the decision output
    input  logic                                                 valid_i,
    input  logic     [NNQ_POLS-1:0][      P-1:0][NNQ_BITS_W-1:0] bits_i,
    input  logic     [  POLY_W-1:0]                              poly_i,
    input  logic                                                 invert_i,
    input  logic     [NNQ_POLS-1:0]                              clear_i,
    output logic     [NNQ_POLS-1:0]                              sync_o,
    output logic     [NNQ_POLS-1:0][COUNT_W-1:0]                 count_o,
    output logic                                                 event_o
);

  if (CFG.EN_PRBS) begin : g_checker

    // -------------------------------------------------------------------------
    // Widths and constants
    // -------------------------------------------------------------------------

    localparam int unsigned MaxBits = NNQ_BITS_W * P;
    localparam int unsigned QpskBits = 2 * P;
    localparam int unsigned HistW = 31;
    localparam int unsigned StreamW = HistW + MaxBits;
    localparam int unsigned FlagsW = $clog2(MaxBits + 1);
    localparam int unsigned QuarterW = FlagsW + 2;
    localparam int unsigned RunW = 4;
    localparam int unsigned SyncRun = 8;
    localparam int unsigned LossRun = 4;

    typedef enum logic [POLY_W-1:0] {
      PRBS7  = 2'd0,
      PRBS15 = 2'd1,
      PRBS23 = 2'd2,
      PRBS31 = 2'd3
    } poly_e;

    typedef enum logic {
      HUNT = 1'b0,
      SYNC = 1'b1
    } sync_e;

    // -------------------------------------------------------------------------
    // Format alignment
    // -------------------------------------------------------------------------

    // The tag is taken at the decision input, three clocks before bits_q
    nnq_fmt_e [NNQ_LAT_DEC-1:0] fmt_pipe_q;
    logic     [NNQ_LAT_DEC-1:0] valid_pipe_q;
    nnq_fmt_e                   fmt;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fmt_pipe_q   <= {NNQ_LAT_DEC{NNQ_FMT_QPSK}};
        valid_pipe_q <= '0;
      end else begin
        fmt_pipe_q   <= {fmt_pipe_q[NNQ_LAT_DEC-2:0], tag_i.fmt};
        valid_pipe_q <= {valid_pipe_q[NNQ_LAT_DEC-2:0], tag_i.valid};
      end
    end

    assign fmt = fmt_pipe_q[NNQ_LAT_DEC-1];

    // -------------------------------------------------------------------------
    // Input register (cycle t + 52)
    // -------------------------------------------------------------------------

    // Copy of the decision's output register. The output ports pull that
    // register towards the pins, so the flag logic reads its own copy here.
    logic                                       valid_q;
    logic [NNQ_POLS-1:0][P-1:0][NNQ_BITS_W-1:0] bits_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
      end
    end

    always_ff @(posedge clk) begin
      bits_q <= bits_i;
    end

    // -------------------------------------------------------------------------
    // Stage 1: flags (cycle t + 53)
    // -------------------------------------------------------------------------

    // Bit k of a stream is stream[HistW + k]. Below it sit the 31 bits before
    // the beat, the most recent at HistW - 1.
    logic [NNQ_POLS-1:0][  HistW-1:0] history_q;
    logic [NNQ_POLS-1:0][StreamW-1:0] stream;
    logic [NNQ_POLS-1:0][MaxBits-1:0] flags_d;
    logic [NNQ_POLS-1:0][MaxBits-1:0] flags_s1;
    logic [NNQ_POLS-1:0][  HistW-1:0] history_d;
    logic                             valid_s1;
    logic                             qam_s1;

    function automatic logic check(logic [StreamW-1:0] window, int unsigned k, poly_e select);
      int unsigned at;
      at = HistW + k;
      case (select)
        PRBS7:   return window[at] ^ window[at-6] ^ window[at-7];
        PRBS15:  return window[at] ^ window[at-14] ^ window[at-15];
        PRBS23:  return window[at] ^ window[at-18] ^ window[at-23];
        default: return window[at] ^ window[at-28] ^ window[at-31];
      endcase
    endfunction

    always_comb begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        stream[pol] = '0;
        stream[pol][HistW-1:0] = history_q[pol];
        for (int n = 0; n < P; n++) begin
          if (fmt == NNQ_FMT_16QAM) begin
            for (int j = 0; j < NNQ_BITS_W; j++) begin
              stream[pol][HistW+NNQ_BITS_W*n+j] = bits_q[pol][n][NNQ_BITS_W-1-j];
            end
          end else begin
            stream[pol][HistW+2*n]   = bits_q[pol][n][1];
            stream[pol][HistW+2*n+1] = bits_q[pol][n][0];
          end
        end

        for (int k = 0; k < MaxBits; k++) begin
          flags_d[pol][k] = check(stream[pol], k, poly_e'(poly_i)) ^ invert_i;
          if (fmt != NNQ_FMT_16QAM && k >= QpskBits) begin
            flags_d[pol][k] = 1'b0;
          end
        end

        for (int j = 0; j < HistW; j++) begin
          if (fmt == NNQ_FMT_16QAM) begin
            history_d[pol][j] = stream[pol][MaxBits+j];
          end else begin
            history_d[pol][j] = stream[pol][QpskBits+j];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history_q <= '0;
        valid_s1  <= 1'b0;
      end else begin
        if (valid_q) begin
          history_q <= history_d;
        end
        valid_s1 <= valid_q;
      end
    end

    always_ff @(posedge clk) begin
      flags_s1 <= flags_d;
      qam_s1   <= fmt == NNQ_FMT_16QAM;
    end

    // -------------------------------------------------------------------------
    // Stages 2 and 3: flag counts (cycles t + 54 and t + 55)
    // -------------------------------------------------------------------------

    logic [NNQ_POLS-1:0][FlagsW-1:0] flag_count_s3;
    logic                            valid_s2;
    logic                            valid_s3;
    logic                            qam_s2;
    logic                            qam_s3;

    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_count

      logic [FlagsW-1:0] count_sum;

      nnq_snr_sum #(
          .TERMS (MaxBits),
          .TERM_W(1),
          .SUM_W (FlagsW)
      ) u_count (
          .clk    (clk),
          .terms_i(flags_s1[pol]),
          .sum_o  (count_sum)
      );

      assign flag_count_s3[pol] = count_sum;

    end

    always_ff @(posedge clk) begin
      qam_s2 <= qam_s1;
      qam_s3 <= qam_s2;
    end

    // -------------------------------------------------------------------------
    // Stage 4: sync state and counters (cycle t + 56)
    // -------------------------------------------------------------------------

    sync_e [NNQ_POLS-1:0]              state_q;
    logic  [NNQ_POLS-1:0][   RunW-1:0] run_q;
    logic  [NNQ_POLS-1:0][COUNT_W-1:0] count_q;
    logic  [NNQ_POLS-1:0]              counted;
    logic                              event_q;
    logic  [QuarterW-1:0]              beat_bits;

    // A beat is bad when more than a quarter of its bits are flagged
    assign beat_bits = qam_s3 ? QuarterW'(MaxBits) : QuarterW'(QpskBits);

    always_comb begin
      for (int pol = 0; pol < NNQ_POLS; pol++) begin
        counted[pol] = valid_s3 && state_q[pol] == SYNC && flag_count_s3[pol] != '0;
      end
    end

    for (genvar pol = 0; pol < NNQ_POLS; pol++) begin : g_state

      logic [FlagsW-1:0] added;
      logic [ COUNT_W:0] count_sum;
      logic              bad;

      assign added     = (state_q[pol] == SYNC) ? flag_count_s3[pol] : '0;
      assign count_sum = (COUNT_W + 1)'(count_q[pol]) + (COUNT_W + 1)'(added);
      assign bad       = {flag_count_s3[pol], 2'b00} > beat_bits;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[pol] <= HUNT;
          run_q[pol]   <= '0;
        end else if (valid_s3) begin
          if (state_q[pol] == HUNT) begin
            if (flag_count_s3[pol] != '0) begin
              run_q[pol] <= '0;
            end else if (run_q[pol] == RunW'(SyncRun - 1)) begin
              run_q[pol]   <= '0;
              state_q[pol] <= SYNC;
            end else begin
              run_q[pol] <= run_q[pol] + 1'b1;
            end
          end else begin
            if (!bad) begin
              run_q[pol] <= '0;
            end else if (run_q[pol] == RunW'(LossRun - 1)) begin
              run_q[pol]   <= '0;
              state_q[pol] <= HUNT;
            end else begin
              run_q[pol] <= run_q[pol] + 1'b1;
            end
          end
        end
      end

      // A clear that meets an addition keeps the addition
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[pol] <= '0;
        end else if (clear_i[pol]) begin
          count_q[pol] <= valid_s3 ? COUNT_W'(added) : '0;
        end else if (valid_s3) begin
          count_q[pol] <= count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
        end
      end

      assign sync_o[pol]  = state_q[pol] == SYNC;
      assign count_o[pol] = count_q[pol];

    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_q <= 1'b0;
      end else begin
        event_q <= |counted;
      end
    end

    assign event_o = event_q;

    // -------------------------------------------------------------------------
    // Control pipe
    // -------------------------------------------------------------------------

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2 <= 1'b0;
        valid_s3 <= 1'b0;
      end else begin
        valid_s2 <= valid_s1;
        valid_s3 <= valid_s2;
      end
    end

    // -------------------------------------------------------------------------
    // Assertions
    // -------------------------------------------------------------------------

`ifndef SYNTHESIS
    initial begin
      assert (NNQ_LAT_DEC >= 2)
      else $fatal(1, "format pipe needs at least two stages");
    end

    // verilog_format: off
    a_valid_aligned : assert property (
      @(posedge clk) disable iff (!rst_n)
      valid_q == valid_pipe_q[NNQ_LAT_DEC-1]
    );

    a_history_held_in_gaps : assert property (
      @(posedge clk) disable iff (!rst_n)
      !valid_q |=> $stable(history_q)
    );

    a_state_held_in_gaps : assert property (
      @(posedge clk) disable iff (!rst_n)
      !valid_s3 |=> $stable(state_q) && $stable(run_q)
    );

    a_count_monotonic : assert property (
      @(posedge clk) disable iff (!rst_n)
      clear_i == '0 |=> count_q[0] >= $past(count_q[0]) && count_q[1] >= $past(count_q[1])
    );

    a_event_from_sync : assert property (
      @(posedge clk) disable iff (!rst_n)
      event_o |-> $past(valid_s3) && $past(state_q) != {NNQ_POLS{HUNT}}
    );
    // verilog_format: on
`endif

  end else begin : g_no_checker

    // verilator lint_off UNUSEDSIGNAL
    // A build without the checker ignores its inputs
    logic unused_inputs;
    assign unused_inputs = ^{clk, rst_n, valid_i, bits_i, poly_i, invert_i, clear_i};
    // verilator lint_on UNUSEDSIGNAL

    assign sync_o = '0;
    assign count_o = '0;
    assign event_o = 1'b0;

  end

endmodule

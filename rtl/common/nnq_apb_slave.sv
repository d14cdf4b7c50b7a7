// =============================================================================
// nnq_apb_slave.sv : APB4 slave port of the register files
// =============================================================================

module nnq_apb_slave #(
    parameter  type         apb_req_t = nnq_pkg::nnq_apb_req_t,
    parameter  type         apb_rsp_t = nnq_pkg::nnq_apb_rsp_t,
    parameter  type         decode_t  = logic,
    parameter  int unsigned DATA_W    = nnq_pkg::NNQ_APB_DW,
    localparam int unsigned StrbW     = DATA_W / 8
) (
    input  logic                  clk,
    // verilator lint_off SYNCASYNCNET
    // Assertions sample the reset on the clock
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // PPROT is ignored
    input  apb_req_t              apb_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t              apb_o,
    input  decode_t               decode_i,
    input  logic                  error_i,
    input  logic     [DATA_W-1:0] read_data_i,
    output logic                  ready_o,
    output decode_t               decode_o,
    output logic                  write_o,
    output logic     [ StrbW-1:0] strb_o,
    output logic     [DATA_W-1:0] wdata_o,
    output logic     [DATA_W-1:0] byte_mask_o,
    output logic                  complete_o,
    output logic                  write_ok_o
);

  typedef logic [DATA_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------

  logic setup_phase;
  logic access_phase;

  assign setup_phase  = apb_i.psel && !apb_i.penable;
  assign access_phase = apb_i.psel && apb_i.penable;

  // The request is taken in the setup phase and has no reset, because a setup
  // phase presented while the block is in reset is completed after the release.
  decode_t             decode_q;
  logic                write_q;
  logic    [StrbW-1:0] strb_q;
  word_t               wdata_q;

  always_ff @(posedge clk) begin
    if (setup_phase) begin
      decode_q <= decode_i;
      write_q  <= apb_i.pwrite;
      strb_q   <= apb_i.pstrb;
    end
    if (setup_phase && apb_i.pwrite) begin
      wdata_q <= apb_i.pwdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  logic  ready_q;
  logic  wait_q;
  logic  pslverr_q;
  word_t rdata_q;
  logic  pready;
  logic  complete;
  word_t byte_mask;

  // The ports accept transfers from the cycle after the reset release. This
  // flop is a copy of the one that gates the beats at the top, kept here so
  // that no net runs from one flop to both the beat path and the register file.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // A read holds pready low for one access cycle while the read mux works
  assign pready   = ready_q && !wait_q;
  assign complete = access_phase && pready;

  always_comb begin
    for (int unsigned b = 0; b < StrbW; b++) begin
      byte_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  // A write completes in the access phase after its setup phase, or in the
  // first ready cycle if it was set up in reset, because it never waits. Its
  // effects are therefore taken from a flop set in the cycle before, so that
  // no path runs from PSEL or PENABLE to the units that the effects reach.
  logic write_access_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_access_q <= 1'b0;
    end else begin
      write_access_q <= apb_i.psel && apb_i.pwrite && !complete;
    end
  end

  // A read set up before the ports are ready waits in the first ready cycle.
  // The error is taken again in every selected cycle, so a transfer set up in
  // reset still reports it after the release, and a refusal that depends on
  // the state of the block is that of the cycle before completion.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q    <= 1'b0;
      pslverr_q <= 1'b0;
      rdata_q   <= '0;
    end else begin
      wait_q <= apb_i.psel && !apb_i.pwrite && (!apb_i.penable || !ready_q);
      if (apb_i.psel) begin
        pslverr_q <= error_i;
      end
      if (access_phase && !pready) begin
        rdata_q <= read_data_i;
      end
    end
  end

  assign apb_o.pready  = pready;
  assign apb_o.pslverr = pslverr_q;
  assign apb_o.prdata  = rdata_q;

  // ---------------------------------------------------------------------------
  // Request to the register file
  // ---------------------------------------------------------------------------

  assign ready_o       = ready_q;
  assign decode_o      = decode_q;
  assign write_o       = write_q;
  assign strb_o        = strb_q;
  assign wdata_o       = wdata_q;
  assign byte_mask_o   = byte_mask;
  assign complete_o    = complete;
  assign write_ok_o    = write_access_q && ready_q && !pslverr_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DATA_W % 8 == 0 && DATA_W > 0)
    else $fatal(1, "APB data width %0d is not a whole number of bytes", DATA_W);
  end

  // Antecedents that look back also test the sampled reset, because disable
  // iff sees the current reset, which is already released at the release edge.

  // verilog_format: off
  // From the second edge in reset, so a start state that saw no reset edge passes
  a_no_transfer_in_reset : assert property (
    @(posedge clk) !rst_n ##1 !rst_n |-> !apb_o.pready && !apb_o.pslverr
  );

  a_ready_from_flops : assert property (
    @(posedge clk) apb_o.pready == (ready_q && !wait_q)
  );

  a_write_without_wait : assert property (
    @(posedge clk) disable iff (!rst_n)
    ready_q && setup_phase && apb_i.pwrite |=> apb_o.pready
  );

  a_read_not_in_first_access : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && access_phase && !apb_i.pwrite && $past(setup_phase) |-> !apb_o.pready
  );

  a_read_in_second_access : assert property (
    @(posedge clk) disable iff (!rst_n)
    ready_q && setup_phase && !apb_i.pwrite |=> !apb_o.pready ##1 apb_o.pready
  );

  a_read_error_gives_zero : assert property (
    @(posedge clk) disable iff (!rst_n)
    complete && !write_q && apb_o.pslverr |-> apb_o.prdata == '0
  );

  a_write_ok_predicted : assert property (
    @(posedge clk) disable iff (!rst_n)
    write_ok_o == (complete && write_q && !pslverr_q)
  );

  a_write_only_when_accepted : assert property (
    @(posedge clk) disable iff (!rst_n)
    write_ok_o |-> access_phase && apb_i.pwrite && apb_o.pready && !apb_o.pslverr
  );

  // Rules of the master: a setup phase is followed by an access phase, and
  // address, direction, data and strobes hold until the transfer completes
  a_setup_then_access : assert property (
    @(posedge clk) disable iff (!rst_n)
    setup_phase |=> access_phase && $stable(apb_i.paddr) && $stable(apb_i.pwrite)
  );

  a_access_held : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && access_phase && !apb_o.pready
    |=> access_phase && $stable(apb_i.paddr) && $stable(apb_i.pwrite)
  );

  a_write_data_held : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && setup_phase && apb_i.pwrite |=> $stable(apb_i.pwdata) && $stable(apb_i.pstrb)
  );

  a_write_data_held_waiting : assert property (
    @(posedge clk) disable iff (!rst_n)
    rst_n && access_phase && apb_i.pwrite && !apb_o.pready
    |=> $stable(apb_i.pwdata) && $stable(apb_i.pstrb)
  );
  // verilog_format: on
`endif

endmodule

// =============================================================================
// nnq_apb_cover.sv : cover points of register accesses
// =============================================================================

module nnq_apb_cover
  import nnq_pkg::*;
#(
    parameter bit EN_16QAM = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NNQ_APB_AW-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  NNQ_APB_DW-1:0] pwdata,
    input logic [NNQ_APB_DW/8-1:0] pstrb,
    input logic                    pready,
    input logic                    pslverr
);

  // ---------------------------------------------------------------------------
  // Access types of the register map
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C,
    KIND_RC,
    KIND_UNMAPPED,
    KIND_UNALIGNED,
    KIND_TAP_GAP
  } kind_e;

  localparam logic [NNQ_APB_AW-1:0] CtrlAddr = 12'h040;

  function automatic kind_e kind_of(input logic [NNQ_APB_AW-1:0] addr);
    if (addr[1:0] != 2'b00) begin
      return KIND_UNALIGNED;
    end
    if (addr[11:8] == 4'h4 || addr[11:8] == 4'h8) begin
      if (addr[5:2] == 4'd15) begin
        return KIND_TAP_GAP;
      end
      return (addr[11:8] == 4'h4) ? KIND_RO : KIND_RW;
    end
    case (addr)
      12'h000, 12'h004, 12'h00C, 12'h018, 12'h0E0, 12'h104, 12'h108, 12'h114, 12'h118, 12'h124,
          12'h500:
      return KIND_RO;
      12'h008: return KIND_WO;
      12'h010: return KIND_W1C;
      12'h014, 12'h040, 12'h044, 12'h048, 12'h050, 12'h054, 12'h058, 12'h05C, 12'h060, 12'h064,
          12'h068, 12'h06C, 12'h070, 12'h074, 12'h078, 12'h07C, 12'h080, 12'h084, 12'h088,
          12'h0A0, 12'h0A4, 12'h0A8, 12'h0AC, 12'h0B0, 12'h0B4, 12'h0B8, 12'h100, 12'h110,
          12'h120, 12'h900:
      return KIND_RW;
      12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC, 12'h0D0, 12'h0D4, 12'h0D8, 12'h128, 12'h12C:
      return KIND_RC;
      default: return KIND_UNMAPPED;
    endcase
  endfunction

  logic  done;
  logic  read_ok;
  logic  write_ok;
  logic  failed;
  kind_e kind;

  assign done     = psel && penable && pready;
  assign read_ok  = done && !pwrite && !pslverr;
  assign write_ok = done && pwrite && !pslverr;
  assign failed   = done && pslverr;
  assign kind     = kind_of(paddr);

  // ---------------------------------------------------------------------------
  // Completed accesses
  // ---------------------------------------------------------------------------

  c_read_rw :
  cover property (@(posedge clk) disable iff (!rst_n) read_ok && kind == KIND_RW);
  c_write_rw :
  cover property (@(posedge clk) disable iff (!rst_n) write_ok && kind == KIND_RW);
  c_write_rw_strobed :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_ok && kind == KIND_RW && pstrb != '1 && pstrb != '0);
  c_read_ro :
  cover property (@(posedge clk) disable iff (!rst_n) read_ok && kind == KIND_RO);
  c_write_ro :
  cover property (@(posedge clk) disable iff (!rst_n) write_ok && kind == KIND_RO);
  c_read_wo :
  cover property (@(posedge clk) disable iff (!rst_n) read_ok && kind == KIND_WO);
  c_write_wo :
  cover property (@(posedge clk) disable iff (!rst_n) write_ok && kind == KIND_WO);
  c_read_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) read_ok && kind == KIND_W1C);
  c_write_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) write_ok && kind == KIND_W1C);
  c_read_rc :
  cover property (@(posedge clk) disable iff (!rst_n) read_ok && kind == KIND_RC);
  c_write_rc :
  cover property (@(posedge clk) disable iff (!rst_n) write_ok && kind == KIND_RC);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  c_error_read_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) failed && !pwrite && kind == KIND_UNMAPPED);
  c_error_write_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) failed && pwrite && kind == KIND_UNMAPPED);
  c_error_read_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) failed && !pwrite && kind == KIND_UNALIGNED);
  c_error_write_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) failed && pwrite && kind == KIND_UNALIGNED);
  c_error_snap_word15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      failed && kind == KIND_TAP_GAP && paddr[11:8] == 4'h4);
  c_error_load_word15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      failed && kind == KIND_TAP_GAP && paddr[11:8] == 4'h8);

  if (!EN_16QAM) begin : g_no_16qam
    c_error_fmt_refused :
    cover property (@(posedge clk) disable iff (!rst_n)
        failed && pwrite && paddr == CtrlAddr && pstrb[0] && pwdata[0]);
  end

endmodule

// =============================================================================
// lsh_ram_1r1w_checker.sv : assertions of the one-read one-write RAM
// =============================================================================

module lsh_ram_1r1w_checker #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              ren,
    input logic [ADDR_W-1:0] raddr,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // Range checks are constant when DEPTH is a power of two.
  /* verilator lint_off CMPCONST */

  // The wrapper has no reset, so an unknown enable is left to the owner's
  // checks and only a known access is examined here.

  a_raddr_known :
  assert property (@(posedge clk) ren |-> !$isunknown(raddr))
  else $error("RAM read with unknown address");

  a_waddr_known :
  assert property (@(posedge clk) wen |-> !$isunknown(waddr))
  else $error("RAM write with unknown address");

  a_raddr_in_range :
  assert property (@(posedge clk) ren |-> raddr <= LAST_ADDR)
  else $error("RAM read beyond the depth");

  a_waddr_in_range :
  assert property (@(posedge clk) wen |-> waddr <= LAST_ADDR)
  else $error("RAM write beyond the depth");

  a_wdata_known :
  assert property (@(posedge clk) wen |-> !$isunknown(wdata))
  else $error("RAM write of unknown data");

  /* verilator lint_on CMPCONST */

endmodule

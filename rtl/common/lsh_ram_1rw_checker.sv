// =============================================================================
// lsh_ram_1rw_checker.sv : assertions of the single-port RAM
// =============================================================================

module lsh_ram_1rw_checker #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // Range checks are constant when DEPTH is a power of two.
  /* verilator lint_off CMPCONST */

  // The wrapper has no reset, so an unknown enable is left to the owner's
  // checks and only a known access is examined here.

  a_addr_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("RAM access with unknown address or write enable");

  a_addr_in_range :
  assert property (@(posedge clk) en |-> addr <= LAST_ADDR)
  else $error("RAM address beyond the depth");

  a_wdata_known :
  assert property (@(posedge clk) en && we |-> !$isunknown(wdata))
  else $error("RAM write of unknown data");

  /* verilator lint_on CMPCONST */

endmodule

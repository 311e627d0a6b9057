// =============================================================================
// lsh_bf_banks.sv : x and y arrays of both banks
// =============================================================================

module lsh_bf_banks
  import lsh_pkg::*;
(
    input logic clk,

    input logic             load_bank_wr_valid,
    input logic             load_bank_wr_bank,
    input logic [COL_W-1:0] load_bank_wr_column,
    input logic [    Z-1:0] load_bank_wr_data,

    input  logic             decode_bank_rd_valid,
    input  logic             decode_bank_bank,
    input  logic [COL_W-1:0] decode_bank_rd_column,
    output logic [    Z-1:0] bank_decode_x,
    output logic [    Z-1:0] bank_decode_y,
    input  logic             decode_bank_wr_valid,
    input  logic [COL_W-1:0] decode_bank_wr_column,
    input  logic [    Z-1:0] decode_bank_wr_data,

    input  logic             unload_bank_rd_valid,
    input  logic             unload_bank_bank,
    input  logic [COL_W-1:0] unload_bank_rd_column,
    output logic [    Z-1:0] bank_unload_x
);

  localparam int NUM_BANKS = 2;

  logic [Z-1:0] x_rdata[NUM_BANKS];
  logic [Z-1:0] y_rdata[NUM_BANKS];

  // A bank is loaded, decoded and unloaded in turn, so the decode never
  // shares a bank with the load or the unload.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank

    logic             decode_here;
    logic             load_here;
    logic             unload_here;
    logic             x_ren;
    logic [COL_W-1:0] x_raddr;
    logic             x_wen;
    logic [COL_W-1:0] x_waddr;
    logic [    Z-1:0] x_wdata;

    assign decode_here = (decode_bank_bank == 1'(b));
    assign load_here = (load_bank_wr_bank == 1'(b));
    assign unload_here = (unload_bank_bank == 1'(b));

    assign x_ren = (decode_bank_rd_valid && decode_here) || (unload_bank_rd_valid && unload_here);
    assign x_raddr = (decode_bank_rd_valid && decode_here) ? decode_bank_rd_column
        : unload_bank_rd_column;
    assign x_wen = (load_bank_wr_valid && load_here) || (decode_bank_wr_valid && decode_here);
    assign x_waddr = (load_bank_wr_valid && load_here) ? load_bank_wr_column
        : decode_bank_wr_column;
    assign x_wdata = (load_bank_wr_valid && load_here) ? load_bank_wr_data : decode_bank_wr_data;

    lsh_ram_1r1w #(
        .DEPTH(BASE_COLS),
        .WIDTH(Z)
    ) u_x (
        .clk  (clk),
        .ren  (x_ren),
        .raddr(x_raddr),
        .rdata(x_rdata[b]),
        .wen  (x_wen),
        .waddr(x_waddr),
        .wdata(x_wdata)
    );

    lsh_ram_1r1w #(
        .DEPTH(BASE_COLS),
        .WIDTH(Z)
    ) u_y (
        .clk  (clk),
        .ren  (decode_bank_rd_valid && decode_here),
        .raddr(decode_bank_rd_column),
        .rdata(y_rdata[b]),
        .wen  (load_bank_wr_valid && load_here),
        .waddr(load_bank_wr_column),
        .wdata(load_bank_wr_data)
    );

  end

  assign bank_decode_x = x_rdata[decode_bank_bank];
  assign bank_decode_y = y_rdata[decode_bank_bank];
  assign bank_unload_x = x_rdata[unload_bank_bank];

endmodule

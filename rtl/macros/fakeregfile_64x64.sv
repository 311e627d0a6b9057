// =============================================================================
// fakeregfile_64x64.sv : simulation model of the 64 x 64 register file
// =============================================================================

module fakeregfile_64x64 #(
    localparam int WORDS = 64,
    localparam int BITS = 64,
    localparam int ADDR_BITS = 6
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [ADDR_BITS-1:0] raddr_in,
    output logic [     BITS-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [ADDR_BITS-1:0] waddr_in,
    input  logic [     BITS-1:0] wdata_in,
    input  logic [     BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];

  // Bit-masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word written on the same edge returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule

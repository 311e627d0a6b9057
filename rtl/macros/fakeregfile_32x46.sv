// =============================================================================
// fakeregfile_32x46.sv : simulation model of the 32 x 46 register file
// =============================================================================

module fakeregfile_32x46 #(
    localparam int WORDS = 32,
    localparam int BITS = 46,
    localparam int ADDR_BITS = 5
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

// =============================================================================
// fakeram7_256x256.sv : simulation model of the 256 x 256 RAM macro
// =============================================================================

module fakeram7_256x256 #(
    localparam int WORDS = 256,
    localparam int BITS = 256,
    localparam int ADDR_BITS = 8
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [ADDR_BITS-1:0] addr_in,
    input  logic [     BITS-1:0] wd_in,
    output logic [     BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Read data held between reads
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule

// =============================================================================
// lsh_bf_rotate.sv : 256-lane barrel rotator, whole or in part
// =============================================================================

module lsh_bf_rotate
  import lsh_pkg::*;
#(
    // UP = 1: out[z] = in[(z - shift) mod Z], UP = 0: out[z] = in[(z + shift) mod Z]
    parameter bit UP          = 1'b1,
    // shift bit 0 moves by 2^FIRST_LEVEL lanes
    parameter int FIRST_LEVEL = 0,
    parameter int LEVELS      = SHIFT_W
) (
    input  logic [     Z-1:0] data_in,
    input  logic [LEVELS-1:0] shift,
    output logic [     Z-1:0] data_out
);

  logic [Z-1:0] level[LEVELS+1];

  assign level[0] = data_in;

  for (genvar i = 0; i < LEVELS; i++) begin : g_level
    localparam int Step = 1 << (FIRST_LEVEL + i);
    logic [Z-1:0] rotated;
    if (UP) begin : g_up
      assign rotated = {level[i][Z-Step-1:0], level[i][Z-1:Z-Step]};
    end else begin : g_down
      assign rotated = {level[i][Step-1:0], level[i][Z-1:Step]};
    end
    assign level[i+1] = shift[i] ? rotated : level[i];
  end

  assign data_out = level[LEVELS];

endmodule

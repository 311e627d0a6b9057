// =============================================================================
// lsh_dec_shifter.sv : two-stage cyclic lane shifter
// =============================================================================

module lsh_dec_shifter #(
    parameter int LANES = lsh_pkg::Z,
    parameter int WIDTH = lsh_pkg::APP_W,
    localparam int ShiftW = $clog2(LANES),
    localparam int CoarseLow = ShiftW / 2
) (
    input logic clk,

    input logic                         stage1_enable,
    input logic [ LANES-1:0][WIDTH-1:0] data_in,
    input logic [ShiftW-1:0]            shift_in,

    input  logic                        stage2_enable,
    output logic [LANES-1:0][WIDTH-1:0] data_out
);

  // ===========================================================================
  // Coarse levels
  // ===========================================================================

  logic [    LANES-1:0][WIDTH-1:0] coarse       [ShiftW-CoarseLow+1];
  logic [    LANES-1:0][WIDTH-1:0] coarse_q;
  logic [CoarseLow-1:0]            fine_shift_q;

  // Lane r of the result takes lane (r + shift) mod LANES of the input.
  always_comb begin
    coarse[0] = data_in;
    for (int level = 0; level < ShiftW - CoarseLow; level++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        coarse[level+1][lane] = shift_in[CoarseLow+level]
            ? coarse[level][(lane+(1<<(CoarseLow+level)))%LANES] : coarse[level][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_enable) begin
      coarse_q     <= coarse[ShiftW-CoarseLow];
      fine_shift_q <= shift_in[CoarseLow-1:0];
    end
  end

  // ===========================================================================
  // Fine levels
  // ===========================================================================

  logic [LANES-1:0][WIDTH-1:0] fine[CoarseLow+1];
  logic [LANES-1:0][WIDTH-1:0] fine_q;

  always_comb begin
    fine[0] = coarse_q;
    for (int level = 0; level < CoarseLow; level++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fine[level+1][lane] = fine_shift_q[level]
            ? fine[level][(lane+(1<<level))%LANES] : fine[level][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_enable) begin
      fine_q <= fine[CoarseLow];
    end
  end

  assign data_out = fine_q;

endmodule

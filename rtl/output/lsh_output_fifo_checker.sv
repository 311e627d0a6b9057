// =============================================================================
// lsh_output_fifo_checker.sv : overflow and occupancy of the flop FIFO
// =============================================================================

module lsh_output_fifo_checker #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

endmodule

// =============================================================================
// lsh_output_fifo.sv : small flop FIFO for burst bookkeeping
// =============================================================================

module lsh_output_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop_ready,
    output logic               pop_valid,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count,
    output logic               full
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push = push_valid && !full;
  assign pop = pop_ready && pop_valid;
  assign pop_valid = (count_q != '0);
  assign pop_data = entry_q[read_ptr_q];
  assign count = count_q;
  assign full = (count_q == COUNT_W'(DEPTH));

  // ===========================================================================
  // Pointers and occupancy
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

endmodule

// =============================================================================
// lsh_top_inject.sv : storage faults deposited into lsh_top
// =============================================================================

module lsh_top_inject
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic clk,
    input logic engine_request[NUM_ENGINES]
);

  localparam int NUM_BANKS = 4;
  localparam int PARITY_ROWS = 5;
  localparam int QUEUE_DEPTH = 16;
  localparam int POINTER_LAP = 2 * QUEUE_DEPTH;

  initial inject_present = 1'b1;

  // ===========================================================================
  // Codeword-buffer parity
  // ===========================================================================

  // An engine request after the request marks the next load. The parity word
  // of the first row it reads is flipped at the falling edge before the read.
  // Request 3 flips the first row read by any lane, for a program that has
  // held every other reader off the buffer.
  bit load_seen;

  always @(negedge clk) begin
    if (inject_request != 1) load_seen = 1'b0;
    else if (engine_request[0] || engine_request[1]) load_seen = 1'b1;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar row = 0; row < PARITY_ROWS; row++) begin : g_row
      always @(negedge clk) begin
        if ((inject_request == 1 && load_seen || inject_request == 3) &&
            u_cwbuf.g_bank[bank].u_parity_ram.g_tiles.g_row[row].g_col[0].g_macro.u_macro.ce_in &&
            !u_cwbuf.g_bank[bank].u_parity_ram.g_tiles.g_row[row].g_col[0].g_macro.u_macro.we_in) begin
          u_cwbuf.g_bank[bank].u_parity_ram.g_tiles.g_row[row].g_col[0].g_macro.u_macro.mem_q[
              u_cwbuf.g_bank[bank].u_parity_ram.g_tiles.g_row[row].g_col[0].g_macro.u_macro.addr_in][0] ^=
              1'b1;
          inject_request = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Queue pointers
  // ===========================================================================

  // Both write-pointer copies move off the count by different amounts, so no
  // pairing of the copies fits it.
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    always @(negedge clk) begin
      if (inject_request == 2 && inject_queue == queue) begin
        u_intake.g_queue[queue].u_ptrs.wr_ptr_copy_a_q =
            (u_intake.g_queue[queue].u_ptrs.wr_ptr_copy_a_q + 5) % POINTER_LAP;
        u_intake.g_queue[queue].u_ptrs.wr_ptr_copy_b_q =
            (u_intake.g_queue[queue].u_ptrs.wr_ptr_copy_b_q + 6) % POINTER_LAP;
        inject_request = 0;
      end
    end
  end

endmodule

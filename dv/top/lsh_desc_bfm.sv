// =============================================================================
// lsh_desc_bfm.sv : descriptor source with random valid gaps
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Random streams are passed by reference, which lint counts as unused
/* verilator lint_off UNUSEDSIGNAL */

module lsh_desc_bfm
  import lsh_tb_pkg::*;
#(
    parameter int unsigned SEED = 32'h0f1e_2d3c
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [127:0] tdata,
    output logic         tvalid,
    input  logic         tready
);

  int unsigned random_state;
  int current;
  longint first_accept_cycle;
  bit first_accept_armed;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = (SEED ^ (seed * 32'd2654435761)) | 32'h1;
    desc_head = 0;
    desc_tail = 0;
    queue_limit = 1 << 30;
    for (int q = 0; q < 32; q++) queue_outstanding[q] = 0;
    first_accept_armed = 1'b0;
  end

  bit reset_offer_held;

  initial reset_offer_held = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || desc_reset_offer >= 0) begin
      if (!rst_n) desc_head = desc_tail;
      reset_offer_held = desc_reset_offer >= 0;
      tvalid <= reset_offer_held;
      tdata  <= reset_offer_held ? job_desc[desc_reset_offer] : '0;
    end else if (reset_offer_held) begin
      // the descriptor offered in reset is withdrawn, never counted as sent
      reset_offer_held = 1'b0;
      tvalid <= 1'b0;
      tdata  <= '0;
    end else if (!(tvalid && !tready)) begin
      // accepted
      if (tvalid) begin
        job_sent[current] = 1'b1;
        if (!job_flags[current][FLAG_OPTIONAL]) required_sent++;
        queue_outstanding[desc_queue_of(current)]++;
        if (first_accept_armed) begin
          first_accept_cycle = cycle;
          first_accept_armed = 1'b0;
        end
      end

      // next descriptor
      if (desc_head != desc_tail && queue_outstanding[desc_queue_of(
              desc_queue[desc_head%MAX_JOBS]
          )] < queue_limit && !stall(
              random_state
          )) begin
        current = desc_queue[desc_head%MAX_JOBS];
        desc_head++;
        tdata  <= job_desc[current];
        tvalid <= 1'b1;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

endmodule

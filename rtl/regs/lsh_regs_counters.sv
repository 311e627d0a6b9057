// =============================================================================
// lsh_regs_counters.sv : per-queue completion counters
// =============================================================================

module lsh_regs_counters
  import lsh_pkg::*;
#(
    localparam int COUNTER_W = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       output_regs_count_valid,
    input  lsh_count_t                 output_regs_count,
    input  logic       [  QUEUE_W-1:0] read_queue,
    input  logic       [          1:0] read_word,
    output logic       [COUNTER_W-1:0] read_data,
    input  logic       [  QUEUE_W-1:0] array_read_queue,
    output logic       [COUNTER_W-1:0] stall_read_data,
    output logic       [COUNTER_W-1:0] fp_failed_read_data,
    output logic       [COUNTER_W-1:0] rebuilt_read_data,
    output logic       [COUNTER_W-1:0] rebuild_failed_read_data
);

  // ===========================================================================
  // Counter words
  // ===========================================================================

  localparam logic [1:0] WORD_DONE = 2'd0;
  localparam logic [1:0] WORD_FAIL = 2'd1;
  localparam logic [1:0] WORD_ITERS = 2'd2;
  localparam logic [1:0] WORD_RETRIES = 2'd3;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic                   count_valid_q1;
  logic [    QUEUE_W-1:0] count_queue_q1;
  logic                   count_failed_q1;
  logic [     ITER_W-1:0] count_iters_q1;
  logic [STAGE_CNT_W-1:0] count_retries_q1;
  logic [STAGE_CNT_W-1:0] count_stalls_q1;
  logic                   count_fp_failed_q1;
  logic                   count_rebuilt_q1;
  logic                   count_rebuild_failed_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q1 <= 1'b0;
    end else begin
      count_valid_q1 <= output_regs_count_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (output_regs_count_valid) begin
      count_queue_q1 <= output_regs_count.queue;
      count_failed_q1 <= output_regs_count.failed;
      count_iters_q1 <= output_regs_count.iterations;
      count_retries_q1 <= (output_regs_count.decodes != '0) ? output_regs_count.decodes - 1'b1 : '0;
      count_stalls_q1 <= output_regs_count.stalls;
      count_fp_failed_q1 <= output_regs_count.fp_failed;
      count_rebuilt_q1 <= output_regs_count.rebuilt;
      count_rebuild_failed_q1 <= output_regs_count.rb_failed;
    end
  end

  // ===========================================================================
  // Shared adders
  // ===========================================================================

  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] done_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] fail_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] iters_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] retries_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] stalls_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] fp_failed_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] rebuilt_q;
  logic [NUM_QUEUES-1:0][COUNTER_W-1:0] rebuild_failed_q;

  logic [COUNTER_W-1:0] done_next;
  logic [COUNTER_W-1:0] fail_next;
  logic [COUNTER_W-1:0] iters_next;
  logic [COUNTER_W-1:0] retries_next;
  logic [COUNTER_W-1:0] stalls_next;
  logic [COUNTER_W-1:0] fp_failed_next;
  logic [COUNTER_W-1:0] rebuilt_next;
  logic [COUNTER_W-1:0] rebuild_failed_next;

  assign done_next = done_q[count_queue_q1] + 1'b1;
  assign fail_next = fail_q[count_queue_q1] + COUNTER_W'(count_failed_q1);
  assign iters_next = iters_q[count_queue_q1] + COUNTER_W'(count_iters_q1);
  assign retries_next = retries_q[count_queue_q1] + COUNTER_W'(count_retries_q1);
  assign stalls_next = stalls_q[count_queue_q1] + COUNTER_W'(count_stalls_q1);
  assign fp_failed_next = fp_failed_q[count_queue_q1] + COUNTER_W'(count_fp_failed_q1);

  assign rebuilt_next = rebuilt_q[count_queue_q1] + COUNTER_W'(count_rebuilt_q1);
  assign rebuild_failed_next = rebuild_failed_q[count_queue_q1] +
      COUNTER_W'(count_rebuild_failed_q1);

  // ===========================================================================
  // Counters
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic count_load;

    assign count_load = count_valid_q1 && (count_queue_q1 == QUEUE_W'(q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[q]           <= '0;
        fail_q[q]           <= '0;
        iters_q[q]          <= '0;
        retries_q[q]        <= '0;
        stalls_q[q]         <= '0;
        fp_failed_q[q]      <= '0;
        rebuilt_q[q]        <= '0;
        rebuild_failed_q[q] <= '0;
      end else if (count_load) begin
        done_q[q]           <= done_next;
        fail_q[q]           <= fail_next;
        iters_q[q]          <= iters_next;
        retries_q[q]        <= retries_next;
        stalls_q[q]         <= stalls_next;
        fp_failed_q[q]      <= fp_failed_next;
        rebuilt_q[q]        <= rebuilt_next;
        rebuild_failed_q[q] <= rebuild_failed_next;
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  always_comb begin
    unique case (read_word)
      WORD_DONE:    read_data = done_q[read_queue];
      WORD_FAIL:    read_data = fail_q[read_queue];
      WORD_ITERS:   read_data = iters_q[read_queue];
      WORD_RETRIES: read_data = retries_q[read_queue];
      default:      read_data = '0;
    endcase
  end

  assign stall_read_data = stalls_q[array_read_queue];
  assign fp_failed_read_data = fp_failed_q[array_read_queue];
  assign rebuilt_read_data = rebuilt_q[array_read_queue];
  assign rebuild_failed_read_data = rebuild_failed_q[array_read_queue];

endmodule

// =============================================================================
// lsh_sched_lists.sv : min-sum ready lists and job contexts
// =============================================================================

module lsh_sched_lists
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ready messages and stops
    input logic                      retry_sched_ready_valid,
    input lsh_job_ctx_t              retry_sched_ready,
    input logic                      retry_sched_stop_valid,
    input logic         [SLOT_W-1:0] retry_sched_stop_slot,

    // Pop and revoke restore
    input  logic                       pop_valid,
    input  logic         [QUEUE_W-1:0] pop_queue,
    input  logic                       pop_is_drop,
    output logic         [ SLOT_W-1:0] pop_slot,
    output lsh_job_ctx_t               ctx_rdata,
    input  logic                       revoke_restore_valid,
    input  logic         [QUEUE_W-1:0] revoke_restore_queue,
    input  logic         [ SLOT_W-1:0] revoke_restore_slot,
    input  logic                       revoke_restore_cancel,

    // List state
    output logic [NUM_QUEUES-1:0] list_valid,
    output logic [    SLOT_W-1:0] list_head [NUM_QUEUES],
    output logic [    SLOT_W-1:0] list_tail [NUM_QUEUES],
    output logic [ NUM_SLOTS-1:0] on_list,
    output logic [ NUM_SLOTS-1:0] cancelled
);

  localparam int CTX_W = $bits(lsh_job_ctx_t);

  // ===========================================================================
  // Lists
  // ===========================================================================

  logic [    SLOT_W-1:0] list_next_q  [ NUM_SLOTS];
  logic [    SLOT_W-1:0] list_head_q  [NUM_QUEUES];
  logic [    SLOT_W-1:0] list_tail_q  [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] list_valid_q;
  logic [ NUM_SLOTS-1:0] on_list_q;
  logic [ NUM_SLOTS-1:0] cancelled_q;

  logic                  push_valid;
  logic [   QUEUE_W-1:0] push_queue;
  logic [    SLOT_W-1:0] push_slot;
  logic [NUM_QUEUES-1:0] pop_here;
  logic [NUM_QUEUES-1:0] push_here;
  logic [NUM_QUEUES-1:0] last_entry;
  logic [NUM_QUEUES-1:0] restore_here;

  assign push_valid = retry_sched_ready_valid && !retry_sched_ready.first_pass;
  assign push_queue = retry_sched_ready.queue;
  assign push_slot  = retry_sched_ready.jid.slot;
  assign pop_slot   = list_head_q[pop_queue];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pop_here[q] = pop_valid && pop_queue == QUEUE_W'(q);
      push_here[q] = push_valid && push_queue == QUEUE_W'(q);
      restore_here[q] = revoke_restore_valid && revoke_restore_queue == QUEUE_W'(q);
      last_entry[q] = list_head_q[q] == list_tail_q[q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        list_head_q[q] <= '0;
        list_tail_q[q] <= '0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        list_next_q[s] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        // A restore never meets a pop at the head.
        if (restore_here[q]) begin
          list_head_q[q] <= revoke_restore_slot;
        end else if (push_here[q] && (!list_valid_q[q] || (pop_here[q] && last_entry[q]))) begin
          list_head_q[q] <= push_slot;
        end else if (pop_here[q]) begin
          list_head_q[q] <= list_next_q[list_head_q[q]];
        end

        // tail
        if (push_here[q]) begin
          list_tail_q[q] <= push_slot;
        end else if (restore_here[q] && !list_valid_q[q]) begin
          list_tail_q[q] <= revoke_restore_slot;
        end

        // occupancy
        if (push_here[q] || restore_here[q]) begin
          list_valid_q[q] <= 1'b1;
        end else if (pop_here[q] && last_entry[q]) begin
          list_valid_q[q] <= 1'b0;
        end
      end

      // link from the old tail
      if (push_valid && list_valid_q[push_queue]
          && !(pop_valid && pop_queue == push_queue
               && list_head_q[push_queue] == list_tail_q[push_queue])) begin
        list_next_q[list_tail_q[push_queue]] <= push_slot;
      end

      // link from the restored head
      if (revoke_restore_valid) begin
        if (list_valid_q[revoke_restore_queue]) begin
          list_next_q[revoke_restore_slot] <= list_head_q[revoke_restore_queue];
        end else begin
          list_next_q[revoke_restore_slot] <= push_slot;
        end
      end
    end
  end

  // list membership and stop marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_list_q   <= '0;
      cancelled_q <= '0;
    end else begin
      if (retry_sched_stop_valid && on_list_q[retry_sched_stop_slot]
          && !(pop_valid && pop_slot == retry_sched_stop_slot)) begin
        cancelled_q[retry_sched_stop_slot] <= 1'b1;
      end
      if (pop_valid) begin
        on_list_q[pop_slot]   <= 1'b0;
        cancelled_q[pop_slot] <= 1'b0;
      end
      if (push_valid) begin
        on_list_q[push_slot] <= 1'b1;
      end
      if (revoke_restore_valid) begin
        on_list_q[revoke_restore_slot]   <= 1'b1;
        cancelled_q[revoke_restore_slot] <= revoke_restore_cancel;
      end
    end
  end

  // ===========================================================================
  // Job contexts
  // ===========================================================================

  logic [CTX_W-1:0] ctx_word;

  lsh_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk  (clk),
      .ren  (pop_valid && !pop_is_drop),
      .raddr(pop_slot),
      .rdata(ctx_word),
      .wen  (push_valid),
      .waddr(push_slot),
      .wdata(retry_sched_ready)
  );

  assign ctx_rdata  = lsh_job_ctx_t'(ctx_word);
  assign list_valid = list_valid_q;
  assign list_head  = list_head_q;
  assign list_tail  = list_tail_q;
  assign on_list    = on_list_q;
  assign cancelled  = cancelled_q;

endmodule

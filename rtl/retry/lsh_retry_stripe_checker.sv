// =============================================================================
// lsh_retry_stripe_checker.sv : map check and grant assertions
// =============================================================================

module lsh_retry_stripe_checker
  import lsh_pkg::*;
#(
    parameter int CHECK_LATENCY = 2,
    parameter int GRANT_LATENCY = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              check_valid,
    input logic [   SLOT_W-1:0]              check_slot,
    input logic                              check_done_valid,
    input logic [   SLOT_W-1:0]              check_done_slot,
    input logic [NUM_SLOTS-1:0]              wait_mask,
    input logic [NUM_SLOTS-1:0][QUEUE_W-1:0] slot_queue,
    input logic                              grant_valid,
    input logic [   SLOT_W-1:0]              grant_slot,
    input logic                              grant_take
);

  // ===========================================================================
  // Map check answers
  // ===========================================================================

  a_check_latency_range :
  assert property (@(posedge clk) (CHECK_LATENCY >= 1) && (CHECK_LATENCY <= 3));

  logic [CHECK_LATENCY-1:0]             request_valid_q;
  logic [CHECK_LATENCY-1:0][SLOT_W-1:0] request_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= '0;
    end else begin
      request_valid_q <= {request_valid_q, check_valid};
    end
  end

  always_ff @(posedge clk) begin
    request_slot_q <= {request_slot_q, check_slot};
  end

  // Every request is answered, in order, exactly CHECK_LATENCY cycles later
  a_check_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_done_valid == request_valid_q[CHECK_LATENCY-1]);

  a_check_answer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_done_valid |-> check_done_slot == request_slot_q[CHECK_LATENCY-1]);

  // ===========================================================================
  // Grant
  // ===========================================================================

  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> wait_mask[grant_slot]);

  // The waiting slots that the grant shown now was picked from
  logic [GRANT_LATENCY-1:0][NUM_SLOTS-1:0]              wait_history_q;
  logic [GRANT_LATENCY-1:0][NUM_SLOTS-1:0][QUEUE_W-1:0] queue_history_q;
  logic [      QUEUE_W-1:0]                             last_queue_q;
  logic [   NUM_QUEUES-1:0][   SLOT_W-1:0]              last_slot_q;
  logic                                                 take;
  logic [      QUEUE_W-1:0]                             take_queue;

  assign take = grant_valid && grant_take;
  assign take_queue = queue_history_q[GRANT_LATENCY-1][grant_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_history_q <= '0;
    end else begin
      wait_history_q <= {wait_history_q, wait_mask};
    end
  end

  always_ff @(posedge clk) begin
    queue_history_q <= {queue_history_q, slot_queue};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_queue_q <= QUEUE_W'(NUM_QUEUES - 1);
      last_slot_q  <= {NUM_QUEUES{SLOT_W'(NUM_SLOTS - 1)}};
    end else if (take) begin
      last_queue_q            <= take_queue;
      last_slot_q[take_queue] <= grant_slot;
    end
  end

  // First queue after the last one granted that has a waiter, then its first
  // waiting slot after the last one granted for it
  function automatic logic [SLOT_W-1:0] fair_slot(
      input logic [NUM_SLOTS-1:0] waiting, input logic [NUM_SLOTS-1:0][QUEUE_W-1:0] queues,
      input logic [QUEUE_W-1:0] last_queue, input logic [NUM_QUEUES-1:0][SLOT_W-1:0] last_slot);
    int queue;
    queue = -1;
    for (int k = 1; (k <= NUM_QUEUES) && (queue < 0); k++) begin
      int candidate;
      candidate = (int'(last_queue) + k) % NUM_QUEUES;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (waiting[s] && (int'(queues[s]) == candidate)) queue = candidate;
      end
    end
    if (queue < 0) return '0;
    for (int k = 1; k <= NUM_SLOTS; k++) begin
      int slot;
      slot = (int'(last_slot[queue]) + k) % NUM_SLOTS;
      if (waiting[slot] && (int'(queues[slot]) == queue)) return SLOT_W'(slot);
    end
    return '0;
  endfunction

  a_grant_fair :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> grant_slot == fair_slot(
      wait_history_q[GRANT_LATENCY-1], queue_history_q[GRANT_LATENCY-1], last_queue_q, last_slot_q
  ));

  c_grant_taken :
  cover property (@(posedge clk) disable iff (!rst_n) take);

  c_grant_same_queue_again :
  cover property (@(posedge clk) disable iff (!rst_n) take && (take_queue == last_queue_q));

endmodule

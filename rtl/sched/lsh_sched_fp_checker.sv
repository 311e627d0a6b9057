// =============================================================================
// lsh_sched_fp_checker.sv : first-pass list and dispatch assertions
// =============================================================================

module lsh_sched_fp_checker
  import lsh_pkg::*;
#(
    localparam int HELD_W = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          push_valid,
    input lsh_job_ctx_t                  push_ctx,
    input logic                          push_front,
    input logic         [    SLOT_W-1:0] push_slot,
    input logic         [ NUM_SLOTS-1:0] on_list_q,
    input logic         [ NUM_SLOTS-1:0] cancelled_q,
    input logic         [NUM_QUEUES-1:0] list_valid_q,
    input logic         [    SLOT_W-1:0] list_head_q            [NUM_QUEUES],
    input logic         [    SLOT_W-1:0] list_tail_q            [NUM_QUEUES],
    input logic                          pop_valid,
    input logic         [    SLOT_W-1:0] pop_slot,
    input logic                          drop_go,
    input logic                          dispatch_fire,
    input logic                          fetch_valid_q,
    input logic         [    HELD_W-1:0] fp_held_count,
    input logic                          sched_bf_dispatch_valid,
    input logic                          bf_sched_dispatch_ready,
    input lsh_job_ctx_t                  sched_bf_dispatch,
    input logic                          sched_bf_dispatch_stop,
    input logic                          bf_sched_end_valid
);

  // ===========================================================================
  // Ready lists
  // ===========================================================================

  a_fp_push_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ctx.first_pass);

  a_fp_push_off_list :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !on_list_q[push_slot]);

  a_fp_cancel_on_list :
  assert property (@(posedge clk) disable iff (!rst_n) (cancelled_q & ~on_list_q) == '0);

  a_fp_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> on_list_q[pop_slot]);

  a_fp_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_go && dispatch_fire));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_fp_list_ends_listed :
    assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_q[q] |-> on_list_q[list_head_q[q]] && on_list_q[list_tail_q[q]]);
  end

  // Re-queued job at the head
  a_fp_front_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_front |=> list_valid_q[$past(
      push_ctx.queue
  )] && list_head_q[$past(
      push_ctx.queue
  )] == $past(
      push_slot
  ));

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // Every pick goes to a free bank of the engine. The engine may free a
  // bank in the cycle of its end pulse, before the held job is removed here.
  a_fp_pick_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_fire |-> bf_sched_dispatch_ready && !sched_bf_dispatch_valid && !fetch_valid_q
        && int'(fp_held_count) - int'(bf_sched_end_valid) < 2);

  logic         waiting_q;
  lsh_job_ctx_t waiting_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q     <= 1'b0;
      waiting_ctx_q <= '0;
    end else begin
      waiting_q     <= sched_bf_dispatch_valid && !bf_sched_dispatch_ready;
      waiting_ctx_q <= sched_bf_dispatch;
    end
  end

  a_fp_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_q |-> sched_bf_dispatch_valid && sched_bf_dispatch == waiting_ctx_q);

  a_fp_dispatch_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_bf_dispatch_valid |-> sched_bf_dispatch.first_pass);

  a_fp_stop_with_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_bf_dispatch_stop |-> sched_bf_dispatch_valid);

  // A stop once held stays with the dispatch until its handshake.
  a_fp_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_bf_dispatch_stop && !bf_sched_dispatch_ready |=> sched_bf_dispatch_stop);

  c_fp_dispatch_stopped :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_bf_dispatch_stop && bf_sched_dispatch_ready);

  c_fp_requeue_front :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid && push_front);

  c_fp_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_go);

endmodule

// =============================================================================
// lsh_sched_checker.sv : scheduler assertions
// =============================================================================

module lsh_sched_checker
  import lsh_pkg::*;
#(
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sched_intake_pop,
    input logic                          sched_retry_admit_valid,
    input lsh_admit_t                    sched_retry_admit,
    input logic                          retry_sched_ready_valid,
    input lsh_job_ctx_t                  retry_sched_ready,
    input logic                          retry_sched_release_valid,
    input logic         [    SLOT_W-1:0] retry_sched_release_slot,
    input logic                          sched_engine_dispatch_valid  [NUM_ENGINES],
    input logic                          engine_sched_dispatch_ready  [NUM_ENGINES],
    input lsh_job_ctx_t                  sched_engine_dispatch        [NUM_ENGINES],
    input logic         [SLOT_CNT_W-1:0] sched_regs_slots_used,
    input logic         [ NUM_SLOTS-1:0] slot_free_q,
    input logic                          admit_commit,
    input logic         [    SLOT_W-1:0] admit_slot,
    input logic         [ NUM_SLOTS-1:0] on_list_q,
    input logic         [ NUM_SLOTS-1:0] cancelled_q,
    input logic         [NUM_QUEUES-1:0] list_valid_q,
    input logic         [    SLOT_W-1:0] list_head_q                  [ NUM_QUEUES],
    input logic         [    SLOT_W-1:0] list_tail_q                  [ NUM_QUEUES],
    input logic         [SLOT_CNT_W-1:0] queue_held_q                 [ NUM_QUEUES],
    input lsh_qcfg_t                     regs_sched_qcfg              [ NUM_QUEUES],
    input logic                          sched_engine_revoke_valid    [NUM_ENGINES],
    input logic                          engine_sched_revoke_ack_valid[NUM_ENGINES],
    input logic                          engine_sched_revoke_ack_hit  [NUM_ENGINES],
    input logic                          engine_sched_start_valid     [NUM_ENGINES],
    input logic                          revoke_hit_valid             [NUM_ENGINES],
    input logic                          revoke_wait,
    input logic                          revoke_for_stop,
    input logic                          revoke_restore_valid,
    input logic         [   QUEUE_W-1:0] revoke_restore_queue,
    input logic         [    SLOT_W-1:0] revoke_restore_slot,
    input logic                          revoke_restore_cancel,
    input logic                          dispatch_fire,
    input logic         [    SLOT_W-1:0] pop_slot,
    input logic                          retry_sched_stop_valid,
    input logic         [    SLOT_W-1:0] retry_sched_stop_slot,
    input logic         [   QUEUE_W-1:0] engine_active_queue          [NUM_ENGINES],
    input logic         [   QUEUE_W-1:0] engine_loaded_queue          [NUM_ENGINES],
    input logic                          engine_loaded_cross          [NUM_ENGINES],
    input logic         [   QUEUE_W-1:0] slot_queue_q                 [  NUM_SLOTS],
    input logic                          sched_bf_dispatch_valid,
    input logic                          bf_sched_dispatch_ready,
    input logic         [NUM_QUEUES-1:0] sched_retry_abort,
    input logic         [NUM_QUEUES-1:0] fp_listed,
    input logic                          sched_retry_drop_valid,
    input logic                          drop_any,
    input logic                          fp_drop_valid
);

  // ===========================================================================
  // Slot allocation
  // ===========================================================================

  a_admit_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) admit_commit |-> slot_free_q[admit_slot]);

  a_release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_sched_release_valid |-> !slot_free_q[retry_sched_release_slot]);

  a_pop_with_admit :
  assert property (@(posedge clk) disable iff (!rst_n) sched_intake_pop == sched_retry_admit_valid);

  a_slots_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_slots_used == SLOT_CNT_W'(NUM_SLOTS - $countones(
      slot_free_q
  )));

  logic [SLOT_CNT_W-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_total = held_total + queue_held_q[q];
    end
  end

  a_held_total :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == sched_regs_slots_used);

  // ===========================================================================
  // Ready lists
  // ===========================================================================

  a_ready_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_sched_ready_valid |-> !slot_free_q[retry_sched_ready.jid.slot]
        && !on_list_q[retry_sched_ready.jid.slot]);

  a_cancel_on_list :
  assert property (@(posedge clk) disable iff (!rst_n) (cancelled_q & ~on_list_q) == '0);

  a_listed_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) (on_list_q & slot_free_q) == '0);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_list_ends_listed :
    assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_q[q] |-> on_list_q[list_head_q[q]] && on_list_q[list_tail_q[q]]);
  end

  // ===========================================================================
  // Dispatch handshake
  // ===========================================================================

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    lsh_job_ctx_t dispatch_ctx;
    logic         waiting_q;
    lsh_job_ctx_t waiting_ctx_q;

    assign dispatch_ctx = sched_engine_dispatch[e];

    // The offered context is kept here rather than read through $stable,
    // which Verilator compared against an older cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q     <= 1'b0;
        waiting_ctx_q <= '0;
      end else begin
        waiting_q     <= sched_engine_dispatch_valid[e] && !engine_sched_dispatch_ready[e];
        waiting_ctx_q <= dispatch_ctx;
      end
    end

    a_dispatch_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> sched_engine_dispatch_valid[e] && dispatch_ctx == waiting_ctx_q);

    a_dispatch_held_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_engine_dispatch_valid[e] |-> !slot_free_q[dispatch_ctx.jid.slot]);
  end

  // ===========================================================================
  // Revoke
  // ===========================================================================

  logic [NUM_ENGINES-1:0] revoke_pulse;
  logic [NUM_ENGINES-1:0] revoke_hit;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_revoke
    assign revoke_pulse[e] = sched_engine_revoke_valid[e];
    assign revoke_hit[e]   = revoke_hit_valid[e];

    a_revoke_hit_answered :
    assert property (@(posedge clk) disable iff (!rst_n) revoke_hit_valid[e] |-> $past(
        revoke_pulse[e]
    ) && engine_sched_revoke_ack_valid[e] && engine_sched_revoke_ack_hit[e]);

    a_revoke_hit_restored :
    assert property (@(posedge clk) disable iff (!rst_n)
      revoke_hit_valid[e] |-> revoke_restore_valid);

    // Own-queue or cross-loaded revokes only, unless a stop met the job on its way
    a_revoke_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      revoke_pulse[e] && !revoke_for_stop |-> engine_active_queue[e] == engine_loaded_queue[e]
          || engine_loaded_cross[e]);

    // A job stopped on its way leaves the engine before its decode.
    c_stop_revoke_hit :
    cover property (@(posedge clk) disable iff (!rst_n)
      revoke_pulse[e] && revoke_for_stop ##1 engine_sched_revoke_ack_hit[e]);

    c_revoke_hit :
    cover property (@(posedge clk) disable iff (!rst_n) revoke_hit_valid[e]);
  end

  a_revoke_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      revoke_pulse
  ) && (!revoke_wait || revoke_pulse == '0));

  a_restore_from_hit :
  assert property (@(posedge clk) disable iff (!rst_n) revoke_restore_valid |-> revoke_hit != '0);

  // Revoked job restored
  a_restore_off_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    revoke_restore_valid |-> !on_list_q[revoke_restore_slot]
        && !slot_free_q[revoke_restore_slot]);

  a_restore_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) revoke_restore_valid |=> on_list_q[$past(
      revoke_restore_slot
  )] && list_valid_q[$past(
      revoke_restore_queue
  )] && list_head_q[$past(
      revoke_restore_queue
  )] == $past(
      revoke_restore_slot
  ));

  // ===========================================================================
  // Stops on the way to an engine
  // ===========================================================================

  // A min-sum job is on its way from its pop to its handshake, and the engine
  // takes no stop for it before the cycle after the handshake. A stop that
  // names it there must be carried out by a revoke while the job is loaded.
  logic [NUM_SLOTS-1:0] on_way;
  logic [NUM_SLOTS-1:0] handed_over;
  logic [NUM_SLOTS-1:0] stop_named;
  logic [NUM_SLOTS-1:0] on_way_q;
  logic [NUM_SLOTS-1:0] on_way_stopped_q;

  always_comb begin
    on_way = on_way_q;
    if (dispatch_fire) begin
      on_way[pop_slot] = 1'b1;
    end
    handed_over = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
        handed_over[sched_engine_dispatch[e].jid.slot] = 1'b1;
      end
    end
    stop_named = '0;
    if (retry_sched_stop_valid) begin
      stop_named[retry_sched_stop_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_way_q         <= '0;
      on_way_stopped_q <= '0;
    end else begin
      on_way_q         <= on_way & ~handed_over;
      on_way_stopped_q <= (on_way_stopped_q | stop_named) & on_way & ~handed_over;
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_way_stop
    logic              handshake;
    logic [SLOT_W-1:0] handshake_slot;
    logic              stopped_on_way;
    logic              loaded_stopped_q;
    logic [SLOT_W-1:0] loaded_stopped_slot_q;

    assign handshake = sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e];
    assign handshake_slot = sched_engine_dispatch[e].jid.slot;
    assign stopped_on_way = on_way_stopped_q[handshake_slot] || stop_named[handshake_slot];

    // A new handshake replaces the mark, because the job before it has then
    // left the idle bank.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_stopped_q      <= 1'b0;
        loaded_stopped_slot_q <= '0;
      end else if (handshake) begin
        loaded_stopped_q      <= stopped_on_way;
        loaded_stopped_slot_q <= handshake_slot;
      end else if (revoke_hit_valid[e]) begin
        loaded_stopped_q <= 1'b0;
      end
    end

    a_way_stop_before_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      loaded_stopped_q |-> !engine_sched_start_valid[e]);

    a_way_stop_revoke_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
      loaded_stopped_q && engine_sched_revoke_ack_valid[e] |-> engine_sched_revoke_ack_hit[e]);

    // The revoked entry goes back cancelled, so it leaves its list as a drop.
    a_way_stop_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
      loaded_stopped_q && revoke_hit_valid[e]
          |-> revoke_restore_cancel && revoke_restore_slot == loaded_stopped_slot_q);

    c_way_stop_revoked :
    cover property (@(posedge clk) disable iff (!rst_n) loaded_stopped_q && revoke_hit_valid[e]);
  end

  // ===========================================================================
  // First-pass dispatch beside the engines
  // ===========================================================================

  logic engine_handshake_any;

  always_comb begin
    engine_handshake_any = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_handshake_any = engine_handshake_any
          || (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]);
    end
  end

  // One drop message a cycle, the min-sum lists first
  a_drop_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_any && fp_drop_valid));

  a_drop_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop_any || fp_drop_valid |=> sched_retry_drop_valid);

  c_fp_beside_engine_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_bf_dispatch_valid && bf_sched_dispatch_ready && engine_handshake_any);

  c_abort_with_fp_ready :
  cover property (@(posedge clk) disable iff (!rst_n) (sched_retry_abort & fp_listed) != '0);

  // ===========================================================================
  // Caps
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cap
    c_queue_at_cap :
    cover property (@(posedge clk) disable iff (!rst_n)
      queue_held_q[q] != '0 && queue_held_q[q] == regs_sched_qcfg[q].cap);
  end

  // Admission field ranges
  a_admit_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_retry_admit_valid |-> int'(sched_retry_admit.slot) < NUM_SLOTS);

  // ===========================================================================
  // Formal proof properties
  // ===========================================================================

  // A slot is held by a job from its commit to its release.
  logic [NUM_SLOTS-1:0] ghost_held_q;
  logic                 ghost_commit_q;
  logic [   SLOT_W-1:0] ghost_commit_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_held_q        <= '0;
      ghost_commit_q      <= 1'b0;
      ghost_commit_slot_q <= '0;
    end else begin
      ghost_commit_q <= admit_commit;
      if (admit_commit) begin
        ghost_held_q[admit_slot] <= 1'b1;
        ghost_commit_slot_q      <= admit_slot;
      end
      if (retry_sched_release_valid) begin
        ghost_held_q[retry_sched_release_slot] <= 1'b0;
      end
    end
  end

  // No slot given twice
  a_commit_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) admit_commit |-> !ghost_held_q[admit_slot]);

  a_free_set_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free_q == ~ghost_held_q);

  // One admission per commit
  a_admit_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sched_retry_admit_valid == ghost_commit_q);

  a_admit_committed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_retry_admit_valid |-> sched_retry_admit.slot == ghost_commit_slot_q);

  logic [SLOT_CNT_W-1:0] ghost_queue_count[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ghost_queue_count[q] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ghost_held_q[s] && slot_queue_q[s] == QUEUE_W'(q)) begin
          ghost_queue_count[q] = ghost_queue_count[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_held_count
    a_queue_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) queue_held_q[q] == ghost_queue_count[q]);
  end

endmodule

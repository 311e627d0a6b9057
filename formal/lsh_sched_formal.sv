// =============================================================================
// lsh_sched_formal.sv : proof harness of slot allocation in the scheduler
// =============================================================================

module lsh_sched_formal
  import lsh_pkg::*;
#(
    parameter int ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input logic                                 regs_all_enable,
    input logic                                 regs_all_active_bank,
    input logic                                 regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                          regs_all_tbl_wr,
    input logic        [      NUM_QUEUES-1:0]   regs_sched_queue_enable,
    input lsh_qcfg_t   [      NUM_QUEUES-1:0]   regs_sched_qcfg_in,
    input logic        [                15:0]   regs_sched_quantum,
    input logic        [      NUM_QUEUES-1:0]   regs_sched_abort_set,

    // Intake
    input logic      [NUM_QUEUES-1:0] intake_sched_nonempty,
    input logic                       intake_sched_peek_ready,
    input logic                       intake_sched_head_valid,
    input lsh_desc_t                  intake_sched_head,

    // Retry sequencer
    input logic                      retry_sched_ready_valid,
    input lsh_job_ctx_t              retry_sched_ready,
    input logic                      retry_sched_release_valid,
    input logic         [SLOT_W-1:0] retry_sched_release_slot,
    input logic                      retry_sched_stop_valid,
    input logic         [SLOT_W-1:0] retry_sched_stop_slot,

    // Engines
    input logic [ENGINES-1:0]              engine_dispatch_ready_in,
    input logic [ENGINES-1:0]              engine_revoke_ack_valid_in,
    input logic [ENGINES-1:0]              engine_revoke_ack_hit_in,
    input logic [ENGINES-1:0]              engine_start_valid_in,
    input logic [ENGINES-1:0]              engine_end_valid_in,
    input logic [ENGINES-1:0][CYCLE_W-1:0] engine_end_cycles_in,

    // First-pass engine
    input logic               bf_sched_dispatch_ready,
    input logic               bf_sched_start_valid,
    input logic               bf_sched_end_valid,
    input logic [CYCLE_W-1:0] bf_sched_end_cycles,
    input lsh_jid_t           bf_sched_end_jid
);

  // ===========================================================================
  // Unit
  // ===========================================================================

  lsh_qcfg_t                     regs_sched_qcfg              [NUM_QUEUES];
  logic                          engine_sched_dispatch_ready  [   ENGINES];
  logic                          engine_sched_revoke_ack_valid[   ENGINES];
  logic                          engine_sched_revoke_ack_hit  [   ENGINES];
  logic                          engine_sched_start_valid     [   ENGINES];
  logic                          engine_sched_end_valid       [   ENGINES];
  logic         [   CYCLE_W-1:0] engine_sched_end_cycles      [   ENGINES];
  logic         [NUM_QUEUES-1:0] sched_regs_abort_done;
  logic         [SLOT_CNT_W-1:0] sched_regs_slots_used;
  logic                          sched_regs_event_valid;
  lsh_event_t                    sched_regs_event;
  logic                          sched_intake_peek_valid;
  logic         [   QUEUE_W-1:0] sched_intake_peek_queue;
  logic                          sched_intake_pop;
  logic                          sched_retry_admit_valid;
  lsh_admit_t                    sched_retry_admit;
  logic                          sched_retry_admit_abort;
  logic         [NUM_QUEUES-1:0] sched_retry_abort;
  logic                          sched_retry_drop_valid;
  logic         [    SLOT_W-1:0] sched_retry_drop_slot;
  logic                          sched_engine_dispatch_valid  [   ENGINES];
  lsh_job_ctx_t                  sched_engine_dispatch        [   ENGINES];
  logic                          sched_engine_revoke_valid    [   ENGINES];
  logic                          sched_bf_dispatch_valid;
  lsh_job_ctx_t                  sched_bf_dispatch;
  logic                          sched_bf_dispatch_stop;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_in
    assign regs_sched_qcfg[q] = regs_sched_qcfg_in[q];
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_in
    assign engine_sched_dispatch_ready[e]   = engine_dispatch_ready_in[e];
    assign engine_sched_revoke_ack_valid[e] = engine_revoke_ack_valid_in[e];
    assign engine_sched_revoke_ack_hit[e]   = engine_revoke_ack_hit_in[e];
    assign engine_sched_start_valid[e]      = engine_start_valid_in[e];
    assign engine_sched_end_valid[e]        = engine_end_valid_in[e];
    assign engine_sched_end_cycles[e]       = engine_end_cycles_in[e];
  end

  lsh_sched #(
      .NUM_ENGINES(ENGINES)
  ) u_sched (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_all_enable              (regs_all_enable),
      .regs_all_active_bank         (regs_all_active_bank),
      .regs_all_tbl_wr_valid        (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr              (regs_all_tbl_wr),
      .regs_sched_queue_enable      (regs_sched_queue_enable),
      .regs_sched_qcfg              (regs_sched_qcfg),
      .regs_sched_quantum           (regs_sched_quantum),
      .regs_sched_abort_set         (regs_sched_abort_set),
      .sched_regs_abort_done        (sched_regs_abort_done),
      .sched_regs_slots_used        (sched_regs_slots_used),
      .sched_regs_event_valid       (sched_regs_event_valid),
      .sched_regs_event             (sched_regs_event),
      .intake_sched_nonempty        (intake_sched_nonempty),
      .sched_intake_peek_valid      (sched_intake_peek_valid),
      .sched_intake_peek_queue      (sched_intake_peek_queue),
      .intake_sched_peek_ready      (intake_sched_peek_ready),
      .intake_sched_head_valid      (intake_sched_head_valid),
      .intake_sched_head            (intake_sched_head),
      .sched_intake_pop             (sched_intake_pop),
      .sched_retry_admit_valid      (sched_retry_admit_valid),
      .sched_retry_admit            (sched_retry_admit),
      .sched_retry_admit_abort      (sched_retry_admit_abort),
      .sched_retry_abort            (sched_retry_abort),
      .retry_sched_ready_valid      (retry_sched_ready_valid),
      .retry_sched_ready            (retry_sched_ready),
      .retry_sched_release_valid    (retry_sched_release_valid),
      .retry_sched_release_slot     (retry_sched_release_slot),
      .retry_sched_stop_valid       (retry_sched_stop_valid),
      .retry_sched_stop_slot        (retry_sched_stop_slot),
      .sched_retry_drop_valid       (sched_retry_drop_valid),
      .sched_retry_drop_slot        (sched_retry_drop_slot),
      .sched_engine_dispatch_valid  (sched_engine_dispatch_valid),
      .engine_sched_dispatch_ready  (engine_sched_dispatch_ready),
      .sched_engine_dispatch        (sched_engine_dispatch),
      .sched_engine_revoke_valid    (sched_engine_revoke_valid),
      .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
      .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
      .engine_sched_start_valid     (engine_sched_start_valid),
      .engine_sched_end_valid       (engine_sched_end_valid),
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .sched_bf_dispatch_valid      (sched_bf_dispatch_valid),
      .bf_sched_dispatch_ready      (bf_sched_dispatch_ready),
      .sched_bf_dispatch            (sched_bf_dispatch),
      .sched_bf_dispatch_stop       (sched_bf_dispatch_stop),
      .bf_sched_start_valid         (bf_sched_start_valid),
      .bf_sched_end_valid           (bf_sched_end_valid),
      .bf_sched_end_cycles          (bf_sched_end_cycles),
      .bf_sched_end_jid             (bf_sched_end_jid)
  );

  // ===========================================================================
  // Ghost ownership
  // ===========================================================================

  // A slot is held by a job from its commit to its release. The retry
  // sequencer sees the job one cycle after the commit.
  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] seen_q;
  logic                 commit_q;
  logic [   SLOT_W-1:0] commit_slot_q;
  logic                 first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= '0;
      seen_q        <= '0;
      commit_q      <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      commit_q <= u_sched.admit_commit;
      if (u_sched.admit_commit) begin
        held_q[u_sched.admit_slot] <= 1'b1;
        commit_slot_q              <= u_sched.admit_slot;
      end
      if (sched_retry_admit_valid) begin
        seen_q[sched_retry_admit.slot] <= 1'b1;
      end
      if (retry_sched_release_valid) begin
        held_q[retry_sched_release_slot] <= 1'b0;
        seen_q[retry_sched_release_slot] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Neighbour rules
  // ===========================================================================

  // The retry sequencer releases, readies and stops only jobs it was given,
  // releases each once, and does not ready a job already listed.
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (retry_sched_release_valid) begin
      assume (seen_q[retry_sched_release_slot]);
    end
    if (retry_sched_ready_valid) begin
      assume (seen_q[retry_sched_ready.jid.slot]);
      assume (!u_sched.on_list_q[retry_sched_ready.jid.slot]);
    end
    if (retry_sched_stop_valid) begin
      assume (seen_q[retry_sched_stop_slot]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [SLOT_CNT_W-1:0] held_count;
  logic [SLOT_CNT_W-1:0] queue_count[NUM_QUEUES];

  always_comb begin
    held_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_count[q] = '0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      held_count = held_count + SLOT_CNT_W'(held_q[s]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (held_q[s] && u_sched.slot_queue_q[s] == QUEUE_W'(q)) begin
          queue_count[q] = queue_count[q] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      // a commit takes a free slot, so no slot has two jobs
      if (u_sched.admit_commit) begin
        assert (!held_q[u_sched.admit_slot]);
      end
      assert (u_sched.slot_free_q == ~held_q);

      // each pop gives one admission, with the committed slot
      assert (sched_intake_pop == sched_retry_admit_valid);
      assert (sched_retry_admit_valid == commit_q);
      if (sched_retry_admit_valid) begin
        assert (sched_retry_admit.slot == commit_slot_q);
        assert (held_q[sched_retry_admit.slot] && !seen_q[sched_retry_admit.slot]);
      end
      assert ((seen_q & ~held_q) == '0);

      // occupancy counts
      assert (sched_regs_slots_used == held_count);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (u_sched.queue_held_q[q] == queue_count[q]);
      end
    end
  end

endmodule

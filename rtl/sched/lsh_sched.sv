// =============================================================================
// lsh_sched.sv : slot admission, ready lists and engine dispatch
// =============================================================================

module lsh_sched
  import lsh_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Reduced-build size override
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES,
    /* verilator lint_on VARHIDDEN */
    // An iteration takes at most 2 x 320 + 16 x 16 = 896 cycles, because every
    // layer can wait for all writes of the layer before it plus 16 cycles from
    // release to landed write. The 128 covers the last writes, the drain, the
    // Q FIFO flush and the report, but not a wait on the result port.
    parameter int ITER_CYCLES = 896,
    parameter int FILL_CYCLES = 128
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic                         regs_all_enable,
    input  logic                         regs_all_active_bank,
    input  logic                         regs_all_tbl_wr_valid,
    input  lsh_tbl_wr_t                  regs_all_tbl_wr,
    input  logic        [NUM_QUEUES-1:0] regs_sched_queue_enable,
    input  lsh_qcfg_t                    regs_sched_qcfg        [NUM_QUEUES],
    input  logic        [          15:0] regs_sched_quantum,
    input  logic        [NUM_QUEUES-1:0] regs_sched_abort_set,
    output logic        [NUM_QUEUES-1:0] sched_regs_abort_done,
    output logic        [SLOT_CNT_W-1:0] sched_regs_slots_used,
    output logic                         sched_regs_event_valid,
    output lsh_event_t                   sched_regs_event,

    // Intake
    input  logic      [NUM_QUEUES-1:0] intake_sched_nonempty,
    output logic                       sched_intake_peek_valid,
    output logic      [   QUEUE_W-1:0] sched_intake_peek_queue,
    input  logic                       intake_sched_peek_ready,
    input  logic                       intake_sched_head_valid,
    input  lsh_desc_t                  intake_sched_head,
    output logic                       sched_intake_pop,

    // Retry sequencer
    output logic                          sched_retry_admit_valid,
    output lsh_admit_t                    sched_retry_admit,
    output logic                          sched_retry_admit_abort,
    output logic         [NUM_QUEUES-1:0] sched_retry_abort,
    input  logic                          retry_sched_ready_valid,
    input  lsh_job_ctx_t                  retry_sched_ready,
    input  logic                          retry_sched_release_valid,
    input  logic         [    SLOT_W-1:0] retry_sched_release_slot,
    input  logic                          retry_sched_stop_valid,
    input  logic         [    SLOT_W-1:0] retry_sched_stop_slot,
    output logic                          sched_retry_drop_valid,
    output logic         [    SLOT_W-1:0] sched_retry_drop_slot,

    // Engines
    output logic                       sched_engine_dispatch_valid  [NUM_ENGINES],
    input  logic                       engine_sched_dispatch_ready  [NUM_ENGINES],
    output lsh_job_ctx_t               sched_engine_dispatch        [NUM_ENGINES],
    output logic                       sched_engine_revoke_valid    [NUM_ENGINES],
    input  logic                       engine_sched_revoke_ack_valid[NUM_ENGINES],
    input  logic                       engine_sched_revoke_ack_hit  [NUM_ENGINES],
    input  logic                       engine_sched_start_valid     [NUM_ENGINES],
    input  logic                       engine_sched_end_valid       [NUM_ENGINES],
    input  logic         [CYCLE_W-1:0] engine_sched_end_cycles      [NUM_ENGINES],

    // First-pass engine
    output logic                       sched_bf_dispatch_valid,
    input  logic                       bf_sched_dispatch_ready,
    output lsh_job_ctx_t               sched_bf_dispatch,
    output logic                       sched_bf_dispatch_stop,
    input  logic                       bf_sched_start_valid,
    input  logic                       bf_sched_end_valid,
    input  logic         [CYCLE_W-1:0] bf_sched_end_cycles,
    input  lsh_jid_t                   bf_sched_end_jid
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================

  localparam int UNUSED_W = SLOT_CNT_W + QUEUE_W;
  localparam int CREDIT_W = 8 + 16;

  // one-hot admission states
  localparam int ADMIT_STATE_W = 3;
  localparam logic [ADMIT_STATE_W-1:0] ADMIT_IDLE = 3'b001;
  localparam logic [ADMIT_STATE_W-1:0] ADMIT_WAIT = 3'b010;
  localparam logic [ADMIT_STATE_W-1:0] ADMIT_POP = 3'b100;

  // ===========================================================================
  // Slot and queue bookkeeping
  // ===========================================================================

  logic [ NUM_SLOTS-1:0] slot_free_q;
  logic [   QUEUE_W-1:0] slot_queue_q     [ NUM_SLOTS];
  logic [SLOT_CNT_W-1:0] slots_used_q;
  logic [SLOT_CNT_W-1:0] queue_held_q     [NUM_QUEUES];
  logic [SLOT_CNT_W-1:0] queue_unused_q   [NUM_QUEUES];
  logic [  UNUSED_W-1:0] total_unused_q;
  logic [NUM_QUEUES-1:0] queue_aborting_q;
  logic [           1:0] release_recent_q;

  logic                  admit_commit;
  logic [    SLOT_W-1:0] admit_slot;
  logic                  free_any;
  logic [SLOT_CNT_W-1:0] free_count;
  logic                  release_valid;
  logic [   QUEUE_W-1:0] release_queue;

  assign release_valid = retry_sched_release_valid;
  assign release_queue = slot_queue_q[retry_sched_release_slot];
  assign free_count = SLOT_CNT_W'(NUM_SLOTS) - slots_used_q;
  assign free_any = |slot_free_q;

  // lowest free slot
  always_comb begin
    admit_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_q[s]) begin
        admit_slot = SLOT_W'(s);
      end
    end
  end

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q  <= '1;
      slots_used_q <= '0;
    end else begin
      if (admit_commit || release_valid) begin
        slots_used_q <= slots_used_q + SLOT_CNT_W'(admit_commit) - SLOT_CNT_W'(release_valid);
      end
      if (release_valid) begin
        slot_free_q[retry_sched_release_slot] <= 1'b1;
      end
      if (admit_commit) begin
        slot_free_q[admit_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_queue_q[s] <= '0;
      end
    end else if (admit_commit) begin
      slot_queue_q[admit_slot] <= sched_intake_peek_queue;
    end
  end

  // Queue holdings and reservations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_held_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ((admit_commit && sched_intake_peek_queue == QUEUE_W'(q))
            != (release_valid && release_queue == QUEUE_W'(q))) begin
          if (admit_commit && sched_intake_peek_queue == QUEUE_W'(q)) begin
            queue_held_q[q] <= queue_held_q[q] + 1'b1;
          end else begin
            queue_held_q[q] <= queue_held_q[q] - 1'b1;
          end
        end
      end
    end
  end

  // The reservation total is registered, so it trails a release by up to two
  // cycles. Admission counts those releases as still held to stay on the safe
  // side of the reservations.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_unused_q[q] <= '0;
      end
      total_unused_q   <= '0;
      release_recent_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (regs_sched_queue_enable[q] && !queue_aborting_q[q]
            && regs_sched_qcfg[q].reservation > queue_held_q[q]) begin
          queue_unused_q[q] <= regs_sched_qcfg[q].reservation - queue_held_q[q];
        end else begin
          queue_unused_q[q] <= '0;
        end
      end
      total_unused_q   <= unused_sum(queue_unused_q);
      release_recent_q <= {release_recent_q[0], release_valid};
    end
  end

  function automatic logic [UNUSED_W-1:0] unused_sum(
      input logic [SLOT_CNT_W-1:0] unused[NUM_QUEUES]);
    logic [UNUSED_W-1:0] sum;
    sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sum = sum + UNUSED_W'(unused[q]);
    end
    return sum;
  endfunction

  assign sched_regs_slots_used = slots_used_q;

  // ===========================================================================
  // Admission rule
  // ===========================================================================

  logic [  UNUSED_W-1:0] others_unused  [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] queue_admit_ok;
  logic [NUM_QUEUES-1:0] queue_drain_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      others_unused[q] = total_unused_q - UNUSED_W'(queue_unused_q[q])
          + UNUSED_W'(release_recent_q[0]) + UNUSED_W'(release_recent_q[1]);
      queue_admit_ok[q] = regs_all_enable && regs_sched_queue_enable[q]
          && !queue_aborting_q[q] && free_any
          && queue_held_q[q] < regs_sched_qcfg[q].cap
          && (queue_held_q[q] < regs_sched_qcfg[q].reservation
              || UNUSED_W'(free_count) > others_unused[q]);
      queue_drain_ok[q] = queue_aborting_q[q] && free_any;
    end
  end

  // ===========================================================================
  // Admission peek and commit
  // ===========================================================================

  logic [ADMIT_STATE_W-1:0] admit_state_q;
  logic [ADMIT_STATE_W-1:0] admit_state_next;
  logic                     admit_state_illegal;
  logic [      QUEUE_W-1:0] peek_queue_q;
  logic                     pop_recent_q;
  logic [   NUM_QUEUES-1:0] peek_request;
  logic [   NUM_QUEUES-1:0] queue_open_q;
  logic                     peek_grant_valid;
  logic [      QUEUE_W-1:0] peek_grant_queue;
  logic                     peek_fire;
  logic                     admit_drain;

  lsh_fsm_check #(
      .WIDTH(ADMIT_STATE_W)
  ) u_admit_state_check (
      .state  (admit_state_q),
      .illegal(admit_state_illegal)
  );

  // The peek works from last cycle's admission rule to keep the rule off the
  // peek path. The commit checks the rule again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_open_q <= '0;
    end else begin
      queue_open_q <= queue_admit_ok | queue_drain_ok;
    end
  end

  // The intake shows a pop in its nonempty flags one cycle late, so the
  // popped queue sits out the cycle after the pop. The pop flop marks that
  // cycle rather than the POP state, which an upset can lose.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      peek_request[q] = intake_sched_nonempty[q] && queue_open_q[q]
          && !(pop_recent_q && peek_queue_q == QUEUE_W'(q));
    end
  end

  lsh_sched_rr #(
      .N(NUM_QUEUES)
  ) u_peek_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (peek_request),
      .advance    (peek_fire),
      .grant_valid(peek_grant_valid),
      .grant_index(peek_grant_queue)
  );

  assign sched_intake_peek_valid = (admit_state_q == ADMIT_IDLE) && peek_grant_valid;
  assign sched_intake_peek_queue = (admit_state_q == ADMIT_IDLE) ? peek_grant_queue : peek_queue_q;
  assign peek_fire = sched_intake_peek_valid && intake_sched_peek_ready;

  // Commit check
  assign admit_drain = queue_drain_ok[peek_queue_q];
  assign admit_commit = (admit_state_q == ADMIT_WAIT) && intake_sched_head_valid
      && (queue_admit_ok[peek_queue_q] || admit_drain);

  always_comb begin
    admit_state_next = admit_state_q;
    unique case (admit_state_q)
      ADMIT_IDLE: begin
        if (peek_fire) begin
          admit_state_next = ADMIT_WAIT;
        end
      end
      ADMIT_WAIT: begin
        if (admit_commit) begin
          admit_state_next = ADMIT_POP;
        end else if (intake_sched_head_valid) begin
          admit_state_next = ADMIT_IDLE;
        end
      end
      ADMIT_POP: begin
        admit_state_next = ADMIT_IDLE;
      end
      default: begin
        admit_state_next = ADMIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_state_q <= ADMIT_IDLE;
      peek_queue_q  <= '0;
      pop_recent_q  <= 1'b0;
    end else begin
      if (admit_state_illegal) begin
        admit_state_q <= ADMIT_IDLE;
      end else begin
        admit_state_q <= admit_state_next;
      end
      if (peek_fire) begin
        peek_queue_q <= peek_grant_queue;
      end
      pop_recent_q <= sched_intake_pop;
    end
  end

  // Admission message and pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_retry_admit_valid <= 1'b0;
      sched_retry_admit_abort <= 1'b0;
      sched_intake_pop        <= 1'b0;
      sched_retry_admit       <= '0;
    end else begin
      sched_retry_admit_valid <= admit_commit;
      sched_intake_pop        <= admit_commit;
      if (admit_commit) begin
        sched_retry_admit_abort <= admit_drain;
        sched_retry_admit.slot  <= admit_slot;
        sched_retry_admit.bank  <= regs_all_active_bank;
        sched_retry_admit.desc  <= intake_sched_head;
      end
    end
  end

  // ===========================================================================
  // Queue abort
  // ===========================================================================

  logic [NUM_QUEUES-1:0] abort_finished;

  // Abort completion
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_finished[q] = queue_aborting_q[q] && !intake_sched_nonempty[q]
          && queue_held_q[q] == '0
          && !(admit_state_q != ADMIT_IDLE && peek_queue_q == QUEUE_W'(q))
          && !(pop_recent_q && peek_queue_q == QUEUE_W'(q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_aborting_q      <= '0;
      sched_regs_abort_done <= '0;
    end else begin
      queue_aborting_q      <= (queue_aborting_q & ~abort_finished) | regs_sched_abort_set;
      sched_regs_abort_done <= abort_finished & ~regs_sched_abort_set;
    end
  end

  assign sched_retry_abort = queue_aborting_q;

  // ===========================================================================
  // Ready lists
  // ===========================================================================

  logic         [    SLOT_W-1:0] list_head_q           [NUM_QUEUES];
  logic         [NUM_QUEUES-1:0] list_valid_q;
  logic         [ NUM_SLOTS-1:0] cancelled_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker
  logic         [    SLOT_W-1:0] list_tail_q           [NUM_QUEUES];
  logic         [ NUM_SLOTS-1:0] on_list_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          pop_valid;
  logic         [   QUEUE_W-1:0] pop_queue;
  logic         [    SLOT_W-1:0] pop_slot;
  logic                          pop_is_drop;
  lsh_job_ctx_t                  ctx_rdata;
  logic                          revoke_wait;
  logic                          revoke_restore_valid;
  logic         [   QUEUE_W-1:0] revoke_restore_queue;
  logic         [    SLOT_W-1:0] revoke_restore_slot;
  logic                          revoke_restore_cancel;

  lsh_sched_lists u_lists (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .retry_sched_ready_valid(retry_sched_ready_valid),
      .retry_sched_ready      (retry_sched_ready),
      .retry_sched_stop_valid (retry_sched_stop_valid),
      .retry_sched_stop_slot  (retry_sched_stop_slot),
      .pop_valid              (pop_valid),
      .pop_queue              (pop_queue),
      .pop_is_drop            (pop_is_drop),
      .pop_slot               (pop_slot),
      .ctx_rdata              (ctx_rdata),
      .revoke_restore_valid   (revoke_restore_valid),
      .revoke_restore_queue   (revoke_restore_queue),
      .revoke_restore_slot    (revoke_restore_slot),
      .revoke_restore_cancel  (revoke_restore_cancel),
      .list_valid             (list_valid_q),
      .list_head              (list_head_q),
      .list_tail              (list_tail_q),
      .on_list                (on_list_q),
      .cancelled              (cancelled_q)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  logic [NUM_QUEUES-1:0] dispatch_request;
  logic [NUM_QUEUES-1:0] drop_request;
  logic [   QUEUE_W-1:0] dispatch_grant_queue;
  logic                  drop_any;
  logic [   QUEUE_W-1:0] drop_queue;
  logic                  dispatch_fire;
  logic [  CREDIT_W-1:0] queue_credit         [ NUM_QUEUES];
  logic [  CREDIT_W-1:0] queue_credit_max;
  logic                  fp_push_valid;
  logic                  fp_drop_valid;
  logic [    SLOT_W-1:0] fp_drop_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker
  logic [NUM_QUEUES-1:0] fp_listed;
  logic [           1:0] fp_held_count;
  logic                  revoke_hit_valid     [NUM_ENGINES];
  logic                  revoke_for_stop;
  logic [   QUEUE_W-1:0] engine_active_queue  [NUM_ENGINES];
  logic [   QUEUE_W-1:0] engine_loaded_queue  [NUM_ENGINES];
  logic                  engine_loaded_cross  [NUM_ENGINES];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      dispatch_request[q] = list_valid_q[q] && !cancelled_q[list_head_q[q]];
      drop_request[q]     = list_valid_q[q] && cancelled_q[list_head_q[q]];
    end
  end

  always_comb begin
    drop_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (drop_request[q]) begin
        drop_queue = QUEUE_W'(q);
      end
    end
  end

  // Pops wait out the cycle of a revoke answer, which may restore a head.
  assign drop_any = |drop_request && !revoke_wait;

  lsh_sched_engines #(
      .NUM_ENGINES(NUM_ENGINES),
      .ITER_CYCLES(ITER_CYCLES),
      .FILL_CYCLES(FILL_CYCLES)
  ) u_engines (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_all_active_bank         (regs_all_active_bank),
      .regs_all_tbl_wr_valid        (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr              (regs_all_tbl_wr),
      .regs_sched_qcfg              (regs_sched_qcfg),
      .regs_sched_quantum           (regs_sched_quantum),
      .queue_backlog                (dispatch_request),
      .queue_listed                 (list_valid_q),
      .drop_any                     (drop_any),
      .pop_slot                     (pop_slot),
      .ctx_rdata                    (ctx_rdata),
      .dispatch_fire                (dispatch_fire),
      .dispatch_grant_queue         (dispatch_grant_queue),
      .revoke_wait                  (revoke_wait),
      .revoke_restore_valid         (revoke_restore_valid),
      .revoke_restore_queue         (revoke_restore_queue),
      .revoke_restore_slot          (revoke_restore_slot),
      .revoke_restore_cancel        (revoke_restore_cancel),
      .queue_credit                 (queue_credit),
      .queue_credit_max             (queue_credit_max),
      .retry_sched_stop_valid       (retry_sched_stop_valid),
      .retry_sched_stop_slot        (retry_sched_stop_slot),
      .sched_engine_dispatch_valid  (sched_engine_dispatch_valid),
      .engine_sched_dispatch_ready  (engine_sched_dispatch_ready),
      .sched_engine_dispatch        (sched_engine_dispatch),
      .sched_engine_revoke_valid    (sched_engine_revoke_valid),
      .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
      .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
      .engine_sched_start_valid     (engine_sched_start_valid),
      .engine_sched_end_valid       (engine_sched_end_valid),
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .revoke_hit_valid             (revoke_hit_valid),
      .revoke_for_stop              (revoke_for_stop),
      .engine_active_queue          (engine_active_queue),
      .engine_loaded_queue          (engine_loaded_queue),
      .engine_loaded_cross          (engine_loaded_cross)
  );

  // Ready-list pop
  assign pop_is_drop = drop_any;
  assign pop_valid   = drop_any || dispatch_fire;
  assign pop_queue   = drop_any ? drop_queue : dispatch_grant_queue;

  // The min-sum lists drop first, and a first-pass drop takes the port
  // when they leave it free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_retry_drop_valid <= 1'b0;
      sched_retry_drop_slot  <= '0;
    end else begin
      sched_retry_drop_valid <= drop_any || fp_drop_valid;
      if (drop_any) begin
        sched_retry_drop_slot <= pop_slot;
      end else if (fp_drop_valid) begin
        sched_retry_drop_slot <= fp_drop_slot;
      end
    end
  end

  // ===========================================================================
  // First-pass dispatch
  // ===========================================================================

  assign fp_push_valid = retry_sched_ready_valid && retry_sched_ready.first_pass;

  lsh_sched_fp u_fp (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_all_tbl_wr_valid    (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr          (regs_all_tbl_wr),
      .regs_all_active_bank     (regs_all_active_bank),
      .queue_credit             (queue_credit),
      .queue_credit_max         (queue_credit_max),
      .push_valid               (fp_push_valid),
      .push_ctx                 (retry_sched_ready),
      .retry_sched_stop_valid   (retry_sched_stop_valid),
      .retry_sched_stop_slot    (retry_sched_stop_slot),
      .retry_sched_release_valid(retry_sched_release_valid),
      .retry_sched_release_slot (retry_sched_release_slot),
      .drop_blocked             (drop_any),
      .drop_valid               (fp_drop_valid),
      .drop_slot                (fp_drop_slot),
      .sched_bf_dispatch_valid  (sched_bf_dispatch_valid),
      .bf_sched_dispatch_ready  (bf_sched_dispatch_ready),
      .sched_bf_dispatch        (sched_bf_dispatch),
      .sched_bf_dispatch_stop   (sched_bf_dispatch_stop),
      .bf_sched_start_valid     (bf_sched_start_valid),
      .bf_sched_end_valid       (bf_sched_end_valid),
      .bf_sched_end_cycles      (bf_sched_end_cycles),
      .bf_sched_end_jid         (bf_sched_end_jid),
      .fp_listed                (fp_listed),
      .fp_held_count            (fp_held_count)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  // The scheduler's only event is its admission FSM leaving its encodings.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_event_valid <= 1'b0;
    end else begin
      sched_regs_event_valid <= admit_state_illegal;
    end
  end

  assign sched_regs_event = '{unit: UNIT_SCHED, slot: '0, code: EV_FSM_ILLEGAL};

endmodule

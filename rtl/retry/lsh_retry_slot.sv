// =============================================================================
// lsh_retry_slot.sv : next state of one job-table slot
// =============================================================================

module lsh_retry_slot
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
#(
    parameter int SLOT = 0
) (
    input  slot_state_t state_q,
    output slot_state_t state_next,
    output logic        expire,
    output logic        fault_event,
    output logic        lost,

    // Registers and time
    input logic [WATCHDOG_W-1:0] now_q,
    input logic [          31:0] regs_retry_watchdog,

    // Admission and abort
    input logic                         sched_retry_admit_valid,
    input lsh_admit_t                   sched_retry_admit,
    input logic                         sched_retry_admit_abort,
    input logic       [STAGE_CNT_W-1:0] admit_length,
    input logic       [ NUM_QUEUES-1:0] sched_retry_abort,

    // History cache answer
    input logic                     hcache_lookup_valid,
    input logic [       SLOT_W-1:0] hcache_lookup_slot,
    input logic                     hcache_lookup_hit,
    input logic [      STAGE_W-1:0] hcache_lookup_stage,
    input logic [READ_OFFSET_W-1:0] hcache_lookup_offset,

    // Stage issue
    input logic                   issue_pick_valid,
    input logic [     SLOT_W-1:0] issue_pick_slot,
    input logic                   issue_stage_valid,
    input logic [     SLOT_W-1:0] issue_stage_slot,
    input logic [    EPOCH_W-1:0] issue_stage_epoch,
    input logic [     MASK_W-1:0] issue_stage_mask,
    input logic [LLR_TABLE_W-1:0] issue_stage_llr_table,
    input logic                   issue_fault_valid,
    input logic [     SLOT_W-1:0] issue_fault_slot,
    input logic [     MASK_W-1:0] issue_fault_unsent,

    // Sense, decode and verdict
    input logic                         assembler_retry_pkt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the epoch of a packet report is used here.
    input lsh_pkt_report_t              assembler_retry_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         assembler_retry_done_valid,
    input lsh_sense_done_t              assembler_retry_done,
    input logic                         result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The histogram and cycle count are used elsewhere.
    input lsh_dec_result_t              result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         output_retry_verdict_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // begun concerns rebuilt writes only
    input lsh_verdict_t                 output_retry_verdict,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         sched_retry_drop_valid,
    input logic            [SLOT_W-1:0] sched_retry_drop_slot,

    // Work handed on
    input logic              ready_pick_fire,
    input logic [SLOT_W-1:0] ready_pick_slot,
    input logic              stop_pick_fire,
    input logic [SLOT_W-1:0] stop_pick_slot,
    input logic              clear_pick_fire,
    input logic [SLOT_W-1:0] clear_pick_slot,
    input logic              end_pick_fire,
    input logic [SLOT_W-1:0] end_pick_slot,
    input logic              output_retry_end_done_valid,
    input logic [SLOT_W-1:0] output_retry_end_done_slot,
    input logic              release_pick_valid,
    input logic [SLOT_W-1:0] release_pick_slot
);

  localparam logic [SLOT_W-1:0] SLOT_ID = SLOT_W'(SLOT);

  // ===========================================================================
  // Slot-state functions
  // ===========================================================================

  function automatic slot_state_t end_job(input slot_state_t state, input lsh_status_e status);
    slot_state_t next;
    next = state;
    if (!state.ended) begin
      if (state.phase == PH_SENSE) begin
        next.clear_pending = 1'b1;
      end
      next.phase         = PH_ENDED;
      next.ended         = 1'b1;
      next.end_pending   = 1'b1;
      next.record_done   = 1'b0;
      next.ready_pending = 1'b0;
      next.armed         = 1'b0;
      next.end_status    = status;
    end
    return next;
  endfunction

  // A control fault restarts the stage once and ends the job the second time.
  function automatic slot_state_t fault_job(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.ended) begin
      next.phase = PH_ENDED;
    end else if (state.fault_seen || state.stop_pending) begin
      next = end_job(state, state.stop_pending ? state.stop_status : ST_CTRL_FAULT);
    end else begin
      if (state.phase == PH_SENSE) begin
        next.clear_pending = 1'b1;
      end
      next.fault_seen    = 1'b1;
      next.ready_pending = 1'b0;
      next.phase         = PH_START;
    end
    return next;
  endfunction

  // Next stage after a decode
  function automatic slot_state_t next_stage(input slot_state_t state, input lsh_status_e status);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else if (state.decodes >= state.length) begin
      next = end_job(state, status);
    end else begin
      if (STAGE_CNT_W'(state.stage) + 1'b1 >= state.length) begin
        next.stage = '0;
      end else begin
        next.stage = state.stage + 1'b1;
      end
      next.phase = PH_START;
    end
    return next;
  endfunction

  // A failed first pass starts the walk at the start stage, with all its
  // reads and a new epoch.
  function automatic slot_state_t walk_after_first_pass(input slot_state_t state);
    slot_state_t next;
    next = state;
    next.first_pass = 1'b0;
    next.iterations = '0;
    if (state.stop_pending) begin
      next = end_job(next, state.stop_status);
    end else begin
      next.phase = PH_START;
    end
    return next;
  endfunction

  function automatic slot_state_t stop_job(input slot_state_t state, input lsh_status_e status);
    slot_state_t next;
    next = state;
    if (!state.ended && !state.stop_pending && state.phase != PH_IDLE) begin
      next.stop_pending = 1'b1;
      next.stop_status  = status;
    end
    return next;
  endfunction

  // Called-back job
  function automatic slot_state_t resume_job(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else begin
      next.phase = PH_START;
    end
    return next;
  endfunction

  // A dead phase is rebuilt from the units that hold the job, and a held job
  // is called back or waits for its verdict, so no job runs twice. A second
  // fault stops the job as a queue abort would.
  function automatic slot_state_t recover_job(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.ended) begin
      next.phase = PH_ENDED;
    end else if (state.engine_held || state.output_held) begin
      next.ready_pending = 1'b0;
      if (state.fault_seen || state.stop_pending) begin
        next = stop_job(state, ST_CTRL_FAULT);
        next.phase = state.output_held ? PH_VERDICT : PH_QUEUED;
      end else begin
        next.fault_seen = 1'b1;
        next.phase = state.output_held ? PH_VERDICT : PH_RECOVER;
      end
    end else begin
      next = fault_job(state);
    end
    return next;
  endfunction

  // ===========================================================================
  // Phase check
  // ===========================================================================

  logic phase_dead;
  logic first_pass_split;
  logic first_pass_vote;
  logic phase_illegal;

  lsh_fsm_check #(
      .WIDTH(PHASE_W)
  ) u_phase_check (
      .state  (state_q.phase),
      .illegal(phase_dead)
  );

  // The first-pass flag is held three times and counts as part of the
  // phase. A disagreement is handled as a dead phase, with the majority kept.
  assign first_pass_split = (state_q.first_pass_copy != {2{state_q.first_pass}});
  assign first_pass_vote = first_pass_of(state_q);
  assign phase_illegal = phase_dead || first_pass_split;

  // ===========================================================================
  // Decisions, in the order the events apply
  // ===========================================================================

  slot_state_t state;
  logic        deadline_hit;

  assign deadline_hit = now_q == state_q.deadline;

  always_comb begin
    state = state_q;

    expire = state.armed && deadline_hit && !phase_illegal;
    lost = state.lost_armed && deadline_hit && state.ended && state.outstanding != '0;
    fault_event = phase_illegal
        || (issue_fault_valid && issue_fault_slot == SLOT_ID
            && (state.phase == PH_ISSUE || issue_fault_unsent != '0));

    // dead phase
    // A dead phase of a free slot goes back to idle. In an owned slot the
    // expectation is cleared as well, because the phase it left is unknown.
    state.first_pass = first_pass_vote;
    if (phase_illegal && !state.owned) begin
      state.phase = PH_IDLE;
    end else if (phase_illegal) begin
      state = recover_job(state);
      state.clear_pending = 1'b1;
    end

    // Pending stop with no holder
    if (state.stop_pending && !state.ended) begin
      if (state.phase == PH_START || state.phase == PH_SENSE
          || (state.phase == PH_QUEUED && state.ready_pending)) begin
        state = end_job(state, state.stop_status);
      end
    end

    // admission
    if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_ID) begin
      state.phase          = PH_START;
      state.owned          = 1'b1;
      state.ended          = 1'b0;
      state.end_pending    = 1'b0;
      state.record_done    = 1'b0;
      state.ready_pending  = 1'b0;
      state.clear_pending  = 1'b0;
      state.stop_pending   = 1'b0;
      state.stop_sent      = 1'b0;
      state.engine_held    = 1'b0;
      state.output_held    = 1'b0;
      state.parity_seen    = 1'b0;
      state.fault_seen     = 1'b0;
      state.stop_status    = ST_ABORTED;
      state.end_status     = ST_OK;
      state.stage          = '0;
      state.length         = admit_length;
      state.decodes        = '0;
      state.stalls         = '0;
      state.iterations     = '0;
      state.last_stage     = '0;
      state.llr_table      = '0;
      state.tracked_offset = '0;
      state.tag            = sched_retry_admit.desc.tag;
      state.job_queue      = sched_retry_admit.desc.queue;
      state.profile        = sched_retry_admit.desc.profile;
      state.page_type      = sched_retry_admit.desc.page_type;
      state.bank           = sched_retry_admit.bank;
      state.armed          = regs_retry_watchdog != '0;
      state.lookup_pending = 1'b1;
      state.lost_armed     = 1'b0;
      state.quarantined    = 1'b0;
      state.first_pass     = sched_retry_admit.desc.opcode == DESC_OP_FIRST_PASS;
      state.fp_ran         = 1'b0;
      state.fp_decoded     = 1'b0;
      state.deadline       = now_q + regs_retry_watchdog;
      if (sched_retry_admit_abort) begin
        state = end_job(state, ST_ABORTED);
      end
    end

    // History cache answer
    if (hcache_lookup_valid && hcache_lookup_slot == SLOT_ID && state.lookup_pending) begin
      state.lookup_pending = 1'b0;
      if (hcache_lookup_hit) begin
        state.tracked_offset = hcache_lookup_offset;
        if (STAGE_CNT_W'(hcache_lookup_stage) >= state.length) begin
          state.stage = STAGE_W'(state.length - 1'b1);
        end else begin
          state.stage = hcache_lookup_stage;
        end
      end
    end

    // stage issue
    if (issue_pick_valid && issue_pick_slot == SLOT_ID) begin
      state.phase = PH_ISSUE;
    end
    // A slot that left the issue phase early still owns the reads that
    // go out, and its expectation is cleared behind them.
    if (issue_stage_valid && issue_stage_slot == SLOT_ID) begin
      state.epoch       = issue_stage_epoch;
      state.outstanding = state.outstanding + READS_W'($countones(issue_stage_mask));
      state.llr_table   = issue_stage_llr_table;
      if (state.phase == PH_ISSUE) begin
        state.phase = PH_SENSE;
      end else begin
        state.clear_pending = 1'b1;
      end
    end
    if (issue_fault_valid && issue_fault_slot == SLOT_ID
        && (state.phase == PH_ISSUE || issue_fault_unsent != '0)) begin
      state.outstanding = state.outstanding - READS_W'($countones(issue_fault_unsent));
      state = fault_job(state);
    end

    // Returned reads
    if (assembler_retry_pkt_valid && assembler_retry_pkt.jid.slot == SLOT_ID
        && assembler_retry_pkt.jid.epoch == state.epoch && state.outstanding != '0) begin
      state.outstanding = state.outstanding - 1'b1;
    end

    // sense done
    if (assembler_retry_done_valid && assembler_retry_done.jid.slot == SLOT_ID
        && assembler_retry_done.jid.epoch == state.epoch && state.phase == PH_SENSE) begin
      if (assembler_retry_done.fault) begin
        state = fault_job(state);
      end else if (assembler_retry_done.error) begin
        state = end_job(state, ST_SENSE_ERROR);
      end else begin
        state.phase         = PH_QUEUED;
        state.ready_pending = 1'b1;
      end
    end

    // Decode result
    if (result_valid && result.jid.slot == SLOT_ID && result.jid.epoch == state.epoch
        && (state.phase == PH_QUEUED || state.phase == PH_RECOVER)) begin
      state.engine_held = 1'b0;
      if (result.aborted && state.phase == PH_RECOVER) begin
        state = resume_job(state);
      end else if (result.aborted) begin
        state = end_job(state, state.stop_pending ? state.stop_status : ST_ABORTED);
      end else if (result.fault) begin
        if (state.stop_pending || state.fault_seen) begin
          state = fault_job(state);
        end else begin
          state.fault_seen    = 1'b1;
          state.ready_pending = 1'b1;
        end
      end else if (result.parity_error) begin
        if (state.stop_pending) begin
          state = end_job(state, state.stop_status);
        end else if (state.parity_seen) begin
          state = end_job(state, ST_BUF_PARITY);
        end else begin
          state.parity_seen = 1'b1;
          state.phase       = PH_START;
        end
      end else if (state.first_pass) begin
        // A first-pass decode is never counted among the decodes.
        state.fp_ran = 1'b1;
        if (result.converged) begin
          state.iterations  = result.iterations;
          state.phase       = PH_VERDICT;
          state.output_held = 1'b1;
        end else begin
          state = walk_after_first_pass(state);
        end
      end else begin
        // A stalled decode has failed, whatever its converged flag says.
        state.decodes    = state.decodes + 1'b1;
        state.stalls     = state.stalls + STAGE_CNT_W'(result.stalled);
        state.iterations = result.iterations;
        state.last_stage = state.stage;
        if (result.converged && !result.stalled) begin
          state.phase       = PH_VERDICT;
          state.output_held = 1'b1;
        end else begin
          state = next_stage(state, ST_UNCORRECTABLE);
        end
      end
    end

    // verdict of a converged decode
    if (output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_ID
        && output_retry_verdict.jid.epoch == state.epoch && state.phase == PH_VERDICT) begin
      state.output_held = 1'b0;
      if (state.first_pass) begin
        unique case (output_retry_verdict.verdict)
          VERDICT_OK: begin
            state.fp_decoded = 1'b1;
            state = end_job(state, ST_OK);
          end
          VERDICT_DMA: begin
            state.fp_decoded = 1'b1;
            state = end_job(state, ST_DMA_ERROR);
          end
          default: state = walk_after_first_pass(state);
        endcase
      end else begin
        unique case (output_retry_verdict.verdict)
          VERDICT_OK:  state = end_job(state, ST_OK);
          VERDICT_DMA: state = end_job(state, ST_DMA_ERROR);
          default:     state = next_stage(state, ST_CRC_MISMATCH);
        endcase
      end
    end

    // Stopped entry dropped
    if (sched_retry_drop_valid && sched_retry_drop_slot == SLOT_ID
        && state.phase == PH_RECOVER) begin
      state.engine_held = 1'b0;
      state = resume_job(state);
    end else if (sched_retry_drop_valid && sched_retry_drop_slot == SLOT_ID
        && state.phase == PH_QUEUED && state.stop_pending) begin
      state.engine_held = 1'b0;
      state = end_job(state, state.stop_status);
    end

    // watchdog and queue abort
    if (expire) begin
      state.armed = 1'b0;
      state = stop_job(state, ST_TIMEOUT);
    end
    if (sched_retry_abort[state.job_queue]) begin
      state = stop_job(state, ST_ABORTED);
    end

    // work handed on
    if (ready_pick_fire && ready_pick_slot == SLOT_ID) begin
      state.ready_pending = 1'b0;
      state.engine_held   = 1'b1;
      state.stop_sent     = 1'b0;
    end
    if (stop_pick_fire && stop_pick_slot == SLOT_ID) begin
      state.stop_sent = 1'b1;
    end
    if (clear_pick_fire && clear_pick_slot == SLOT_ID) begin
      state.clear_pending = 1'b0;
    end
    if (end_pick_fire && end_pick_slot == SLOT_ID) begin
      state.end_pending = 1'b0;
    end
    if (output_retry_end_done_valid && output_retry_end_done_slot == SLOT_ID && state.ended) begin
      state.record_done = 1'b1;
    end
    // A slot with a lost read is kept until reset.
    if (lost) begin
      state.lost_armed  = 1'b0;
      state.quarantined = 1'b1;
    end
    if (state.ended && !state_q.ended) begin
      state.lost_armed = 1'b1;
      state.deadline   = now_q + WATCHDOG_W'(LOST_CYCLES);
    end

    if (release_pick_valid && release_pick_slot == SLOT_ID) begin
      state.phase      = PH_IDLE;
      state.ended      = 1'b0;
      state.owned      = 1'b0;
      state.lost_armed = 1'b0;
    end

    state.first_pass_copy = {2{state.first_pass}};
    state_next = state;
  end

endmodule

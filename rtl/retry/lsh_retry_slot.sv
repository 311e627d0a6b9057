// =============================================================================
// lsh_retry_slot.sv : next state of one job-table slot
// =============================================================================

module lsh_retry_slot
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
  import lsh_retry_slot_pkg::*;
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
    input logic                     issue_pick_valid,
    input logic [       SLOT_W-1:0] issue_pick_slot,
    input logic                     issue_stage_valid,
    input logic [       SLOT_W-1:0] issue_stage_slot,
    input logic [SENSE_EPOCH_W-1:0] issue_stage_epoch,
    input logic [       MASK_W-1:0] issue_stage_mask,
    input logic [  LLR_TABLE_W-1:0] issue_stage_llr_table,
    input logic                     issue_fault_valid,
    input logic [       SLOT_W-1:0] issue_fault_slot,
    input logic [       MASK_W-1:0] issue_fault_unsent,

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
    input logic [SLOT_W-1:0] release_pick_slot,

    // Rebuild
    input  logic          [WATCHDOG_W-1:0] rebuild_deadline,
    /* verilator lint_off UNUSEDSIGNAL */
    // The counts for the record are not used here.
    input  owner_ctx_t                     owner,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rebuild_step_t                  rebuild_step,
    input  logic                           output_retry_rb_fault_valid,
    input  logic                           output_retry_rb_fault_begun,
    output logic                           member_counted,
    output logic                           member_matched
);

  localparam logic [SLOT_W-1:0] SLOT_ID = SLOT_W'(SLOT);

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

  logic rebuild_illegal;

  lsh_fsm_check #(
      .WIDTH(RB_STATE_W)
  ) u_rebuild_check (
      .state  (state_q.rb_state),
      .illegal(rebuild_illegal)
  );

  // ===========================================================================
  // Decisions, in the order the events apply
  // ===========================================================================

  slot_state_t       state;
  logic              deadline_hit;
  logic              owned_here;
  logic              member_walk;
  logic              final_pass;
  slot_state_t       held;
  slot_state_t       branch_next    [2];
  logic        [1:0] branch_counted;
  logic        [1:0] branch_matched;
  logic              admit_here;


  assign deadline_hit = now_q == state_q.deadline;
  assign owned_here   = owner.valid && owner.slot == SLOT_ID;
  assign admit_here   = sched_retry_admit_valid && sched_retry_admit.slot == SLOT_ID;

  always_comb begin
    state = state_q;

    expire = state.armed && deadline_hit && !phase_illegal;
    lost = state.lost_armed && deadline_hit && state.ended && state.outstanding != '0;
    fault_event = phase_illegal || rebuild_illegal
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

    // dead rebuild state
    if (rebuild_illegal) begin
      state = recover_rebuild(state, owned_here, owner.final_sent, owner.member_active);
    end

    // Pending stop or restart with no holder
    if ((state.stop_pending || state.rb_restart) && !state.ended) begin
      if (state.phase == PH_START || state.phase == PH_SENSE
          || (state.phase == PH_QUEUED && state.ready_pending)) begin
        state = state.stop_pending ? end_job(state, state.stop_status) : restart_rebuild(state);
      end
    end

    held = state;

    // The events after the admission are worked out for the slot as it was and
    // as admitted, and the admission's slot compare picks one at the end. This
    // keeps the compare, which arrives late from the scheduler, off the chain of
    // later events.
    for (int branch = 0; branch < 2; branch++) begin
      state                  = held;
      branch_counted[branch] = 1'b0;
      branch_matched[branch] = 1'b0;

      // admission
      if (branch == 1) begin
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
        state.rebuild        = sched_retry_admit.desc.rebuild;
        state.stripe_map     = sched_retry_admit.desc.stripe_map;
        state.rb_state       = RBS_NONE;
        state.rb_entered     = 1'b0;
        state.rb_check_sent  = 1'b0;
        state.rb_restart     = 1'b0;
        state.rb_own_pending = 1'b0;
        state.rb_restarted   = 1'b0;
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
        {state.epoch_high, state.epoch} = issue_stage_epoch;
        state.outstanding = state.outstanding + READS_W'($countones(issue_stage_mask));
        state.llr_table = issue_stage_llr_table;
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
        && assembler_retry_pkt.jid.epoch == sense_epoch_of(
              state
          ) && state.outstanding != '0) begin
        state.outstanding = state.outstanding - 1'b1;
      end

      // sense done
      if (assembler_retry_done_valid && assembler_retry_done.jid.slot == SLOT_ID
        && assembler_retry_done.jid.epoch == sense_epoch_of(
              state
          ) && state.phase == PH_SENSE) begin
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
        end else if (result.aborted && !state.stop_pending && state.rb_restart) begin
          state = restart_rebuild(state);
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
        end else if (state.rb_state == RBS_MEMBER) begin
          // Member decodes are counted apart from the walk's decodes, stage and
          // stalls, and only the iteration count names the last decode.
          branch_counted[branch] = 1'b1;
          state.iterations = result.iterations;
          if (result.converged && !result.stalled) begin
            state.phase       = PH_VERDICT;
            state.output_held = 1'b1;
          end else begin
            state = member_next(state, owner.member_decodes + 1'b1);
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
      member_walk = state.rb_state == RBS_MEMBER;
      final_pass  = state.rb_state == RBS_FINAL;
      if (output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_ID
        && output_retry_verdict.jid.epoch == state.epoch && state.phase == PH_VERDICT) begin
        state.output_held = 1'b0;
        if (member_walk && state.rb_restart) begin
          state = restart_rebuild(state);
        end else if (member_walk && state.stop_pending) begin
          state = end_job(state, state.stop_status);
        end else if (member_walk) begin
          unique case (output_retry_verdict.verdict)
            VERDICT_OK: begin
              branch_matched[branch] = 1'b1;
              state.phase    = PH_START;
              state.rb_state = owner.last_member ? RBS_FINAL : RBS_SETUP;
            end
            VERDICT_PARITY: state = rebuild_parity(state);
            default: state = member_next(state, owner.member_decodes);
          endcase
        end else if (final_pass && output_retry_verdict.begun) begin
          // A final write that began completes with its own status.
          unique case (output_retry_verdict.verdict)
            VERDICT_OK: state = end_job(state, state.rb_restart ? ST_CTRL_FAULT : ST_REBUILT);
            VERDICT_DMA: state = end_job(state, state.rb_restart ? ST_CTRL_FAULT : ST_DMA_ERROR);
            VERDICT_PARITY: begin
              state = end_job(state, state.rb_restart ? ST_CTRL_FAULT : ST_BUF_PARITY);
            end
            default: state = end_job(state, state.rb_restart ? ST_CTRL_FAULT : ST_REBUILD_CRC);
          endcase
        end else if (final_pass && state.stop_pending) begin
          state = end_job(state, state.stop_status);
        end else if (final_pass && state.rb_restart) begin
          state = restart_rebuild(state);
        end else if (final_pass) begin
          unique case (output_retry_verdict.verdict)
            VERDICT_OK:     state = end_job(state, ST_REBUILT);
            VERDICT_DMA:    state = end_job(state, ST_DMA_ERROR);
            VERDICT_PARITY: state = rebuild_parity(state);
            default:        state = end_job(state, ST_REBUILD_CRC);
          endcase
        end else if (state.first_pass) begin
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
      end else if (sched_retry_drop_valid && sched_retry_drop_slot == SLOT_ID
        && state.phase == PH_QUEUED && state.rb_restart) begin
        state.engine_held = 1'b0;
        state = restart_rebuild(state);
      end

      // Map check
      if (rebuild_step.check_fire && rebuild_step.check_slot == SLOT_ID) begin
        state.rb_check_sent = 1'b1;
      end
      if (rebuild_step.check_done_valid && rebuild_step.check_done_slot == SLOT_ID
        && state.rb_state == RBS_CHECK && !state.ended) begin
        state.rb_check_sent = 1'b0;
        if (rebuild_step.check_done_usable) begin
          state.rb_state = RBS_WAIT;
        end else begin
          state = end_job(state, ST_BAD_STRIPE);
        end
      end

      // Accumulator grant and owner steps
      if (rebuild_step.grant_fire && rebuild_step.grant_slot == SLOT_ID) begin
        state.rb_state       = RBS_SETUP;
        state.rb_own_pending = 1'b1;
      end
      if (owned_here && rebuild_step.own_sent) begin
        state.rb_own_pending = 1'b0;
      end
      // A job that ended earlier in this cycle keeps its end, so its slot
      // can still be released.
      if (owned_here && rebuild_step.member_start && !state.ended) begin
        state.rb_state       = RBS_MEMBER;
        state.phase          = PH_START;
        state.lookup_pending = 1'b1;
        state.stage          = '0;
        state.tracked_offset = '0;
      end
      if (owned_here && rebuild_step.final_sent && !state.ended) begin
        state.phase       = PH_VERDICT;
        state.output_held = 1'b1;
      end

      // Output fault on the owner's accumulator
      // The output sends no verdict for the pass it abandons. A fault of a
      // pass whose write began ends the job, and any other restarts it at
      // once or at the member stage's next free point.
      if (owned_here && output_retry_rb_fault_valid && !state.ended) begin
        if (output_retry_rb_fault_begun) begin
          state.output_held = 1'b0;
          state = end_job(state, ST_CTRL_FAULT);
        end else if (state.output_held) begin
          state.output_held = 1'b0;
          if (state.stop_pending || state.fault_seen || state.rb_restarted) begin
            state = end_job(state, state.stop_pending ? state.stop_status : ST_CTRL_FAULT);
          end else begin
            state.fault_seen = 1'b1;
            state = restart_rebuild(state);
          end
        end else if (state.fault_seen || state.rb_restarted) begin
          state = stop_job(state, ST_CTRL_FAULT);
        end else if (!state.stop_pending) begin
          state.fault_seen = 1'b1;
          state.rb_restart = 1'b1;
        end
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
      // REBUILD_WDOG is armed at the grant and at a restart, both of which
      // set the owner command due.
      if (state.rb_own_pending && !state_q.rb_own_pending) begin
        state.armed    = 1'b1;
        state.deadline = rebuild_deadline;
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
      branch_next[branch]   = state;
    end
  end

  assign state_next     = admit_here ? branch_next[1] : branch_next[0];
  assign member_counted = admit_here ? branch_counted[1] : branch_counted[0];
  assign member_matched = admit_here ? branch_matched[1] : branch_matched[0];

endmodule

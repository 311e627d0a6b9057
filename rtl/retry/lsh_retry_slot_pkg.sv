// =============================================================================
// lsh_retry_slot_pkg.sv : slot-state steps of the retry sequencer
// =============================================================================

package lsh_retry_slot_pkg;

  import lsh_pkg::*;
  import lsh_retry_pkg::*;

  // ===========================================================================
  // Walk steps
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

  function automatic slot_state_t stop_job(input slot_state_t state, input lsh_status_e status);
    slot_state_t next;
    next = state;
    if (!state.ended && !state.stop_pending && state.phase != PH_IDLE) begin
      next.stop_pending = 1'b1;
      next.stop_status  = status;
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

  // ===========================================================================
  // Stage ends and rebuild steps
  // ===========================================================================

  // A failed walk keeps the slot and parks it for the map check. The
  // watchdog is held until the grant.
  function automatic slot_state_t enter_rebuild(input slot_state_t state);
    slot_state_t next;
    next               = state;
    next.phase         = PH_START;
    next.rb_state      = RBS_CHECK;
    next.rb_entered    = 1'b1;
    next.rb_check_sent = 1'b0;
    next.armed         = 1'b0;
    return next;
  endfunction

  // Restart from the first member, called only while no unit holds the job.
  // The slot arms its watchdog as the owner command falls due.
  function automatic slot_state_t restart_rebuild(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.phase == PH_SENSE) begin
      next.clear_pending = 1'b1;
    end
    next.phase          = PH_START;
    next.ready_pending  = 1'b0;
    next.rb_state       = RBS_SETUP;
    next.rb_restart     = 1'b0;
    next.rb_own_pending = 1'b1;
    next.rb_restarted   = 1'b1;
    return next;
  endfunction

  // Called-back job
  function automatic slot_state_t resume_job(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else if (state.rb_restart) begin
      next = restart_rebuild(state);
    end else begin
      next.phase = PH_START;
    end
    return next;
  endfunction

  // Next stage after a decode
  function automatic slot_state_t next_stage(input slot_state_t state, input lsh_status_e status);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else if (state.decodes >= state.length && state.rebuild) begin
      next = enter_rebuild(state);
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

  // Next stage of a member walk, count being its counted decodes
  function automatic slot_state_t member_next(input slot_state_t state,
                                              input logic [STAGE_CNT_W-1:0] count);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else if (state.rb_restart) begin
      next = restart_rebuild(state);
    end else if (count >= state.length) begin
      next = end_job(state, ST_REBUILD_MEMBER);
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

  // Accumulator parity error found before the final write began
  function automatic slot_state_t rebuild_parity(input slot_state_t state);
    slot_state_t next;
    next = state;
    if (state.stop_pending) begin
      next = end_job(state, state.stop_status);
    end else if (state.parity_seen || state.rb_restarted) begin
      next = end_job(state, ST_BUF_PARITY);
    end else begin
      next.parity_seen = 1'b1;
      next = restart_rebuild(next);
    end
    return next;
  endfunction

  // A dead rebuild state is rebuilt from the owner register and the entry
  // flag. The owner restarts at its next free point, and a parked job
  // checks its map and waits again.
  function automatic slot_state_t recover_rebuild(input slot_state_t state, input logic owner,
                                                  input logic owner_final,
                                                  input logic owner_member_active);
    slot_state_t next;
    next = state;
    if (!state.owned || state.ended) begin
      next.rb_state = RBS_NONE;
    end else if (owner) begin
      if (owner_final) begin
        next.rb_state = RBS_FINAL;
      end else if (owner_member_active) begin
        next.rb_state = RBS_MEMBER;
      end else begin
        next.rb_state = RBS_SETUP;
      end
      if (state.fault_seen || state.stop_pending || state.rb_restarted) begin
        next = stop_job(next, ST_CTRL_FAULT);
      end else begin
        next.fault_seen = 1'b1;
        next.rb_restart = 1'b1;
      end
    end else if (state.rb_entered) begin
      next.rb_state      = RBS_CHECK;
      next.rb_check_sent = 1'b0;
      if (state.fault_seen || state.stop_pending) begin
        next = end_job(next, state.stop_pending ? state.stop_status : ST_CTRL_FAULT);
      end else begin
        next.fault_seen = 1'b1;
      end
    end else begin
      next.rb_state = RBS_NONE;
    end
    return next;
  endfunction

endpackage

// =============================================================================
// lsh_dec_ctrl.sv : decode sequencing, stopping and job hand-off
// =============================================================================

module lsh_dec_ctrl
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int ENGINE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic                       sched_engine_dispatch_valid,
    output logic                       engine_sched_dispatch_ready,
    input  lsh_job_ctx_t               sched_engine_dispatch,
    input  logic                       sched_engine_revoke_valid,
    output logic                       engine_sched_revoke_ack_valid,
    output logic                       engine_sched_revoke_ack_hit,
    output logic                       engine_sched_start_valid,
    output logic                       engine_sched_end_valid,
    output logic         [CYCLE_W-1:0] engine_sched_end_cycles,

    input logic     retry_engine_stop_valid,
    input lsh_jid_t retry_engine_stop_jid,

    output logic            engine_retry_result_valid,
    input  logic            retry_engine_result_ready,
    output lsh_dec_result_t engine_retry_result,

    output logic       engine_regs_event_valid,
    output lsh_event_t engine_regs_event,

    output logic                                ctrl_tables_profile_bank,
    output logic             [   PROFILE_W-1:0] ctrl_tables_profile,
    input  lsh_profile_t                        tables_ctrl_profile,
    output logic                                ctrl_tables_sched_ren,
    output logic             [SCHED_ADDR_W-1:0] ctrl_tables_sched_raddr,
    input  lsh_sched_entry_t                    tables_ctrl_sched_rdata,

    output logic                              fetch_tables_pair_ren,
    output logic           [      PAIR_W-1:0] fetch_tables_pair_raddr,
    input  lsh_code_pair_t                    tables_fetch_pair_rdata,
    input  logic           [LAYER_PAIR_W-1:0] tables_fetch_layer_pairs[BASE_ROWS],

    output logic                               ctrl_llrmap_start,
    output logic                               ctrl_llrmap_bank,
    output logic [     SLOT_W-1:0]             ctrl_llrmap_slot,
    output logic                               ctrl_llrmap_table_bank,
    output logic [LLR_TABLE_W-1:0]             ctrl_llrmap_table,
    output logic                               ctrl_llrmap_abort,
    input  logic                               llrmap_ctrl_idle,
    input  logic                               llrmap_ctrl_done_valid,
    input  logic                               llrmap_ctrl_done_parity,
    input  logic [   NUM_BINS-1:0][HIST_W-1:0] llrmap_ctrl_done_histogram,
    input  logic                               llrmap_ctrl_drained_valid,
    input  logic                               llrmap_ctrl_drained_fault,

    output logic                             ctrl_unload_req_valid,
    input  logic                             unload_ctrl_req_ready,
    output lsh_dec_unload_req_t              ctrl_unload_req,
    input  logic                [       1:0] unload_ctrl_bank_busy,
    input  logic                             unload_ctrl_illegal_valid,
    input  logic                [SLOT_W-1:0] unload_ctrl_illegal_slot,

    output logic                ctrl_dp_flush,
    output logic                ctrl_dp_write_enable,
    output logic                ctrl_dp_dec_bank,
    output logic [  NORM_W-1:0] ctrl_dp_norm,
    output logic [OFFSET_W-1:0] ctrl_dp_offset,

    output logic          lock_dp_pair_valid,
    output lsh_dec_pair_t lock_dp_pair,
    input  logic          dp_lock_land_valid,
    input  lsh_dec_land_t dp_lock_land,
    input  logic          dp_lock_qfifo_pop,
    input  logic          dp_lock_layer_start,

    input logic           dp_ctrl_unsat_valid,
    input lsh_dec_unsat_t dp_ctrl_unsat,
    input logic           dp_ctrl_done_valid,
    input lsh_dec_done_t  dp_ctrl_done,
    input logic           dp_ctrl_qfifo_empty,
    input logic           dp_ctrl_ptr_repaired,
    input logic           dp_ctrl_ptr_fatal,
    input logic           dp_lock_rec_ready
);

  localparam int DrainCycles = 3;
  localparam int SchedIterW = $clog2(MAX_ITER);
  localparam lsh_unit_e EngineUnit = lsh_unit_e'(4'(UNIT_ENGINE0) + 4'(ENGINE_ID));

  // ===========================================================================
  // Decode FSM
  // ===========================================================================

  dec_state_e dec_state_q;
  dec_state_e dec_state_next;
  logic       dec_illegal;
  logic       decode_fault;

  lsh_fsm_check #(
      .WIDTH($bits(dec_state_e))
  ) u_dec_state_check (
      .state  (dec_state_q),
      .illegal(dec_illegal)
  );

  // An unresolvable Q FIFO pointer fault ends the decode like an illegal state.
  assign decode_fault = dec_illegal || dp_ctrl_ptr_fatal;

  // ===========================================================================
  // Job state
  // ===========================================================================

  logic               active_valid_q;
  lsh_dec_job_t       active_job_q;
  logic               loaded_valid_q;
  logic               loaded_done_q;
  logic               loaded_kill_q;
  logic               loaded_kill_report_q;
  logic               loaded_report_q;
  logic               loaded_parity_q;
  logic               loaded_aborted_q;
  logic               loaded_fault_q;
  lsh_dec_job_t       loaded_job_q;

  logic         [1:0] bank_busy;
  logic               bank_free_any;
  logic               load_bank;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_busy[bank] = unload_ctrl_bank_busy[bank]
          || (active_valid_q && (int'(active_job_q.app_bank) == bank))
          || (loaded_valid_q && (int'(loaded_job_q.app_bank) == bank));
    end
    bank_free_any = !(&bank_busy);
    load_bank     = bank_busy[0];
  end

  logic dispatch_fire;
  logic revoke_hit;
  logic stop_loaded;
  logic stop_active;
  logic start_decode;

  always_comb begin
    engine_sched_dispatch_ready = rst_n && !loaded_valid_q && llrmap_ctrl_idle && bank_free_any;
    dispatch_fire = sched_engine_dispatch_valid && engine_sched_dispatch_ready;
    revoke_hit = sched_engine_revoke_valid && loaded_valid_q && !loaded_report_q && !loaded_kill_q;
    stop_loaded = retry_engine_stop_valid && loaded_valid_q && !loaded_report_q && !loaded_kill_q
        && (retry_engine_stop_jid == loaded_job_q.ctx.jid) && !revoke_hit;
    stop_active = retry_engine_stop_valid && active_valid_q && (dec_state_q == DEC_RUN)
        && (retry_engine_stop_jid == active_job_q.ctx.jid);
    // A loaded job starts only while the load FSM is idle, so never in the
    // cycles in which an upset load FSM drains.
    start_decode = (dec_state_q == DEC_IDLE) && !decode_fault && loaded_valid_q && loaded_done_q
        && !loaded_report_q && !loaded_kill_q && !sched_engine_revoke_valid && !stop_loaded
        && llrmap_ctrl_idle;
  end

  assign ctrl_llrmap_start = dispatch_fire;
  assign ctrl_llrmap_bank = load_bank;
  assign ctrl_llrmap_slot = sched_engine_dispatch.jid.slot;
  assign ctrl_llrmap_table_bank = sched_engine_dispatch.bank;
  assign ctrl_llrmap_table = sched_engine_dispatch.llr_table;
  assign ctrl_llrmap_abort = (revoke_hit || stop_loaded) && !loaded_done_q;

  // ===========================================================================
  // Revoke answer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_sched_revoke_ack_valid <= 1'b0;
      engine_sched_revoke_ack_hit   <= 1'b0;
    end else begin
      engine_sched_revoke_ack_valid <= sched_engine_revoke_valid;
      engine_sched_revoke_ack_hit   <= revoke_hit;
    end
  end

  // ===========================================================================
  // Decode progress
  // ===========================================================================

  logic             [               ITER_W-1:0] stop_ctrl_cap;
  logic             [              UNSAT_W-1:0] thresh1_q;
  logic             [              UNSAT_W-1:0] thresh2_q;
  logic             [              UNSAT_W-1:0] thresh3_q;
  logic                                         stop_req_q;
  logic             [              UNSAT_W-1:0] stop_ctrl_sum;
  logic             [               ITER_W-1:0] stop_ctrl_sum_iter;
  logic                                         stop_ctrl_sum_valid;
  logic                                         sched_read_q;
  logic             [               ITER_W-1:0] sched_read_iter_q;
  logic             [               ITER_W-1:0] sched_iter_q;
  lsh_sched_entry_t                             sched_q;
  logic             [              CYCLE_W-1:0] cycles_q;
  logic             [$clog2(DrainCycles+1)-1:0] drain_count_q;

  logic                                         end_converged;
  logic                                         end_cap;
  logic                                         end_stall;
  logic                                         end_abort;
  logic                                         end_decode;

  logic                                         result_converged_q;
  logic                                         result_stalled_q;
  logic                                         result_aborted_q;
  logic                                         result_fault_q;
  logic             [               ITER_W-1:0] result_iterations_q;
  logic             [              UNSAT_W-1:0] result_unsat_q;

  logic                                         dec_run;

  assign dec_run = (dec_state_q == DEC_RUN);

  // layer status, cap and stall
  lsh_dec_stop u_stop (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_stop_start    (start_decode),
      .ctrl_stop_cap      (tables_ctrl_profile.cap),
      .ctrl_stop_window   (tables_ctrl_profile.stall_window),
      .ctrl_stop_margin   (tables_ctrl_profile.stall_margin),
      .ctrl_stop_run      (dec_run),
      .dp_stop_unsat_valid(dp_ctrl_unsat_valid),
      .dp_stop_unsat      (dp_ctrl_unsat),
      .dp_stop_done_valid (dp_ctrl_done_valid),
      .dp_stop_done       (dp_ctrl_done),
      .stop_ctrl_cap      (stop_ctrl_cap),
      .stop_ctrl_sum_valid(stop_ctrl_sum_valid),
      .stop_ctrl_sum      (stop_ctrl_sum),
      .stop_ctrl_sum_iter (stop_ctrl_sum_iter),
      .stop_ctrl_converged(end_converged),
      .stop_ctrl_cap_end  (end_cap),
      .stop_ctrl_stall    (end_stall)
  );

  always_comb begin
    end_abort  = dp_ctrl_done_valid && stop_req_q;
    end_decode = (dec_state_q == DEC_RUN) && (end_converged || end_cap || end_stall || end_abort);
  end

  // ===========================================================================
  // Result slot
  // ===========================================================================

  logic report_done;
  logic report_loaded;
  logic result_free;

  always_comb begin
    result_free = !engine_retry_result_valid || retry_engine_result_ready;
    report_done = (dec_state_q == DEC_REPORT) && result_free
        && (!active_valid_q || !result_converged_q || unload_ctrl_req_ready);
    report_loaded = loaded_valid_q && loaded_report_q && result_free
        && !((dec_state_q == DEC_REPORT) && active_valid_q);
  end

  // ===========================================================================
  // FSM transitions
  // ===========================================================================

  always_comb begin
    dec_state_next = dec_state_q;
    if (decode_fault) begin
      dec_state_next = DEC_DRAIN;
    end else begin
      unique case (dec_state_q)
        DEC_IDLE: begin
          if (start_decode) begin
            dec_state_next = DEC_RUN;
          end
        end
        DEC_RUN: begin
          if (end_decode) begin
            dec_state_next = DEC_DRAIN;
          end
        end
        DEC_DRAIN: begin
          if ((drain_count_q == '0) && dp_ctrl_qfifo_empty) begin
            dec_state_next = DEC_REPORT;
          end
        end
        DEC_REPORT: begin
          if (report_done || !active_valid_q) begin
            dec_state_next = DEC_IDLE;
          end
        end
        default: dec_state_next = DEC_DRAIN;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_state_q <= DEC_IDLE;
    end else begin
      dec_state_q <= dec_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (dec_state_next == DEC_DRAIN && dec_state_q != DEC_DRAIN) begin
      drain_count_q <= ($clog2(DrainCycles + 1))'(DrainCycles - 1);
    end else if (drain_count_q != '0) begin
      drain_count_q <= drain_count_q - 1'b1;
    end
  end

  // ===========================================================================
  // Band
  // ===========================================================================

  logic [BAND_W-1:0] band;

  always_comb begin
    if (stop_ctrl_sum >= thresh3_q) begin
      band = BAND_W'(3);
    end else if (stop_ctrl_sum >= thresh2_q) begin
      band = BAND_W'(2);
    end else if (stop_ctrl_sum >= thresh1_q) begin
      band = BAND_W'(1);
    end else begin
      band = BAND_W'(0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_req_q        <= 1'b0;
      sched_read_q      <= 1'b0;
      sched_read_iter_q <= '0;
      sched_iter_q      <= '0;
      cycles_q          <= '0;
    end else if (start_decode) begin
      stop_req_q        <= 1'b0;
      sched_read_q      <= 1'b1;
      sched_read_iter_q <= ITER_W'(1);
      sched_iter_q      <= '0;
      cycles_q          <= CYCLE_W'(1);
    end else begin
      if (stop_active) begin
        stop_req_q <= 1'b1;
      end
      if (stop_ctrl_sum_valid) begin
        sched_read_q      <= 1'b1;
        sched_read_iter_q <= stop_ctrl_sum_iter + ITER_W'(1);
      end else begin
        sched_read_q <= 1'b0;
      end
      if (sched_read_q) begin
        sched_q      <= tables_ctrl_sched_rdata;
        sched_iter_q <= sched_read_iter_q;
      end
      if (active_valid_q && (cycles_q != '1)) begin
        cycles_q <= cycles_q + CYCLE_W'(1);
      end
    end
  end

  // Iteration 1 reads band 3 as the decode starts, later iterations the band
  // of the previous iteration's sum.
  always_comb begin
    ctrl_tables_sched_ren = start_decode || stop_ctrl_sum_valid;
    if (start_decode) begin
      ctrl_tables_sched_raddr = {
        loaded_job_q.ctx.bank, loaded_job_q.ctx.profile, SchedIterW'(0), BAND_W'(NUM_BANDS - 1)
      };
    end else begin
      ctrl_tables_sched_raddr = {
        active_job_q.ctx.bank, active_job_q.ctx.profile, stop_ctrl_sum_iter[SchedIterW-1:0], band
      };
    end
    ctrl_tables_profile_bank = loaded_job_q.ctx.bank;
    ctrl_tables_profile      = loaded_job_q.ctx.profile;
  end

  assign ctrl_dp_norm   = sched_q.norm;
  assign ctrl_dp_offset = sched_q.offset;

  // ===========================================================================
  // Decode result
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh1_q           <= '0;
      thresh2_q           <= '0;
      thresh3_q           <= '0;
      result_converged_q  <= 1'b0;
      result_stalled_q    <= 1'b0;
      result_aborted_q    <= 1'b0;
      result_fault_q      <= 1'b0;
      result_iterations_q <= '0;
      result_unsat_q      <= '0;
    end else if (start_decode) begin
      thresh1_q           <= tables_ctrl_profile.thresh1;
      thresh2_q           <= tables_ctrl_profile.thresh2;
      thresh3_q           <= tables_ctrl_profile.thresh3;
      result_converged_q  <= 1'b0;
      result_stalled_q    <= 1'b0;
      result_aborted_q    <= 1'b0;
      result_fault_q      <= 1'b0;
      result_iterations_q <= '0;
      result_unsat_q      <= '0;
    end else begin
      if (decode_fault) begin
        result_converged_q <= 1'b0;
        result_stalled_q   <= 1'b0;
        result_fault_q     <= 1'b1;
      end else if (dec_state_q == DEC_RUN && dp_ctrl_done_valid) begin
        result_iterations_q <= dp_ctrl_done.iter;
        if (dp_ctrl_done.layer == LAYER_W'(BASE_ROWS - 1)) begin
          result_unsat_q <= stop_ctrl_sum;
        end
        // an abort at the same layer wins over a stall
        if (end_decode) begin
          result_converged_q <= end_converged && !stop_req_q;
          result_stalled_q   <= end_stall && !end_converged && !stop_req_q;
          result_aborted_q   <= stop_req_q;
        end
      end
    end
  end

  // ===========================================================================
  // Job hand-off
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q       <= 1'b0;
      loaded_valid_q       <= 1'b0;
      loaded_done_q        <= 1'b0;
      loaded_kill_q        <= 1'b0;
      loaded_kill_report_q <= 1'b0;
      loaded_report_q      <= 1'b0;
      loaded_parity_q      <= 1'b0;
      loaded_aborted_q     <= 1'b0;
      loaded_fault_q       <= 1'b0;
    end else begin
      // loaded job
      if (dispatch_fire) begin
        loaded_valid_q       <= 1'b1;
        loaded_done_q        <= 1'b0;
        loaded_kill_q        <= 1'b0;
        loaded_kill_report_q <= 1'b0;
        loaded_report_q      <= 1'b0;
        loaded_parity_q      <= 1'b0;
        loaded_aborted_q     <= 1'b0;
        loaded_fault_q       <= 1'b0;
      end else if (start_decode || report_loaded) begin
        loaded_valid_q <= 1'b0;
      end else if (revoke_hit) begin
        if (loaded_done_q) begin
          loaded_valid_q <= 1'b0;
        end else begin
          loaded_kill_q <= 1'b1;
        end
      end else if (stop_loaded) begin
        if (loaded_done_q) begin
          loaded_report_q  <= 1'b1;
          loaded_aborted_q <= 1'b1;
        end else begin
          loaded_kill_q        <= 1'b1;
          loaded_kill_report_q <= 1'b1;
        end
      end else if (llrmap_ctrl_drained_valid && loaded_valid_q && !loaded_done_q) begin
        // A drain after the load has finished comes from an upset of the idle
        // load FSM, which holds no job, so the loaded job keeps its load.
        if (loaded_kill_q && !loaded_kill_report_q) begin
          loaded_valid_q <= 1'b0;
        end else begin
          loaded_kill_q    <= 1'b0;
          loaded_report_q  <= 1'b1;
          loaded_aborted_q <= loaded_kill_report_q;
          loaded_fault_q   <= llrmap_ctrl_drained_fault && !loaded_kill_report_q;
        end
      end else if (llrmap_ctrl_done_valid && loaded_valid_q && !loaded_kill_q) begin
        loaded_done_q <= 1'b1;
        if (llrmap_ctrl_done_parity) begin
          loaded_report_q <= 1'b1;
          loaded_parity_q <= 1'b1;
        end
      end

      // active job
      if (start_decode) begin
        active_valid_q <= 1'b1;
      end else if (dec_state_q == DEC_REPORT && (report_done || !active_valid_q)) begin
        active_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_fire) begin
      loaded_job_q.ctx      <= sched_engine_dispatch;
      loaded_job_q.app_bank <= load_bank;
    end
    if (llrmap_ctrl_done_valid && loaded_valid_q) begin
      loaded_job_q.histogram <= llrmap_ctrl_done_histogram;
    end
    if (start_decode) begin
      active_job_q <= loaded_job_q;
    end
  end

  assign engine_sched_start_valid = start_decode;

  // ===========================================================================
  // Result, end pulse and unload request
  // ===========================================================================

  lsh_dec_result_t result_next;

  always_comb begin
    result_next = '0;
    if (report_done && active_valid_q) begin
      result_next.jid        = active_job_q.ctx.jid;
      result_next.converged  = result_converged_q && !result_fault_q;
      result_next.stalled    = result_stalled_q && !result_fault_q;
      result_next.aborted    = result_aborted_q && !result_fault_q;
      result_next.fault      = result_fault_q;
      result_next.iterations = result_iterations_q;
      result_next.unsat      = result_unsat_q;
      result_next.cycles     = cycles_q;
      result_next.histogram  = active_job_q.histogram;
    end else begin
      result_next.jid          = loaded_job_q.ctx.jid;
      result_next.parity_error = loaded_parity_q;
      result_next.aborted      = loaded_aborted_q;
      result_next.fault        = loaded_fault_q;
      result_next.histogram    = loaded_parity_q ? loaded_job_q.histogram : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_retry_result_valid <= 1'b0;
      engine_sched_end_valid    <= 1'b0;
      engine_sched_end_cycles   <= '0;
    end else begin
      engine_sched_end_valid <= 1'b0;
      if ((report_done && active_valid_q) || report_loaded) begin
        engine_retry_result_valid <= 1'b1;
        engine_sched_end_valid    <= 1'b1;
        engine_sched_end_cycles   <= (report_done && active_valid_q) ? cycles_q : '0;
      end else if (retry_engine_result_ready) begin
        engine_retry_result_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((report_done && active_valid_q) || report_loaded) begin
      engine_retry_result <= result_next;
    end
  end

  assign ctrl_unload_req_valid = report_done && active_valid_q && result_converged_q
      && !result_fault_q;
  assign ctrl_unload_req.app_bank = active_job_q.app_bank;
  assign ctrl_unload_req.hdr.jid = active_job_q.ctx.jid;
  assign ctrl_unload_req.hdr.dest_addr = active_job_q.ctx.dest_addr;

  // ===========================================================================
  // Fault events
  // ===========================================================================

  localparam int EventSources = 5;
  localparam lsh_event_e EventCode[EventSources] = '{
      EV_FSM_ILLEGAL,
      EV_FSM_ILLEGAL,
      EV_PTR_FATAL,
      EV_PTR_REPAIRED,
      EV_FSM_ILLEGAL
  };

  logic       [EventSources-1:0] event_raise;
  logic       [      SLOT_W-1:0] event_raise_slot [EventSources];
  logic       [EventSources-1:0] event_pending_q;
  logic       [      SLOT_W-1:0] event_slot_q     [EventSources];
  logic       [EventSources-1:0] event_send;
  logic       [      SLOT_W-1:0] event_out_slot_q;
  lsh_event_e                    event_out_code_q;
  logic                          dec_illegal_q;

  always_comb begin
    event_raise[0]      = dec_illegal && !dec_illegal_q;
    event_raise_slot[0] = active_job_q.ctx.jid.slot;
    event_raise[1]      = llrmap_ctrl_drained_valid && llrmap_ctrl_drained_fault;
    event_raise_slot[1] = loaded_job_q.ctx.jid.slot;
    event_raise[2]      = dp_ctrl_ptr_fatal;
    event_raise_slot[2] = active_job_q.ctx.jid.slot;
    event_raise[3]      = dp_ctrl_ptr_repaired;
    event_raise_slot[3] = active_job_q.ctx.jid.slot;
    event_raise[4]      = unload_ctrl_illegal_valid;
    event_raise_slot[4] = unload_ctrl_illegal_slot;
    // lowest pending source first
    event_send          = event_pending_q & ~(event_pending_q - 1'b1);
  end

  // An illegal state held for more than a cycle is logged once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_illegal_q <= 1'b0;
    end else begin
      dec_illegal_q <= dec_illegal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pending_q <= '0;
    end else begin
      event_pending_q <= (event_pending_q & ~event_send) | event_raise;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < EventSources; source++) begin
      if (event_raise[source] && !event_pending_q[source]) begin
        event_slot_q[source] <= event_raise_slot[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_regs_event_valid <= 1'b0;
      event_out_slot_q        <= '0;
      event_out_code_q        <= EV_FSM_ILLEGAL;
    end else begin
      engine_regs_event_valid <= (event_pending_q != '0);
      for (int source = 0; source < EventSources; source++) begin
        if (event_send[source]) begin
          event_out_slot_q <= event_slot_q[source];
          event_out_code_q <= EventCode[source];
        end
      end
    end
  end

  assign engine_regs_event    = '{unit: EngineUnit, slot: event_out_slot_q, code: event_out_code_q};

  // ===========================================================================
  // Datapath control
  // ===========================================================================

  assign ctrl_dp_flush        = (dec_state_q == DEC_DRAIN);
  assign ctrl_dp_write_enable = (dec_state_q == DEC_RUN) && !decode_fault;
  assign ctrl_dp_dec_bank     = active_job_q.app_bank;

  // ===========================================================================
  // Table walk and interlock
  // ===========================================================================

  logic          fetch_lock_valid;
  lsh_dec_pair_t fetch_lock_pair;
  logic          lock_fetch_pop;

  lsh_dec_fetch u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_fetch_start        (start_decode),
      .ctrl_fetch_flush        (ctrl_dp_flush),
      .ctrl_fetch_cap          (stop_ctrl_cap),
      .fetch_tables_pair_ren   (fetch_tables_pair_ren),
      .fetch_tables_pair_raddr (fetch_tables_pair_raddr),
      .tables_fetch_pair_rdata (tables_fetch_pair_rdata),
      .tables_fetch_layer_pairs(tables_fetch_layer_pairs),
      .fetch_lock_valid        (fetch_lock_valid),
      .fetch_lock_pair         (fetch_lock_pair),
      .lock_fetch_pop          (lock_fetch_pop)
  );

  lsh_dec_interlock u_interlock (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_lock_run       (ctrl_dp_write_enable && !end_decode),
      .ctrl_lock_flush     (ctrl_dp_flush),
      .ctrl_lock_sched_iter(sched_iter_q),
      .fetch_lock_valid    (fetch_lock_valid),
      .fetch_lock_pair     (fetch_lock_pair),
      .lock_fetch_pop      (lock_fetch_pop),
      .lock_dp_pair_valid  (lock_dp_pair_valid),
      .lock_dp_pair        (lock_dp_pair),
      .dp_lock_land_valid  (dp_lock_land_valid),
      .dp_lock_land        (dp_lock_land),
      .dp_lock_qfifo_pop   (dp_lock_qfifo_pop),
      .dp_lock_layer_start (dp_lock_layer_start),
      .dp_lock_rec_ready   (dp_lock_rec_ready)
  );

endmodule

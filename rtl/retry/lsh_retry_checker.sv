// =============================================================================
// lsh_retry_checker.sv : retry slot, read, cache and first-pass assertions
// =============================================================================

module lsh_retry_checker
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                          regs_all_tbl_wr,
    input logic                                 sched_retry_admit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot is all the checker needs.
    input lsh_admit_t                           sched_retry_admit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 retry_sched_release_valid,
    input logic            [        SLOT_W-1:0] retry_sched_release_slot,
    input logic            [        RCMD_W-1:0] m_axis_rcmd_tdata,
    input logic            [         TID_W-1:0] m_axis_rcmd_tid,
    input logic                                 m_axis_rcmd_tvalid,
    input logic                                 m_axis_rcmd_tready,
    input logic                                 retry_output_end_valid,
    input logic                                 retry_output_end_ready,
    input lsh_job_end_t                         retry_output_end,
    input logic                                 output_retry_end_done_valid,
    input logic            [        SLOT_W-1:0] output_retry_end_done_slot,
    input slot_state_t                          slot_q                        [NUM_SLOTS],
    input slot_state_t                          slot_next                     [NUM_SLOTS],
    input logic                                 release_pick_valid,
    input logic            [        SLOT_W-1:0] release_pick_slot,
    input logic                                 end_pick_fire,
    input logic            [        SLOT_W-1:0] end_pick_slot,
    input logic                                 issue_pick_valid,
    input logic            [        SLOT_W-1:0] issue_pick_slot,
    input logic                                 issue_stage_valid,
    input logic            [        SLOT_W-1:0] issue_stage_slot,
    input logic            [ SENSE_EPOCH_W-1:0] issue_stage_epoch,
    input logic            [        MASK_W-1:0] issue_stage_mask,
    input logic                                 issue_stage_neighbor,
    input logic            [       PTYPE_W-1:0] issue_stage_neighbor_page_type,
    input logic                                 ready_pick_fire,
    input logic            [        SLOT_W-1:0] ready_pick_slot,
    input logic                                 result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The histogram and cycle count are not checked here.
    input lsh_dec_result_t                      result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 bf_retry_result_valid,
    input logic                                 retry_bf_result_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the job identity is checked here.
    input lsh_dec_result_t                      bf_retry_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 output_retry_verdict_valid,
    input lsh_verdict_t                         output_retry_verdict,
    input logic                                 retry_sched_ready_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the job identity and the first-pass flag are checked here.
    input lsh_job_ctx_t                         retry_sched_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 regs_retry_commit,
    input logic                                 hcache_lookup_valid,
    input logic            [        SLOT_W-1:0] hcache_lookup_slot,
    input logic                                 hcache_lookup_hit,
    input logic            [HCACHE_INDEX_W-1:0] hcache_lookup_index,
    input logic                                 hcache_update_valid,
    input logic                                 hcache_update_write,
    input logic            [        SLOT_W-1:0] hcache_update_slot,
    input logic            [HCACHE_INDEX_W-1:0] hcache_update_index,
    input logic            [     NUM_SLOTS-1:0] rebuild_clear,
    input logic                                 rebuild_write_valid,
    input logic            [        SLOT_W-1:0] rebuild_write_slot
);

  // ===========================================================================
  // Ghost slot ownership and job ends
  // ===========================================================================

  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] end_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      end_sent_q <= '0;
    end else begin
      if (sched_retry_admit_valid) begin
        live_q[sched_retry_admit.slot]     <= 1'b1;
        end_sent_q[sched_retry_admit.slot] <= 1'b0;
      end
      if (end_pick_fire) begin
        end_sent_q[end_pick_slot] <= 1'b1;
      end
      if (retry_sched_release_valid) begin
        live_q[retry_sched_release_slot] <= 1'b0;
      end
    end
  end

  a_admit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_retry_admit_valid |-> !live_q[sched_retry_admit.slot]
        && slot_q[sched_retry_admit.slot].phase == PH_IDLE);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_sched_release_valid |-> live_q[retry_sched_release_slot]);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire |-> live_q[end_pick_slot] && !end_sent_q[end_pick_slot]);

  a_release_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_pick_valid |-> end_sent_q[release_pick_slot]
        && slot_q[release_pick_slot].phase == PH_ENDED
        && slot_q[release_pick_slot].record_done);

  a_start_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_pick_valid |-> !slot_q[issue_pick_slot].engine_held
        && !slot_q[issue_pick_slot].output_held);

  a_ready_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_pick_fire |-> !slot_q[ready_pick_slot].engine_held
        && !slot_q[ready_pick_slot].output_held);

  a_release_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_pick_valid |-> slot_q[release_pick_slot].outstanding == '0);

  a_record_of_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_retry_end_done_valid |-> end_sent_q[output_retry_end_done_slot]);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    // The release pulse trails the phase change by one cycle.
    a_idle_not_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].phase == PH_IDLE && !(retry_sched_release_valid && retry_sched_release_slot == s)
        |-> !live_q[s]);

    a_idle_no_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].phase == PH_IDLE |-> slot_q[s].outstanding == '0);

    // Held jobs never end
    a_held_not_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].ended |-> !slot_q[s].engine_held && !slot_q[s].output_held);

    a_held_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_q[s].engine_held && slot_q[s].output_held));

    // An upset phase is left out, because its recovery is checked on the records.
    a_ended_phase :
    assert property (@(posedge clk) disable iff (!rst_n) slot_q[s].ended && $onehot(
        slot_q[s].phase
    ) |-> slot_q[s].phase == PH_ENDED);
  end

  // ===========================================================================
  // Read commands
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // The address fields other than the page are not checked here.
  lsh_rcmd_t     command;
  /* verilator lint_on UNUSEDSIGNAL */
  lsh_sense_id_t command_tid;

  assign command = lsh_rcmd_t'(m_axis_rcmd_tdata);
  assign command_tid = lsh_sense_id_t'(m_axis_rcmd_tid);

  a_rcmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid && !m_axis_rcmd_tready |=> m_axis_rcmd_tvalid && $stable(
      {m_axis_rcmd_tdata, m_axis_rcmd_tid}
  ));

  a_rcmd_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid |-> command.reserved == '0);

  // Expectation before commands
  a_rcmd_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_rcmd_tvalid |-> sense_epoch_of(
      slot_q[command_tid.slot]
  ) == command_tid.epoch && slot_q[command_tid.slot].outstanding != '0);

  // ===========================================================================
  // Epoch pacing
  // ===========================================================================

  // Every slot counts as entering its first half at reset.
  logic [63:0] cycle_q;
  logic [63:0] half_start_q[NUM_SLOTS];
  logic        half_begin;

  assign half_begin = issue_stage_valid && issue_stage_epoch[EPOCH_HALF_W-1:0] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        half_start_q[s] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (half_begin) begin
        half_start_q[issue_stage_slot] <= cycle_q;
      end
    end
  end

  a_epoch_half_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
    half_begin |-> cycle_q - half_start_q[issue_stage_slot] > 64'(LOST_CYCLES));

  // ===========================================================================
  // Neighbor reads
  // ===========================================================================

  localparam int NUM_BANKS = 2;
  localparam int NEIGHBOR_DEPTH = NUM_PAGE_TYPES * NUM_PAGE_TYPES;
  localparam int AGGRESSOR_W = PAGE_W + 2;
  localparam int LAST_PAGE = (1 << PAGE_W) - 1;
  localparam int VICTIM_COUNT_W = STROBE_W + 1;

  // Ghost copies of the neighbor table and of each job's page
  logic        [  PAGE_DELTA_W-1:0] ghost_delta_q       [NUM_BANKS] [NEIGHBOR_DEPTH];
  logic        [        PAGE_W-1:0] ghost_page_q        [NUM_SLOTS];
  logic        [       PTYPE_W-1:0] ghost_page_type_q   [NUM_SLOTS];
  logic                             ghost_noagg_q       [NUM_SLOTS];
  logic                             ghost_neighbor_q    [NUM_SLOTS];
  logic                             ghost_read_due_q    [NUM_SLOTS];
  logic                             ghost_read_sent_q   [NUM_SLOTS];
  logic        [VICTIM_COUNT_W-1:0] ghost_victims_q     [NUM_SLOTS];
  logic        [       STAGE_W-1:0] ghost_stage_q       [NUM_SLOTS];
  logic                             command_fire;
  logic                             command_is_neighbor;
  logic signed [   AGGRESSOR_W-1:0] command_aggressor;
  logic signed [   AGGRESSOR_W-1:0] stage_aggressor;

  assign command_fire = m_axis_rcmd_tvalid && m_axis_rcmd_tready;
  assign command_is_neighbor = command.strobe == NEIGHBOR_STROBE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < NEIGHBOR_DEPTH; i++) begin
          ghost_delta_q[b][i] <= '0;
        end
      end
    end else if (regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_NEIGHBOR) begin
      ghost_delta_q[regs_all_tbl_wr.bank][regs_all_tbl_wr.index[$clog2(NEIGHBOR_DEPTH)-1:0]] <=
          regs_all_tbl_wr.data[PAGE_DELTA_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        ghost_page_q[s]      <= '0;
        ghost_page_type_q[s] <= '0;
        ghost_noagg_q[s]     <= 1'b0;
        ghost_neighbor_q[s]  <= 1'b0;
        ghost_read_due_q[s]  <= 1'b0;
        ghost_read_sent_q[s] <= 1'b0;
        ghost_victims_q[s]   <= '0;
        ghost_stage_q[s]     <= '0;
      end
    end else begin
      if (sched_retry_admit_valid) begin
        ghost_page_q[sched_retry_admit.slot]      <= sched_retry_admit.desc.page;
        ghost_page_type_q[sched_retry_admit.slot] <= sched_retry_admit.desc.page_type;
        ghost_noagg_q[sched_retry_admit.slot]     <= sched_retry_admit.desc.no_aggressor;
        ghost_neighbor_q[sched_retry_admit.slot]  <= 1'b0;
      end
      if (command_fire && command_is_neighbor) begin
        ghost_read_sent_q[command_tid.slot] <= 1'b1;
      end else if (command_fire) begin
        ghost_victims_q[command_tid.slot] <= ghost_victims_q[command_tid.slot] + 1'b1;
      end
      if (issue_stage_valid) begin
        ghost_neighbor_q[issue_stage_slot]  <= issue_stage_neighbor;
        ghost_read_due_q[issue_stage_slot]  <= issue_stage_mask[NEIGHBOR_STROBE];
        ghost_read_sent_q[issue_stage_slot] <= 1'b0;
        ghost_victims_q[issue_stage_slot]   <= '0;
        ghost_stage_q[issue_stage_slot]     <= slot_q[issue_stage_slot].stage;
      end
    end
  end

  // page + delta at full width, for the command's page type and the stage's
  assign command_aggressor = AGGRESSOR_W'(ghost_page_q[command_tid.slot]) + AGGRESSOR_W'($signed(
      ghost_delta_q[slot_q[command_tid.slot].bank][
        {ghost_page_type_q[command_tid.slot], command.page_type}]
  ));
  assign stage_aggressor = AGGRESSOR_W'(ghost_page_q[issue_stage_slot]) + AGGRESSOR_W'($signed(
      ghost_delta_q[slot_q[issue_stage_slot].bank][
        {ghost_page_type_q[issue_stage_slot], issue_stage_neighbor_page_type}]
  ));

  a_neighbor_victim_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor
      |-> $countones(
      issue_stage_mask[NEIGHBOR_STROBE-1:0]
  ) <= NEIGHBOR_MAX_VICTIM_READS);

  a_neighbor_victim_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire && !command_is_neighbor && ghost_neighbor_q[command_tid.slot]
      |-> ghost_victims_q[command_tid.slot] < VICTIM_COUNT_W'(NEIGHBOR_MAX_VICTIM_READS));

  a_neighbor_read_of_neighbor_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_mask[NEIGHBOR_STROBE] |-> issue_stage_neighbor
        && !slot_q[issue_stage_slot].first_pass && !ghost_noagg_q[issue_stage_slot]);

  a_neighbor_read_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire && command_is_neighbor |-> ghost_read_due_q[command_tid.slot]
        && !ghost_read_sent_q[command_tid.slot] && !ghost_noagg_q[command_tid.slot]);

  a_neighbor_read_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire |-> !ghost_read_sent_q[command_tid.slot]);

  a_neighbor_page_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire && command_is_neighbor |-> command_aggressor >= 0
        && command_aggressor <= AGGRESSOR_W'(LAST_PAGE)
        && command.page == command_aggressor[PAGE_W-1:0]);

  // Reads that a neighbor stage skips
  a_neighbor_read_when_aggressor :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor && !ghost_noagg_q[issue_stage_slot]
        && stage_aggressor >= 0 && stage_aggressor <= AGGRESSOR_W'(LAST_PAGE)
      |-> issue_stage_mask[NEIGHBOR_STROBE]);

  c_neighbor_read :
  cover property (@(posedge clk) disable iff (!rst_n) command_fire && command_is_neighbor);

  c_neighbor_noagg :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor && ghost_noagg_q[issue_stage_slot]);

  c_neighbor_below_page_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor && !ghost_noagg_q[issue_stage_slot]
        && stage_aggressor < 0);

  c_neighbor_above_last_page :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor && !ghost_noagg_q[issue_stage_slot]
        && stage_aggressor > AGGRESSOR_W'(LAST_PAGE));

  c_neighbor_hcache_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    hcache_update_valid && hcache_update_write && ghost_neighbor_q[hcache_update_slot]);

  // A stage issued again at once is a fault restart or a parity reissue.
  c_neighbor_stage_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_neighbor && ghost_neighbor_q[issue_stage_slot]
        && ghost_stage_q[issue_stage_slot] == slot_q[issue_stage_slot].stage
        && (slot_q[issue_stage_slot].fault_seen || slot_q[issue_stage_slot].parity_seen));

  // ===========================================================================
  // History cache
  // ===========================================================================

  logic end_ok;
  logic end_failed;

  assign end_ok = end_pick_fire && slot_q[end_pick_slot].end_status == ST_OK
      && !slot_q[end_pick_slot].fp_decoded;
  assign end_failed = end_pick_fire && (slot_q[end_pick_slot].end_status == ST_UNCORRECTABLE
      || slot_q[end_pick_slot].end_status == ST_CRC_MISMATCH
      || slot_q[end_pick_slot].end_status == ST_REBUILD_MEMBER);

  // Rebuild updates of the history cache wait behind job ends, so they are
  // matched against the requests still open.
  logic [NUM_SLOTS-1:0] rebuild_clear_open_q;
  logic                 member_write_open_q;
  logic [   SLOT_W-1:0] member_write_slot_q;
  logic                 rebuild_clear_seen;
  logic                 member_write_seen;
  logic                 end_ok_q;
  logic                 end_failed_q;

  assign rebuild_clear_seen = hcache_update_valid && !hcache_update_write && !end_failed_q
      && rebuild_clear_open_q[hcache_update_slot];
  assign member_write_seen = hcache_update_valid && hcache_update_write && !end_ok_q
      && member_write_open_q && member_write_slot_q == hcache_update_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_clear_open_q <= '0;
      member_write_open_q  <= 1'b0;
      member_write_slot_q  <= '0;
      end_ok_q             <= 1'b0;
      end_failed_q         <= 1'b0;
    end else begin
      end_ok_q <= end_ok;
      end_failed_q <= end_failed;
      rebuild_clear_open_q <= (rebuild_clear_open_q
          & ~(NUM_SLOTS'(rebuild_clear_seen) << hcache_update_slot)) | rebuild_clear;
      if (rebuild_write_valid) begin
        member_write_open_q <= 1'b1;
        member_write_slot_q <= rebuild_write_slot;
      end else if (member_write_seen) begin
        member_write_open_q <= 1'b0;
      end
    end
  end

  a_hcache_member_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_write_valid |-> !member_write_open_q);

  a_hcache_write_per_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_ok |=> hcache_update_valid && hcache_update_write
        && hcache_update_slot == $past(
      end_pick_slot
  ));

  a_hcache_write_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    hcache_update_valid && hcache_update_write |-> end_ok_q || member_write_seen);

  a_hcache_clear_per_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_failed |=> hcache_update_valid && !hcache_update_write
        && hcache_update_slot == $past(
      end_pick_slot
  ));

  a_hcache_clear_only_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    hcache_update_valid && !hcache_update_write |-> end_failed_q || rebuild_clear_seen);

  a_hcache_answer_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
    hcache_lookup_valid |-> slot_q[hcache_lookup_slot].lookup_pending);

  a_hcache_start_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid |-> !slot_q[command_tid.slot].lookup_pending);

  // Ghost valid bits, one cycle late to match the read of the answer. An
  // entry cleared by a failure or a commit must never hit.
  logic [HCACHE_ENTRIES-1:0] ghost_valid_q;
  logic [HCACHE_ENTRIES-1:0] ghost_valid_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_valid_q      <= '0;
      ghost_valid_late_q <= '0;
    end else begin
      ghost_valid_late_q <= ghost_valid_q;
      if (regs_retry_commit) begin
        ghost_valid_q <= '0;
      end else if (hcache_update_valid) begin
        ghost_valid_q[hcache_update_index] <= hcache_update_write;
      end
    end
  end

  a_hcache_no_cleared_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    hcache_lookup_valid && hcache_lookup_hit |-> ghost_valid_late_q[hcache_lookup_index]);

  // ===========================================================================
  // Lost reads
  // ===========================================================================

  a_quarantine_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_pick_valid |-> !slot_q[release_pick_slot].quarantined);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_quarantine
    a_quarantine_ended :
    assert property (@(posedge clk) disable iff (!rst_n) slot_q[s].quarantined |-> slot_q[s].ended);
  end

  // ===========================================================================
  // Job end handshake
  // ===========================================================================

  a_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_end_valid && !retry_output_end_ready |=>
      retry_output_end_valid && $stable(
      retry_output_end
  ));

  // ===========================================================================
  // Stalled decodes
  // ===========================================================================

  logic result_counted;

  assign result_counted = result_valid && !result.aborted && !result.fault
      && !result.parity_error && slot_q[result.jid.slot].engine_held
      && slot_q[result.jid.slot].epoch == result.jid.epoch;

  a_stall_not_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result.aborted && !result.fault && !result.parity_error
      |-> !(result.converged && result.stalled));

  // A stalled decode goes on to the next stage or ends, never to a verdict.
  a_stall_no_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_counted && result.stalled |-> !slot_next[result.jid.slot].output_held);

  a_end_stalls_within_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_end_valid |-> retry_output_end.stalls <= retry_output_end.decodes);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_stall
    logic admit_here;
    logic stall_step;

    assign admit_here = sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s);
    assign stall_step = slot_next[s].stalls == slot_q[s].stalls + 1'b1
        && slot_next[s].decodes == slot_q[s].decodes + 1'b1;

    a_stalls_within_decodes :
    assert property (@(posedge clk) disable iff (!rst_n) slot_q[s].stalls <= slot_q[s].decodes);

    a_stalls_clear_at_admission :
    assert property (@(posedge clk) disable iff (!rst_n) admit_here |-> slot_next[s].stalls == '0);

    // Each stall is counted with its own decode.
    a_stall_counted_with_decode :
    assert property (@(posedge clk) disable iff (!rst_n)
      !admit_here && slot_next[s].stalls != slot_q[s].stalls |-> stall_step);
  end

  // ===========================================================================
  // First pass
  // ===========================================================================

  logic [NUM_SLOTS-1:0] first_pass_job_q;
  logic                 bf_result_here;
  logic                 engine_result_here;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_job_q <= '0;
    end else if (sched_retry_admit_valid) begin
      first_pass_job_q[sched_retry_admit.slot] <=
          sched_retry_admit.desc.opcode == DESC_OP_FIRST_PASS;
    end
  end

  assign bf_result_here = bf_retry_result_valid && retry_bf_result_ready
      && slot_q[bf_retry_result.jid.slot].engine_held
      && slot_q[bf_retry_result.jid.slot].epoch == bf_retry_result.jid.epoch;
  assign engine_result_here = result_valid && !(bf_retry_result_valid && retry_bf_result_ready)
      && slot_q[result.jid.slot].engine_held
      && slot_q[result.jid.slot].epoch == result.jid.epoch;

  // Each engine kind decodes only its own jobs.
  a_bf_result_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n) bf_result_here |-> first_pass_of(
      slot_q[bf_retry_result.jid.slot]
  ));

  a_engine_result_walk :
  assert property (@(posedge clk) disable iff (!rst_n) engine_result_here |-> !first_pass_of(
      slot_q[result.jid.slot]
  ));

  a_bf_result_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    bf_retry_result_valid && retry_bf_result_ready |-> result == bf_retry_result);

  a_ready_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_sched_ready_valid |-> retry_sched_ready.first_pass
        == first_pass_of(
      slot_q[retry_sched_ready.jid.slot]
  ));

  a_record_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_end_valid && retry_output_end.fp_decoded |-> retry_output_end.fp_ran
        && (retry_output_end.status == ST_OK || retry_output_end.status == ST_DMA_ERROR)
        && retry_output_end.decodes == '0 && retry_output_end.stalls == '0
        && retry_output_end.stage == '0);

  a_record_fp_of_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_end_valid && !first_pass_job_q[retry_output_end.jid.slot]
        |-> !retry_output_end.fp_ran && !retry_output_end.fp_decoded);

  // Outcomes of the first pass
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the repeat marks are read.
  slot_state_t bf_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        fp_end;

  assign bf_slot = slot_q[bf_retry_result.jid.slot];
  assign fp_end  = end_pick_fire && slot_q[end_pick_slot].fp_decoded;

  c_first_pass_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    fp_end && slot_q[end_pick_slot].end_status == ST_OK);

  c_first_pass_dma :
  cover property (@(posedge clk) disable iff (!rst_n)
    fp_end && slot_q[end_pick_slot].end_status == ST_DMA_ERROR);

  c_first_pass_not_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
    bf_result_here && !bf_retry_result.converged && !bf_retry_result.aborted
        && !bf_retry_result.fault && !bf_retry_result.parity_error);

  c_first_pass_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
    output_retry_verdict_valid && output_retry_verdict.verdict == VERDICT_CRC
        && first_pass_of(
      slot_q[output_retry_verdict.jid.slot]
  ) && slot_q[output_retry_verdict.jid.slot].phase == PH_VERDICT);

  c_first_pass_parity_once :
  cover property (@(posedge clk) disable iff (!rst_n)
    bf_result_here && bf_retry_result.parity_error && !bf_slot.parity_seen);

  c_first_pass_parity_twice :
  cover property (@(posedge clk) disable iff (!rst_n)
    bf_result_here && bf_retry_result.parity_error && bf_slot.parity_seen);

  c_first_pass_fault_once :
  cover property (@(posedge clk) disable iff (!rst_n)
    bf_result_here && bf_retry_result.fault && !bf_slot.fault_seen);

  c_first_pass_fault_twice :
  cover property (@(posedge clk) disable iff (!rst_n)
    bf_result_here && bf_retry_result.fault && bf_slot.fault_seen);

  c_first_pass_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) bf_result_here && bf_retry_result.aborted);

  c_first_pass_walk_after :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire && slot_q[end_pick_slot].fp_ran && !slot_q[end_pick_slot].fp_decoded);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_first_pass
    c_first_pass_upset :
    cover property (@(posedge clk) disable iff (!rst_n) slot_q[s].owned && first_pass_of(
        slot_q[s]
    ) && !$onehot(
        slot_q[s].phase
    ));

    a_first_pass_of_opcode :
    assert property (@(posedge clk) disable iff (!rst_n)
      !first_pass_job_q[s] && slot_q[s].owned |-> !first_pass_of(
        slot_q[s]
    ) && !slot_q[s].fp_ran);

    a_first_pass_no_decodes :
    assert property (@(posedge clk) disable iff (!rst_n) slot_q[s].owned && first_pass_of(
        slot_q[s]
    ) |-> slot_q[s].decodes == '0);

    // The counted first-pass result leaves the job with the output or walking.
    a_first_pass_ran_once :
    assert property (@(posedge clk) disable iff (!rst_n) slot_q[s].owned && first_pass_of(
        slot_q[s]
    ) && !slot_q[s].ended |-> slot_q[s].fp_ran == slot_q[s].output_held);

    a_fp_decoded_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned && slot_q[s].fp_decoded |-> slot_q[s].fp_ran && slot_q[s].ended);
  end
  // ===========================================================================
  // Formal proof properties
  // ===========================================================================

  localparam int DECODE_COUNT_W = STAGE_CNT_W + 1;

  logic [NUM_SLOTS-1:0] end_taken_q;
  logic                 end_handshake;

  assign end_handshake = retry_output_end_valid && retry_output_end_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_taken_q <= '0;
    end else begin
      if (sched_retry_admit_valid) begin
        end_taken_q[sched_retry_admit.slot] <= 1'b0;
      end
      if (end_handshake) begin
        end_taken_q[retry_output_end.jid.slot] <= 1'b1;
      end
    end
  end

  // Job end taken once
  a_end_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_handshake |-> end_sent_q[retry_output_end.jid.slot]
        && !end_taken_q[retry_output_end.jid.slot]);

  a_release_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_pick_valid |-> end_taken_q[release_pick_slot]);

  // Stopped jobs start nothing
  a_no_stage_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_pick_valid |-> !slot_q[issue_pick_slot].stop_pending);

  a_no_ready_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_pick_fire |-> !slot_q[ready_pick_slot].stop_pending);

  // stages start and jobs are handed out only for live jobs
  a_start_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_pick_valid |-> slot_q[issue_pick_slot].owned && !slot_q[issue_pick_slot].ended
        && slot_q[issue_pick_slot].phase == PH_START);

  a_ready_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_pick_fire |-> slot_q[ready_pick_slot].owned && !slot_q[ready_pick_slot].ended);

  // One counted decode per stage
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_formal_slot
    logic [STAGE_CNT_W-1:0] stage_limit;

    assign stage_limit = (slot_q[s].length == '0) ? STAGE_CNT_W'(1) : slot_q[s].length;

    a_decodes_within_table :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> DECODE_COUNT_W'(slot_q[s].decodes) <= DECODE_COUNT_W'(stage_limit));
  end

  // A queued job is on its way to an engine or held by one.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_formal_queued
    a_queued_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned && !slot_q[s].ended && slot_q[s].phase == PH_QUEUED
        |-> slot_q[s].ready_pending || slot_q[s].engine_held);

    a_recover_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned && !slot_q[s].ended && slot_q[s].phase == PH_RECOVER
        |-> slot_q[s].engine_held && slot_q[s].fault_seen);

    a_ready_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].ready_pending |-> slot_q[s].owned && !slot_q[s].ended && !slot_q[s].output_held
        && (slot_q[s].phase == PH_QUEUED || !$onehot(
        slot_q[s].phase
    )));
  end

endmodule

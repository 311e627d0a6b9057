// =============================================================================
// lsh_retry_checker.sv : retry sequencer assertions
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
    input owner_ctx_t                           owner,
    input rebuild_step_t                        rebuild_step,
    input logic                                 retry_output_rb_valid,
    input lsh_rb_cmd_t                          retry_output_rb,
    input logic                                 output_retry_rb_ready,
    input logic                                 member_counted,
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
  lsh_rcmd_t command;
  /* verilator lint_on UNUSEDSIGNAL */
  assign command = lsh_rcmd_t'(m_axis_rcmd_tdata);

  a_rcmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid && !m_axis_rcmd_tready |=> m_axis_rcmd_tvalid && $stable(
      m_axis_rcmd_tdata
  ));

  // Expectation before commands
  a_rcmd_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid |-> slot_q[command.tag.slot].epoch == command.tag.epoch
        && slot_q[command.tag.slot].outstanding != '0);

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
        ghost_read_sent_q[command.tag.slot] <= 1'b1;
      end else if (command_fire) begin
        ghost_victims_q[command.tag.slot] <= ghost_victims_q[command.tag.slot] + 1'b1;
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
  assign command_aggressor = AGGRESSOR_W'(ghost_page_q[command.tag.slot]) + AGGRESSOR_W'($signed(
      ghost_delta_q[slot_q[command.tag.slot].bank][
        {ghost_page_type_q[command.tag.slot], command.page_type}]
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
    command_fire && !command_is_neighbor && ghost_neighbor_q[command.tag.slot]
      |-> ghost_victims_q[command.tag.slot] < VICTIM_COUNT_W'(NEIGHBOR_MAX_VICTIM_READS));

  a_neighbor_read_of_neighbor_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && issue_stage_mask[NEIGHBOR_STROBE] |-> issue_stage_neighbor
        && !slot_q[issue_stage_slot].first_pass && !ghost_noagg_q[issue_stage_slot]);

  a_neighbor_read_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire && command_is_neighbor |-> ghost_read_due_q[command.tag.slot]
        && !ghost_read_sent_q[command.tag.slot] && !ghost_noagg_q[command.tag.slot]);

  a_neighbor_read_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_fire |-> !ghost_read_sent_q[command.tag.slot]);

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
    m_axis_rcmd_tvalid |-> !slot_q[command.tag.slot].lookup_pending);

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
  // Rebuild: owner and grant
  // ===========================================================================

  localparam int MEMBER_COUNT_W = STRIPE_ENTRY_W + 1;
  localparam int BOUND_W = RB_DECODES_W + 2;

  logic [NUM_SLOTS-1:0] owner_state;
  logic [NUM_SLOTS-1:0] waiting;
  logic                 owner_end;
  logic                 rb_command_fire;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owner_state[s] = slot_q[s].owned && !slot_q[s].ended && (slot_q[s].rb_state == RBS_SETUP
          || slot_q[s].rb_state == RBS_MEMBER || slot_q[s].rb_state == RBS_FINAL);
      waiting[s] = slot_q[s].owned && !slot_q[s].ended && !slot_q[s].stop_pending
          && slot_q[s].rb_state == RBS_WAIT;
    end
  end

  assign owner_end = end_pick_fire && owner.valid && end_pick_slot == owner.slot;
  assign rb_command_fire = retry_output_rb_valid && output_retry_rb_ready;

  a_rb_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(owner_state) <= 1);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_rebuild_owner
    a_rb_owner_state_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner_state[s] |-> owner.valid && owner.slot == SLOT_W'(s));

    a_rb_only_rebuild_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned && !slot_q[s].rebuild && $onehot(
        slot_q[s].rb_state
    ) |-> slot_q[s].rb_state == RBS_NONE);
  end

  // The owner keeps the accumulator until its job end is handed on.
  a_rb_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid && !owner_end |=> owner.valid && owner.slot == $past(
      owner.slot
  ));

  a_rb_owner_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> slot_q[owner.slot].owned
        && !(release_pick_valid && release_pick_slot == owner.slot));

  a_rb_owner_ends_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner_end |=> retry_output_rb_valid && retry_output_rb.op == RB_RELEASE
        && retry_output_rb.jid.slot == $past(
      end_pick_slot
  ));

  // Accumulator held from the owner command to the release, as the output sees it
  logic              accumulator_held_q;
  logic [SLOT_W-1:0] accumulator_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_held_q <= 1'b0;
      accumulator_slot_q <= '0;
    end else if (rb_command_fire && retry_output_rb.op == RB_OWN) begin
      accumulator_held_q <= 1'b1;
      accumulator_slot_q <= retry_output_rb.jid.slot;
    end else if (rb_command_fire && retry_output_rb.op == RB_RELEASE) begin
      accumulator_held_q <= 1'b0;
    end
  end

  a_rb_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.grant_fire |-> !owner.valid && owner_state == '0 && !accumulator_held_q
        && !retry_output_rb_valid);

  a_rb_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.grant_fire |-> waiting[rebuild_step.grant_slot]);

  a_rb_own_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_command_fire && retry_output_rb.op == RB_OWN |-> !accumulator_held_q
        || accumulator_slot_q == retry_output_rb.jid.slot);

  a_rb_command_of_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_command_fire && retry_output_rb.op != RB_OWN |-> accumulator_held_q
        && accumulator_slot_q == retry_output_rb.jid.slot);

  a_rb_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_rb_valid && !output_retry_rb_ready |=> retry_output_rb_valid && $stable(
      retry_output_rb
  ));

  // ===========================================================================
  // Rebuild: members in map order
  // ===========================================================================

  // Ghost copy of the stripe maps and of each job's own die
  logic              [3:0] member_channel_q;
  logic              [3:0] member_die_q;
  logic                    member_known_q;
  lsh_stripe_entry_t       ghost_stripe_q       [NUM_BANKS] [NUM_STRIPE_MAPS][STRIPE_ENTRIES];
  logic              [3:0] ghost_channel_q      [NUM_SLOTS];
  logic              [3:0] ghost_die_q          [NUM_SLOTS];
  logic                    ghost_member_stage_q [NUM_SLOTS];
  logic              [3:0] ghost_stage_channel_q[NUM_SLOTS];
  logic              [3:0] ghost_stage_die_q    [NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int m = 0; m < NUM_STRIPE_MAPS; m++) begin
          for (int e = 0; e < STRIPE_ENTRIES; e++) begin
            ghost_stripe_q[b][m][e] <= '0;
          end
        end
      end
    end else if (regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_STRIPE) begin
      ghost_stripe_q[regs_all_tbl_wr.bank][regs_all_tbl_wr.index[STRIPE_MAP_W+STRIPE_ENTRY_W-1:
          STRIPE_ENTRY_W]][regs_all_tbl_wr.index[STRIPE_ENTRY_W-1:0]] <=
          regs_all_tbl_wr.data[$bits(lsh_stripe_entry_t)-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        ghost_channel_q[s]       <= '0;
        ghost_die_q[s]           <= '0;
        ghost_member_stage_q[s]  <= 1'b0;
        ghost_stage_channel_q[s] <= '0;
        ghost_stage_die_q[s]     <= '0;
      end
    end else begin
      if (sched_retry_admit_valid) begin
        ghost_channel_q[sched_retry_admit.slot]      <= sched_retry_admit.desc.channel;
        ghost_die_q[sched_retry_admit.slot]          <= sched_retry_admit.desc.die;
        ghost_member_stage_q[sched_retry_admit.slot] <= 1'b0;
      end
      if (issue_stage_valid) begin
        ghost_member_stage_q[issue_stage_slot] <= slot_q[issue_stage_slot].rb_state == RBS_MEMBER;
        if (slot_q[issue_stage_slot].rb_state == RBS_MEMBER) begin
          ghost_stage_channel_q[issue_stage_slot] <= member_channel_q;
          ghost_stage_die_q[issue_stage_slot]     <= member_die_q;
        end else begin
          ghost_stage_channel_q[issue_stage_slot] <= ghost_channel_q[issue_stage_slot];
          ghost_stage_die_q[issue_stage_slot]     <= ghost_die_q[issue_stage_slot];
        end
      end
    end
  end

  // Members of the owner's map, and the one after the member last started
  lsh_stripe_entry_t                      owner_map          [STRIPE_ENTRIES];
  logic              [STRIPE_ENTRIES-1:0] owner_members;
  logic              [MEMBER_COUNT_W-1:0] owner_member_count;
  logic              [STRIPE_ENTRIES-1:0] members_done_q;
  logic                                   member_next_valid;
  logic              [STRIPE_ENTRY_W-1:0] member_next_index;

  always_comb begin
    owner_member_count = '0;
    member_next_valid  = 1'b0;
    member_next_index  = '0;
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      owner_map[e] = ghost_stripe_q[slot_q[owner.slot].bank][slot_q[owner.slot].stripe_map][e];
      owner_members[e] = owner_map[e].valid && !(owner_map[e].channel == ghost_channel_q[owner.slot]
          && owner_map[e].die == ghost_die_q[owner.slot]);
      owner_member_count = owner_member_count + MEMBER_COUNT_W'(owner_members[e]);
    end
    for (int e = STRIPE_ENTRIES - 1; e >= 0; e--) begin
      if (owner_members[e] && !members_done_q[e]) begin
        member_next_valid = 1'b1;
        member_next_index = STRIPE_ENTRY_W'(e);
      end
    end
  end

  // Members start in map order, each once a pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      members_done_q   <= '0;
      member_channel_q <= '0;
      member_die_q     <= '0;
      member_known_q   <= 1'b0;
    end else begin
      if (rebuild_step.own_sent) begin
        members_done_q <= '0;
      end else if (rebuild_step.member_start) begin
        for (int e = 0; e < STRIPE_ENTRIES; e++) begin
          if (e <= int'(member_next_index)) begin
            members_done_q[e] <= 1'b1;
          end
        end
        member_channel_q <= owner_map[member_next_index].channel;
        member_die_q     <= owner_map[member_next_index].die;
        member_known_q   <= 1'b1;
      end
    end
  end

  a_rb_member_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.member_start |-> member_next_valid);

  a_rb_member_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.member_start |=> owner.channel == member_channel_q
        && owner.die == member_die_q);

  a_rb_final_after_members :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.final_sent |-> !member_next_valid);

  // A member stage reads the member's die, and a stage of the walk the job's own.
  a_rb_member_stage_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && slot_q[issue_stage_slot].rb_state == RBS_MEMBER |-> member_known_q);

  a_rb_read_die :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid |-> command.channel == ghost_stage_channel_q[command.tag.slot]
        && command.die == ghost_stage_die_q[command.tag.slot]);

  // The member command of the stage's epoch went out before its first read.
  logic     member_command_valid_q;
  lsh_jid_t member_command_jid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_command_valid_q <= 1'b0;
      member_command_jid_q   <= '0;
    end else if (rb_command_fire && retry_output_rb.op == RB_MEMBER) begin
      member_command_valid_q <= 1'b1;
      member_command_jid_q   <= retry_output_rb.jid;
    end
  end

  a_rb_member_command_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rcmd_tvalid && ghost_member_stage_q[command.tag.slot] |-> member_command_valid_q
        && member_command_jid_q == command.tag);

  // ===========================================================================
  // Rebuild: member decode bounds
  // ===========================================================================

  logic [STAGE_CNT_W:0] walk_decodes_q;
  logic [  BOUND_W-1:0] total_decodes_q;
  logic [  BOUND_W-1:0] walk_starts_q;
  logic [  BOUND_W-1:0] total_starts_q;
  logic [  BOUND_W-1:0] decode_bound;
  logic                 member_stage_pick;

  assign decode_bound = BOUND_W'(2) * BOUND_W'(slot_q[owner.slot].length)
      * BOUND_W'(owner_member_count);
  assign member_stage_pick = issue_pick_valid && owner.valid && issue_pick_slot == owner.slot
      && slot_q[owner.slot].rb_state == RBS_MEMBER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_decodes_q  <= '0;
      total_decodes_q <= '0;
      walk_starts_q   <= '0;
      total_starts_q  <= '0;
    end else begin
      if (rebuild_step.grant_fire) begin
        total_decodes_q <= '0;
        total_starts_q  <= '0;
      end else begin
        total_decodes_q <= total_decodes_q + BOUND_W'(member_counted);
        total_starts_q  <= total_starts_q + BOUND_W'(member_stage_pick);
      end
      if (rebuild_step.grant_fire || rebuild_step.member_start || rebuild_step.own_sent) begin
        walk_decodes_q <= '0;
        walk_starts_q  <= '0;
      end else begin
        walk_decodes_q <= walk_decodes_q + (STAGE_CNT_W + 1)'(member_counted);
        walk_starts_q  <= walk_starts_q + BOUND_W'(member_stage_pick);
      end
    end
  end

  a_rb_counted_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    member_counted |-> owner.valid && slot_q[owner.slot].rb_state == RBS_MEMBER
        && result_valid && result.jid.slot == owner.slot);

  a_rb_walk_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> walk_decodes_q <= (STAGE_CNT_W + 1)'(slot_q[owner.slot].length));

  a_rb_walk_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> (STAGE_CNT_W + 1)'(owner.member_decodes) == walk_decodes_q);

  a_rb_total_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> total_decodes_q <= decode_bound
        && BOUND_W'(owner.decodes) == total_decodes_q);

  a_rb_members_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> MEMBER_COUNT_W'(owner.members) <= MEMBER_COUNT_W'(2) * owner_member_count);

  // Each stage repeat and the restart take one of the job's two allowances.
  a_rb_walk_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> walk_starts_q <= BOUND_W'(slot_q[owner.slot].length) + BOUND_W'(2));

  a_rb_total_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> total_starts_q <= decode_bound + BOUND_W'(2));

  // Counts only for the owner
  a_rb_record_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire && !owner_end |=> retry_output_end.rb_members == '0
        && retry_output_end.rb_decodes == '0 && !retry_output_end.rb_restarted);

  // ===========================================================================
  // Rebuild: cover points
  // ===========================================================================

  logic [NUM_QUEUES-1:0] queues_waiting;
  logic                  end_stopped;

  always_comb begin
    queues_waiting = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (waiting[s]) begin
        queues_waiting[slot_q[s].job_queue] = 1'b1;
      end
    end
  end

  assign end_stopped = end_pick_fire && (slot_q[end_pick_slot].end_status == ST_ABORTED
      || slot_q[end_pick_slot].end_status == ST_TIMEOUT);

  c_rb_bad_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire && slot_q[end_pick_slot].end_status == ST_BAD_STRIPE);

  c_rb_grant_queues_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_step.grant_fire && $countones(
      queues_waiting
  ) >= 2);

  c_rb_member_stage_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue_stage_valid && slot_q[issue_stage_slot].rb_state == RBS_MEMBER
        && ghost_member_stage_q[issue_stage_slot]
        && ghost_stage_q[issue_stage_slot] == slot_q[issue_stage_slot].stage
        && (slot_q[issue_stage_slot].fault_seen || slot_q[issue_stage_slot].parity_seen));

  c_rb_restarted :
  cover property (@(posedge clk) disable iff (!rst_n)
    rebuild_step.own_sent && slot_q[owner.slot].rb_restarted);

  c_rb_member_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire && slot_q[end_pick_slot].end_status == ST_REBUILD_MEMBER);

  c_rb_rebuilt :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_pick_fire && slot_q[end_pick_slot].end_status == ST_REBUILT);

  c_rb_stop_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_stopped && slot_q[end_pick_slot].rb_state == RBS_WAIT);

  c_rb_stop_member_stage :
  cover property (@(posedge clk) disable iff (!rst_n)
    end_stopped && owner_end && slot_q[end_pick_slot].rb_state == RBS_MEMBER);

  c_rb_stop_final :
  cover property (@(posedge clk) disable iff (!rst_n)
    owner_end && slot_q[end_pick_slot].rb_state == RBS_FINAL
        && slot_q[end_pick_slot].stop_pending);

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

  // ===========================================================================
  // Formal proof properties: repeats after parity errors and faults
  // ===========================================================================

  // Hand-outs and stage starts are counted apart for the walk and the first
  // pass, and together. The parity and fault marks are shared by the job, so
  // the first pass can take both repeats.
  localparam int REPEAT_COUNT_W = STAGE_CNT_W + 2;
  localparam int FIRST_PASS_LIMIT = 3;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_formal_repeat
    logic [   STAGE_CNT_W-1:0] stage_limit;
    logic [REPEAT_COUNT_W-1:0] walk_handout_count_q;
    logic [REPEAT_COUNT_W-1:0] walk_start_count_q;
    logic [REPEAT_COUNT_W-1:0] first_handout_count_q;
    logic [REPEAT_COUNT_W-1:0] first_start_count_q;
    logic [REPEAT_COUNT_W-1:0] handout_count;
    logic [REPEAT_COUNT_W-1:0] start_count;
    logic [REPEAT_COUNT_W-1:0] marks;
    logic [REPEAT_COUNT_W-1:0] repeat_budget;
    logic [REPEAT_COUNT_W-1:0] walk_budget;
    logic [REPEAT_COUNT_W-1:0] first_budget;
    logic                      ended_early;
    logic                      recovering;
    logic                      stage_open;
    logic                      in_first;
    logic                      in_member;

    assign stage_limit = (slot_q[s].length == '0) ? STAGE_CNT_W'(1) : slot_q[s].length;
    assign in_first = first_pass_of(slot_q[s]);
    assign in_member = slot_q[s].rb_state == RBS_MEMBER;

    // hand-outs to the engines and stage starts of the job in the slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_handout_count_q  <= '0;
        walk_start_count_q    <= '0;
        first_handout_count_q <= '0;
        first_start_count_q   <= '0;
      end else if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s)) begin
        walk_handout_count_q  <= '0;
        walk_start_count_q    <= '0;
        first_handout_count_q <= '0;
        first_start_count_q   <= '0;
      end else begin
        if (ready_pick_fire && ready_pick_slot == SLOT_W'(s) && in_first) begin
          first_handout_count_q <= first_handout_count_q + 1'b1;
        end
        if (ready_pick_fire && ready_pick_slot == SLOT_W'(s) && !in_first && !in_member) begin
          walk_handout_count_q <= walk_handout_count_q + 1'b1;
        end
        if (issue_pick_valid && issue_pick_slot == SLOT_W'(s) && in_first) begin
          first_start_count_q <= first_start_count_q + 1'b1;
        end
        if (issue_pick_valid && issue_pick_slot == SLOT_W'(s) && !in_first && !in_member) begin
          walk_start_count_q <= walk_start_count_q + 1'b1;
        end
      end
    end

    assign handout_count = walk_handout_count_q + first_handout_count_q;
    assign start_count = walk_start_count_q + first_start_count_q;

    // Each repeat is paid for by the parity or fault mark it set, and a job
    // that ends early owes one hand-out or stage that was never counted.
    assign ended_early = slot_q[s].ended
        && DECODE_COUNT_W'(slot_q[s].decodes) < DECODE_COUNT_W'(stage_limit);
    assign marks = REPEAT_COUNT_W'(slot_q[s].parity_seen) + REPEAT_COUNT_W'(slot_q[s].fault_seen);
    assign repeat_budget = REPEAT_COUNT_W'(slot_q[s].decodes) + REPEAT_COUNT_W'(slot_q[s].fp_ran)
        + marks + REPEAT_COUNT_W'(ended_early);
    assign walk_budget = REPEAT_COUNT_W'(slot_q[s].decodes) + marks + REPEAT_COUNT_W'(ended_early);
    assign first_budget = REPEAT_COUNT_W'(slot_q[s].fp_ran) + marks
        + REPEAT_COUNT_W'(slot_q[s].ended && !slot_q[s].fp_ran);
    assign recovering = slot_q[s].phase == PH_RECOVER && !in_member;
    assign stage_open = !slot_q[s].ended && !slot_q[s].output_held && !in_member
        && slot_q[s].phase != PH_START && slot_q[s].phase != PH_VERDICT
        && slot_q[s].phase != PH_ENDED && slot_q[s].phase != PH_IDLE && !recovering;

    // L counted decodes, one repeat after a parity error and one after a
    // control or engine fault, and one counted first-pass decode
    a_handouts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> walk_handout_count_q <= REPEAT_COUNT_W'(stage_limit) + REPEAT_COUNT_W'(2));

    a_starts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> walk_start_count_q <= REPEAT_COUNT_W'(stage_limit) + REPEAT_COUNT_W'(2));

    a_first_handouts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> first_handout_count_q <= REPEAT_COUNT_W'(FIRST_PASS_LIMIT));

    a_first_starts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> first_start_count_q <= REPEAT_COUNT_W'(FIRST_PASS_LIMIT));

    a_all_handouts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> handout_count
        <= REPEAT_COUNT_W'(stage_limit) + REPEAT_COUNT_W'(2) + REPEAT_COUNT_W'(slot_q[s].fp_ran));

    a_all_starts_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] |-> start_count
        <= REPEAT_COUNT_W'(stage_limit) + REPEAT_COUNT_W'(2) + REPEAT_COUNT_W'(slot_q[s].fp_ran));

    a_handouts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> handout_count + REPEAT_COUNT_W'(recovering)
        <= repeat_budget + REPEAT_COUNT_W'(slot_q[s].engine_held && !in_member));

    a_starts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> start_count <= repeat_budget + REPEAT_COUNT_W'(stage_open));

    a_walk_handouts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> walk_handout_count_q + REPEAT_COUNT_W'(recovering && !in_first)
        <= walk_budget + REPEAT_COUNT_W'(slot_q[s].engine_held && !in_first && !in_member));

    a_walk_starts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> walk_start_count_q <= walk_budget + REPEAT_COUNT_W'(stage_open && !in_first));

    a_first_handouts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> first_handout_count_q + REPEAT_COUNT_W'(recovering && in_first)
        <= first_budget + REPEAT_COUNT_W'(slot_q[s].engine_held && in_first));

    a_first_starts_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> first_start_count_q <= first_budget + REPEAT_COUNT_W'(stage_open && in_first));
  end

endmodule

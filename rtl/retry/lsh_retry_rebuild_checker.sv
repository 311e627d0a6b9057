// =============================================================================
// lsh_retry_rebuild_checker.sv : rebuild and job bound assertions
// =============================================================================

module lsh_retry_rebuild_checker
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                  regs_all_tbl_wr,
    input logic                         sched_retry_admit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot, the rebuild flag and the job's own die are all the checker needs.
    input lsh_admit_t                   sched_retry_admit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         retry_sched_release_valid,
    input logic            [SLOT_W-1:0] retry_sched_release_slot,
    input logic            [RCMD_W-1:0] m_axis_rcmd_tdata,
    input logic            [ TID_W-1:0] m_axis_rcmd_tid,
    input logic                         m_axis_rcmd_tvalid,
    input logic                         retry_output_end_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the rebuild fields of the record are checked here.
    input lsh_job_end_t                 retry_output_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_state_t                  slot_q                   [NUM_SLOTS],
    input logic                         release_pick_valid,
    input logic            [SLOT_W-1:0] release_pick_slot,
    input logic                         end_pick_fire,
    input logic            [SLOT_W-1:0] end_pick_slot,
    input logic                         issue_pick_valid,
    input logic            [SLOT_W-1:0] issue_pick_slot,
    input logic                         issue_stage_valid,
    input logic            [SLOT_W-1:0] issue_stage_slot,
    input logic                         ready_pick_fire,
    input logic            [SLOT_W-1:0] ready_pick_slot,
    input logic                         result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The histogram and cycle count are not checked here.
    input lsh_dec_result_t              result,
    /* verilator lint_on UNUSEDSIGNAL */
    input owner_ctx_t                   owner,
    input rebuild_step_t                rebuild_step,
    input logic                         retry_output_rb_valid,
    input lsh_rb_cmd_t                  retry_output_rb,
    input logic                         output_retry_rb_ready,
    input logic                         member_counted
);

  localparam int NUM_BANKS = 2;

  // ===========================================================================
  // Ghost slot ownership, job ends and stages
  // ===========================================================================

  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] end_sent_q;
  logic [NUM_SLOTS-1:0] rebuild_job_q;
  logic [NUM_SLOTS-1:0] granted_q;
  logic [  STAGE_W-1:0] ghost_stage_q [NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      end_sent_q    <= '0;
      rebuild_job_q <= '0;
      granted_q     <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        ghost_stage_q[s] <= '0;
      end
    end else begin
      if (sched_retry_admit_valid) begin
        live_q[sched_retry_admit.slot]        <= 1'b1;
        end_sent_q[sched_retry_admit.slot]    <= 1'b0;
        rebuild_job_q[sched_retry_admit.slot] <= sched_retry_admit.desc.rebuild;
        granted_q[sched_retry_admit.slot]     <= 1'b0;
      end
      if (rebuild_step.grant_fire) begin
        granted_q[rebuild_step.grant_slot] <= 1'b1;
      end
      if (end_pick_fire) begin
        end_sent_q[end_pick_slot] <= 1'b1;
      end
      if (retry_sched_release_valid) begin
        live_q[retry_sched_release_slot] <= 1'b0;
      end
      if (issue_stage_valid) begin
        ghost_stage_q[issue_stage_slot] <= slot_q[issue_stage_slot].stage;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the die and channel of a read command and the epoch's low bits are
  // checked here.
  lsh_rcmd_t     command;
  lsh_sense_id_t command_tid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign command = lsh_rcmd_t'(m_axis_rcmd_tdata);
  assign command_tid = lsh_sense_id_t'(m_axis_rcmd_tid);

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
    m_axis_rcmd_tvalid |-> command.channel == ghost_stage_channel_q[command_tid.slot]
        && command.die == ghost_stage_die_q[command_tid.slot]);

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
    m_axis_rcmd_tvalid && ghost_member_stage_q[command_tid.slot] |-> member_command_valid_q
        && member_command_jid_q.slot == command_tid.slot
        && member_command_jid_q.epoch == EPOCH_W'(command_tid.epoch));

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
  // Formal proof properties: repeats after parity errors and faults
  // ===========================================================================

  // Hand-outs and stage starts are counted apart for the walk and the first
  // pass, and together. The parity and fault marks are shared by the job, so
  // the first pass can take both repeats.
  localparam int DECODE_COUNT_W = STAGE_CNT_W + 1;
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

  // ===========================================================================
  // Formal proof properties: rebuild
  // ===========================================================================

  localparam int CHECK_LATENCY = 3;
  localparam int GRANT_LATENCY = 3;

  logic        [    NUM_SLOTS-1:0] parked;
  logic                            accumulator_free;
  logic        [              1:0] owner_commands_q;
  logic        [      BOUND_W-1:0] total_members_q;
  logic        [CHECK_LATENCY-1:0] check_valid_q;
  logic        [       SLOT_W-1:0] check_slot_q     [CHECK_LATENCY];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the owner's phase, flags and rebuild state are read.
  slot_state_t                     owner_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      parked[s] = slot_q[s].owned && !slot_q[s].ended
          && (slot_q[s].rb_state == RBS_CHECK || slot_q[s].rb_state == RBS_WAIT);
    end
  end

  assign accumulator_free = !owner.valid && !retry_output_rb_valid;
  assign owner_slot       = slot_q[owner.slot];

  // owner commands and member walks of the job in hand, and map checks in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_commands_q <= '0;
      total_members_q  <= '0;
      check_valid_q    <= '0;
      for (int k = 0; k < CHECK_LATENCY; k++) begin
        check_slot_q[k] <= '0;
      end
    end else begin
      if (rebuild_step.grant_fire) begin
        owner_commands_q <= '0;
        total_members_q  <= '0;
      end else begin
        owner_commands_q <= owner_commands_q + 2'(rebuild_step.own_sent);
        total_members_q  <= total_members_q + BOUND_W'(rebuild_step.member_start);
      end
      check_valid_q   <= {check_valid_q[CHECK_LATENCY-2:0], rebuild_step.check_fire};
      check_slot_q[0] <= rebuild_step.check_slot;
      for (int k = 1; k < CHECK_LATENCY; k++) begin
        check_slot_q[k] <= check_slot_q[k-1];
      end
    end
  end

  // Only jobs with rebuild set enter a rebuild, and the accumulator is owned
  // by a granted job until its end is handed on.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_formal_rebuild
    logic owner_here;
    logic check_in_flight;

    assign owner_here = owner.valid && owner.slot == SLOT_W'(s);
    always_comb begin
      check_in_flight = 1'b0;
      for (int k = 0; k < CHECK_LATENCY; k++) begin
        if (check_valid_q[k] && check_slot_q[k] == SLOT_W'(s)) begin
          check_in_flight = 1'b1;
        end
      end
    end

    a_rb_flag_of_descriptor :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned |-> slot_q[s].rebuild == rebuild_job_q[s]);

    a_rb_clear_never_entered :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] && !rebuild_job_q[s] |-> slot_q[s].rb_state == RBS_NONE && !slot_q[s].rb_entered
        && !owner_here);

    a_rb_entered_after_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[s].owned && slot_q[s].rb_entered |-> slot_q[s].decodes == slot_q[s].length
        && !first_pass_of(
        slot_q[s]
    ));

    a_rb_owner_until_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_q[s] && granted_q[s] |-> owner_here == !end_sent_q[s]);

    // A parked job has its map check due or in flight and its watchdog held,
    // and an owner runs under REBUILD_WDOG until it is stopped.
    a_rb_check_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      parked[s] && slot_q[s].rb_state == RBS_CHECK && slot_q[s].rb_check_sent
        |-> check_in_flight);

    a_rb_parked_unarmed :
    assert property (@(posedge clk) disable iff (!rst_n) parked[s] |-> !slot_q[s].armed);

    a_rb_owner_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner_state[s] |-> slot_q[s].armed || slot_q[s].stop_pending);

    // A parked job and an owner between members wait in PH_START.
    a_rb_parked_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      parked[s] || (owner_state[s] && slot_q[s].rb_state == RBS_SETUP)
        |-> !slot_q[s].engine_held && !slot_q[s].output_held && !slot_q[s].ready_pending
        && (slot_q[s].phase == PH_START || !$onehot(
        slot_q[s].phase
    )));

    a_rb_member_result_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result.jid.slot == SLOT_W'(s) && slot_q[s].engine_held
        && slot_q[s].epoch == result.jid.epoch && slot_q[s].rb_state == RBS_MEMBER
        && !result.aborted && !result.fault && !result.parity_error |-> member_counted);
  end

  a_rb_owner_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> live_q[owner.slot] && !end_sent_q[owner.slot] && granted_q[owner.slot]);

  a_rb_check_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid_q[CHECK_LATENCY-1] |-> rebuild_step.check_done_valid
        && rebuild_step.check_done_slot == check_slot_q[CHECK_LATENCY-1]);

  // A waiting job is granted once the accumulator has been free over the
  // grant latency, unless a job that waited then has left.
  a_rb_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) accumulator_free && $past(
      accumulator_free, 1
  ) && $past(
      accumulator_free, 2
  ) && $past(
      accumulator_free, GRANT_LATENCY
  ) && $past(
      waiting, GRANT_LATENCY
  ) != '0 && ($past(
      waiting, GRANT_LATENCY
  ) & ~waiting) == '0 |-> rebuild_step.grant_fire);

  // Owner commands are the grant and one restart, and each pass walks every
  // member once.
  a_rb_owner_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> 3'(owner_commands_q) + 3'(owner_slot.rb_own_pending)
        <= 3'd1 + 3'(owner_slot.rb_restarted));

  a_rb_members_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid |-> BOUND_W'(owner.members) == total_members_q);

  a_rb_member_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid && owner_state[owner.slot] && owner_slot.rb_state == RBS_SETUP
        && !owner_slot.rb_own_pending |-> member_next_valid);

  a_rb_final_all_members :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid && owner_state[owner.slot] && owner_slot.rb_state == RBS_FINAL
        && !owner_slot.rb_own_pending |-> !member_next_valid);

  a_rb_final_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid && owner_state[owner.slot] && owner_slot.rb_state == RBS_FINAL
      |-> !owner_slot.engine_held && !owner_slot.rb_own_pending
        && owner_slot.output_held == owner.final_sent);

  a_rb_member_walk_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner.valid && owner_state[owner.slot] && owner_slot.rb_state == RBS_MEMBER
        && !owner_slot.output_held
      |-> walk_decodes_q < (STAGE_CNT_W + 1)'(owner_slot.length));

  // Commands name the owner, and the accumulator is held by the owner or
  // waits for its release.
  a_rb_release_not_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_rb_valid && retry_output_rb.op == RB_RELEASE |-> !owner.valid);

  a_rb_command_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_output_rb_valid && retry_output_rb.op != RB_RELEASE
      |-> owner.valid && retry_output_rb.jid.slot == owner.slot);

  a_rb_accumulator_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
    accumulator_held_q |-> (owner.valid && owner.slot == accumulator_slot_q)
        || (retry_output_rb_valid && retry_output_rb.op == RB_RELEASE
            && retry_output_rb.jid.slot == accumulator_slot_q));

  // rebuild counts in the record
  a_rb_record_owner_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    owner_end |=> retry_output_end_valid
        && BOUND_W'(retry_output_end.rb_members) == $past(
      total_members_q
  ) && BOUND_W'(retry_output_end.rb_decodes) == $past(
      total_decodes_q
  ));

endmodule

// =============================================================================
// lsh_retry_rebuild.sv : accumulator owner, member loop and output commands
// =============================================================================

module lsh_retry_rebuild
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,
    input slot_state_t slot_q               [NUM_SLOTS],

    // Job table port, after the ready and issue reads
    input  logic              job_port_busy,
    output logic              rebuild_job_ren,
    output logic [SLOT_W-1:0] rebuild_job_raddr,
    input  logic [       3:0] job_rdata_channel,
    input  logic [       3:0] job_rdata_die,
    input  logic [ADDR_W-1:0] job_rdata_dest_addr,

    // Slot events
    input logic              member_counted,
    input logic              member_matched,
    input logic              issue_pick_valid,
    input logic [SLOT_W-1:0] issue_pick_slot,
    input logic              end_pick_fire,
    input logic [SLOT_W-1:0] end_pick_slot,

    // Slot steps and the owner context
    output rebuild_step_t rebuild_step,
    output owner_ctx_t    owner,
    output logic          issue_emit_hold,

    // History cache under the member's key
    output logic                     rebuild_write_valid,
    output logic [       SLOT_W-1:0] rebuild_write_slot,
    output logic [      STAGE_W-1:0] rebuild_write_stage,
    output logic [READ_OFFSET_W-1:0] rebuild_write_offset,
    output logic                     rebuild_rekey_valid,
    output logic [       SLOT_W-1:0] rebuild_rekey_slot,
    output logic [              3:0] rebuild_rekey_channel,
    output logic [              3:0] rebuild_rekey_die,

    // Output
    output logic        retry_output_rb_valid,
    output lsh_rb_cmd_t retry_output_rb,
    input  logic        output_retry_rb_ready
);

  // ===========================================================================
  // Stripe maps, map check and grant
  // ===========================================================================

  logic                                                stripe_check_valid;
  logic              [        SLOT_W-1:0]              stripe_check_slot;
  logic                                                stripe_check_bank;
  logic              [  STRIPE_MAP_W-1:0]              stripe_check_map;
  logic              [               3:0]              stripe_check_channel;
  logic              [               3:0]              stripe_check_die;
  logic                                                stripe_check_done_valid;
  logic              [        SLOT_W-1:0]              stripe_check_done_slot;
  logic                                                stripe_check_done_usable;
  logic              [STRIPE_ENTRIES-1:0]              stripe_check_done_members;
  logic                                                stripe_check_done_even;
  logic                                                stripe_entry_bank;
  logic              [  STRIPE_MAP_W-1:0]              stripe_entry_map;
  logic              [STRIPE_ENTRY_W-1:0]              stripe_entry_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The map check has already looked at the valid bit.
  lsh_stripe_entry_t                                   stripe_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [     NUM_SLOTS-1:0]              stripe_wait_mask;
  logic              [     NUM_SLOTS-1:0][QUEUE_W-1:0] stripe_slot_queue;
  logic                                                stripe_grant_valid;
  logic              [        SLOT_W-1:0]              stripe_grant_slot;
  logic                                                stripe_grant_take;

  lsh_retry_stripe u_stripe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .check_valid          (stripe_check_valid),
      .check_slot           (stripe_check_slot),
      .check_bank           (stripe_check_bank),
      .check_map            (stripe_check_map),
      .check_channel        (stripe_check_channel),
      .check_die            (stripe_check_die),
      .check_done_valid     (stripe_check_done_valid),
      .check_done_slot      (stripe_check_done_slot),
      .check_done_usable    (stripe_check_done_usable),
      .check_done_members   (stripe_check_done_members),
      .check_done_even      (stripe_check_done_even),
      .entry_bank           (stripe_entry_bank),
      .entry_map            (stripe_entry_map),
      .entry_index          (stripe_entry_index),
      .entry                (stripe_entry),
      .wait_mask            (stripe_wait_mask),
      .slot_queue           (stripe_slot_queue),
      .grant_valid          (stripe_grant_valid),
      .grant_slot           (stripe_grant_slot),
      .grant_take           (stripe_grant_take)
  );

  // ===========================================================================
  // Owner context
  // ===========================================================================

  logic                             rebuild_check_fire;
  logic        [        SLOT_W-1:0] rebuild_check_slot;
  logic                             rebuild_final_sent;
  logic                             rebuild_member_start;
  logic                             owner_valid_q;
  logic        [        SLOT_W-1:0] owner_slot_q;
  logic                             members_valid_q;
  logic        [STRIPE_ENTRIES-1:0] remaining_q;
  logic                             even_q;
  logic                             recheck_sent_q;
  logic                             member_active_q;
  logic                             last_member_q;
  logic        [   STAGE_CNT_W-1:0] member_decodes_q;
  logic        [               3:0] member_channel_q;
  logic        [               3:0] member_die_q;
  logic                             crc_adjust_q;
  logic                             final_q;
  logic        [  RB_MEMBERS_W-1:0] members_count_q;
  logic        [  RB_DECODES_W-1:0] decodes_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the owner's phase, flags and rebuild fields are read.
  slot_state_t                      owner_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             owner_free;

  assign owner_state = slot_q[owner_slot_q];

  // The owner between stages, with no stop or restart waiting
  assign owner_free = owner_valid_q && owner_state.owned && !owner_state.ended
      && !owner_state.stop_pending && !owner_state.rb_restart && !owner_state.rb_own_pending
      && owner_state.phase == PH_START;

  // ===========================================================================
  // Output commands
  // ===========================================================================

  logic        command_valid_q;
  lsh_rb_cmd_t command_q;
  logic        own_load;
  logic        member_load;
  logic        final_load;
  logic        release_load;
  logic        grant_take;

  assign own_load = owner_valid_q && owner_state.rb_own_pending && !owner_state.ended
      && !command_valid_q;
  assign member_load = issue_pick_valid && owner_valid_q && issue_pick_slot == owner_slot_q
      && owner_state.rb_state == RBS_MEMBER;
  assign release_load = end_pick_fire && owner_valid_q && end_pick_slot == owner_slot_q;

  lsh_rb_cmd_t command_next;

  always_comb begin
    command_next           = '0;
    command_next.jid.slot  = owner_slot_q;
    command_next.jid.epoch = owner_state.epoch;
    if (own_load) begin
      command_next.op = RB_OWN;
    end else if (member_load) begin
      // The member command names the epoch that the stage is about to take.
      command_next.op         = RB_MEMBER;
      command_next.jid.epoch  = owner_state.epoch + 1'b1;
      command_next.crc_adjust = crc_adjust_q;
    end else if (final_load) begin
      command_next.op        = RB_FINAL;
      command_next.dest_addr = job_rdata_dest_addr;
    end else begin
      command_next.op = RB_RELEASE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
      command_q       <= '0;
    end else if (own_load || member_load || final_load || release_load) begin
      command_valid_q <= 1'b1;
      command_q       <= command_next;
    end else if (command_valid_q && output_retry_rb_ready) begin
      command_valid_q <= 1'b0;
    end
  end

  assign retry_output_rb_valid = command_valid_q;
  assign retry_output_rb       = command_q;
  assign issue_emit_hold       = command_valid_q && command_q.op == RB_MEMBER;

  // ===========================================================================
  // Job table reads: map checks and the final destination
  // ===========================================================================

  logic [NUM_SLOTS-1:0] check_request;
  logic                 check_grant_valid;
  logic [   SLOT_W-1:0] check_grant_slot;
  logic                 recheck_want;
  logic                 final_want;
  logic                 owner_read_want;
  logic                 read_valid_q;
  logic                 read_final_q;
  logic [   SLOT_W-1:0] read_slot_q;
  logic                 final_read_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      check_request[s] = slot_q[s].owned && !slot_q[s].ended && slot_q[s].rb_state == RBS_CHECK
          && !slot_q[s].rb_check_sent;
    end
  end

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_check_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (check_request),
      .advance    (rebuild_check_fire),
      .grant_valid(check_grant_valid),
      .grant_index(check_grant_slot)
  );

  // The owner's map is checked again at each grant and restart, for its
  // members and N, rather than keeping an answer for every waiting slot.
  assign recheck_want = owner_valid_q && owner_state.owned && !owner_state.ended
      && owner_state.rb_state == RBS_SETUP && !owner_state.rb_own_pending && !members_valid_q
      && !recheck_sent_q;
  assign final_want = owner_free && owner_state.rb_state == RBS_FINAL && !final_q
      && !final_read_q && !command_valid_q;
  assign owner_read_want = recheck_want || final_want;

  assign rebuild_job_ren = (owner_read_want || check_grant_valid) && !job_port_busy;
  assign rebuild_job_raddr = owner_read_want ? owner_slot_q : check_grant_slot;
  assign rebuild_check_fire = rebuild_job_ren && !owner_read_want;
  assign rebuild_check_slot = check_grant_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_final_q <= 1'b0;
      read_slot_q  <= '0;
    end else begin
      read_valid_q <= rebuild_job_ren;
      if (rebuild_job_ren) begin
        read_final_q <= final_want;
        read_slot_q  <= rebuild_job_raddr;
      end
    end
  end

  assign stripe_check_valid = read_valid_q && !read_final_q;
  assign stripe_check_slot = read_slot_q;
  assign stripe_check_bank = slot_q[read_slot_q].bank;
  assign stripe_check_map = slot_q[read_slot_q].stripe_map;
  assign stripe_check_channel = job_rdata_channel;
  assign stripe_check_die = job_rdata_die;

  // The final command is dropped if the owner left its free point meanwhile,
  // and read again once it is back.
  assign final_load = read_valid_q && read_final_q && owner_free && read_slot_q == owner_slot_q
      && owner_state.rb_state == RBS_FINAL && !final_q && !command_valid_q;
  assign rebuild_final_sent = final_load;

  // ===========================================================================
  // Grant
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      stripe_wait_mask[s] = slot_q[s].owned && !slot_q[s].ended && !slot_q[s].stop_pending
          && slot_q[s].rb_state == RBS_WAIT;
      stripe_slot_queue[s] = slot_q[s].job_queue;
    end
  end

  assign grant_take = stripe_grant_valid && !owner_valid_q && !command_valid_q
      && stripe_wait_mask[stripe_grant_slot];
  assign stripe_grant_take = grant_take;

  // ===========================================================================
  // Member loop
  // ===========================================================================

  logic [STRIPE_ENTRY_W-1:0] next_index;
  logic [STRIPE_ENTRIES-1:0] next_bit;
  logic                      member_start;

  // lowest member not yet walked
  always_comb begin
    next_index = '0;
    for (int e = STRIPE_ENTRIES - 1; e >= 0; e--) begin
      if (remaining_q[e]) begin
        next_index = STRIPE_ENTRY_W'(e);
      end
    end
    next_bit = STRIPE_ENTRIES'(1) << next_index;
  end

  assign stripe_entry_bank = owner_state.bank;
  assign stripe_entry_map = owner_state.stripe_map;
  assign stripe_entry_index = next_index;

  // A member starts once the last lookup of the slot has been answered, so
  // that no answer under an older key can reach the new member.
  assign member_start = owner_free && owner_state.rb_state == RBS_SETUP
      && !owner_state.lookup_pending && members_valid_q && remaining_q != '0;
  assign rebuild_member_start = member_start;

  assign rebuild_rekey_valid = member_start;
  assign rebuild_rekey_slot = owner_slot_q;
  assign rebuild_rekey_channel = stripe_entry.channel;
  assign rebuild_rekey_die = stripe_entry.die;

  // A matched member's entry is written with the stage and offset it held.
  assign rebuild_write_valid = member_matched;
  assign rebuild_write_slot = owner_slot_q;
  assign rebuild_write_stage = owner_state.stage;
  assign rebuild_write_offset = owner_state.tracked_offset;

  // ===========================================================================
  // Owner register and counts
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q    <= 1'b0;
      owner_slot_q     <= '0;
      members_valid_q  <= 1'b0;
      remaining_q      <= '0;
      even_q           <= 1'b0;
      recheck_sent_q   <= 1'b0;
      member_active_q  <= 1'b0;
      last_member_q    <= 1'b0;
      member_decodes_q <= '0;
      member_channel_q <= '0;
      member_die_q     <= '0;
      crc_adjust_q     <= 1'b0;
      final_q          <= 1'b0;
      final_read_q     <= 1'b0;
      members_count_q  <= '0;
      decodes_count_q  <= '0;
    end else begin
      // grant and restart
      if (grant_take) begin
        owner_valid_q   <= 1'b1;
        owner_slot_q    <= stripe_grant_slot;
        members_count_q <= '0;
        decodes_count_q <= '0;
        member_decodes_q <= '0;
      end
      if (own_load) begin
        members_valid_q  <= 1'b0;
        recheck_sent_q   <= 1'b0;
        member_active_q  <= 1'b0;
        last_member_q    <= 1'b0;
        member_decodes_q <= '0;
        final_q          <= 1'b0;
      end

      // members of the map
      if (rebuild_job_ren && recheck_want) begin
        recheck_sent_q <= 1'b1;
      end
      if (stripe_check_done_valid && owner_valid_q && stripe_check_done_slot == owner_slot_q
          && recheck_sent_q && !members_valid_q) begin
        members_valid_q <= 1'b1;
        remaining_q     <= stripe_check_done_members;
        even_q          <= stripe_check_done_even;
      end

      // member walks
      if (member_start) begin
        member_active_q  <= 1'b1;
        remaining_q      <= remaining_q & ~next_bit;
        last_member_q    <= (remaining_q & ~next_bit) == '0;
        member_decodes_q <= '0;
        member_channel_q <= stripe_entry.channel;
        member_die_q     <= stripe_entry.die;
        crc_adjust_q     <= stripe_entry.parity && even_q;
        members_count_q  <= members_count_q + 1'b1;
      end
      if (member_counted) begin
        member_decodes_q <= member_decodes_q + 1'b1;
        decodes_count_q  <= decodes_count_q + 1'b1;
      end
      if (member_matched) begin
        member_active_q <= 1'b0;
      end

      // final pass
      if (rebuild_job_ren && final_want) begin
        final_read_q <= 1'b1;
      end else if (read_valid_q && read_final_q) begin
        final_read_q <= 1'b0;
      end
      if (final_load) begin
        final_q <= 1'b1;
      end

      // release
      if (release_load) begin
        owner_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Steps and context out
  // ===========================================================================

  assign rebuild_step.check_fire        = rebuild_check_fire;
  assign rebuild_step.check_slot        = rebuild_check_slot;
  assign rebuild_step.check_done_valid  = stripe_check_done_valid;
  assign rebuild_step.check_done_slot   = stripe_check_done_slot;
  assign rebuild_step.check_done_usable = stripe_check_done_usable;
  assign rebuild_step.grant_fire        = grant_take;
  assign rebuild_step.grant_slot        = stripe_grant_slot;
  assign rebuild_step.own_sent          = own_load;
  assign rebuild_step.member_start      = rebuild_member_start;
  assign rebuild_step.final_sent        = rebuild_final_sent;

  assign owner.valid                    = owner_valid_q;
  assign owner.slot                     = owner_slot_q;
  assign owner.member_decodes           = member_decodes_q;
  assign owner.last_member              = last_member_q;
  assign owner.member_active            = member_active_q;
  assign owner.final_sent               = final_q;
  assign owner.command_busy             = command_valid_q;
  assign owner.channel                  = member_channel_q;
  assign owner.die                      = member_die_q;
  assign owner.members                  = members_count_q;
  assign owner.decodes                  = decodes_count_q;
  assign owner.restarted                = owner_state.rb_restarted;

endmodule

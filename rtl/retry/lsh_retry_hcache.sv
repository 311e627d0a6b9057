// =============================================================================
// lsh_retry_hcache.sv : history cache and tracked read offset
// =============================================================================

module lsh_retry_hcache
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_retry_commit,

    // Admission
    input logic       sched_retry_admit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot and the block address are kept here.
    input lsh_admit_t sched_retry_admit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage entries as they are issued
    input logic                     issue_stage_valid,
    input logic [       SLOT_W-1:0] issue_stage_slot,
    input logic [              1:0] issue_stage_strobe_code,
    input logic [STROBE_STEP_W-1:0] issue_stage_step,
    input logic                     issue_stage_neighbor,

    // Converged decodes taken by their slot
    input logic                            result_taken_valid,
    input logic [  SLOT_W-1:0]             result_taken_slot,
    input logic [NUM_BINS-1:0][HIST_W-1:0] result_taken_histogram,

    // Job ends
    input logic                            end_pick_fire,
    input logic        [       SLOT_W-1:0] end_pick_slot,
    input lsh_status_e                     end_pick_status,
    input logic                            end_pick_fp_decoded,
    input logic        [      STAGE_W-1:0] end_pick_stage,
    input logic        [READ_OFFSET_W-1:0] end_pick_tracked_offset,

    // Rebuild entries: the job's own entry cleared as its walk fails, and a
    // member's entry written on its match under the member's key
    input logic [    NUM_SLOTS-1:0] rebuild_clear,
    input logic                     rebuild_write_valid,
    input logic [       SLOT_W-1:0] rebuild_write_slot,
    input logic [      STAGE_W-1:0] rebuild_write_stage,
    input logic [READ_OFFSET_W-1:0] rebuild_write_offset,
    input logic                     rebuild_rekey_valid,
    input logic [       SLOT_W-1:0] rebuild_rekey_slot,
    input logic [              3:0] rebuild_rekey_channel,
    input logic [              3:0] rebuild_rekey_die,

    // Lookup answers
    output logic                      hcache_lookup_valid,
    output logic [        SLOT_W-1:0] hcache_lookup_slot,
    output logic                      hcache_lookup_hit,
    output logic [       STAGE_W-1:0] hcache_lookup_stage,
    output logic [ READ_OFFSET_W-1:0] hcache_lookup_offset,
    output logic [HCACHE_INDEX_W-1:0] hcache_lookup_index,

    // Entry updates
    output logic                      hcache_update_valid,
    output logic                      hcache_update_write,
    output logic [        SLOT_W-1:0] hcache_update_slot,
    output logic [HCACHE_INDEX_W-1:0] hcache_update_index
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int ENTRY_W = $bits(hcache_entry_t);
  localparam int MOVE_W = READ_OFFSET_W + 2;
  localparam int FOLD_W = HIST_W + 1;
  localparam int BIN_INDEX_W = $clog2(NUM_BINS);
  localparam int NEIGHBOR_BIN = NUM_BINS / 2;

  // ===========================================================================
  // Per-slot key, stage entry and offset direction
  // ===========================================================================

  logic        [HCACHE_INDEX_W-1:0] slot_index_q      [NUM_SLOTS];
  hcache_tag_t                      slot_tag_q        [NUM_SLOTS];
  logic        [               1:0] slot_strobe_code_q[NUM_SLOTS];
  logic        [ STROBE_STEP_W-1:0] slot_step_q       [NUM_SLOTS];
  logic                             slot_neighbor_q   [NUM_SLOTS];
  logic                             slot_raise_q      [NUM_SLOTS];
  logic                             slot_lower_q      [NUM_SLOTS];
  logic        [HCACHE_INDEX_W-1:0] admit_index;
  hcache_tag_t                      admit_tag;
  logic                             rekey_pending_q;
  logic        [        SLOT_W-1:0] rekey_slot_q;
  logic        [               3:0] rekey_channel_q;
  logic        [               3:0] rekey_die_q;

  assign admit_index = sched_retry_admit.desc.block[HCACHE_INDEX_W-1:0]
      ^ {sched_retry_admit.desc.channel, sched_retry_admit.desc.die, 4'b0000};

  assign admit_tag.channel = sched_retry_admit.desc.channel;
  assign admit_tag.die = sched_retry_admit.desc.die;
  assign admit_tag.block_high = sched_retry_admit.desc.block[15:12];
  assign admit_tag.page_type = sched_retry_admit.desc.page_type;

  // A member takes the key of the descriptor's block with its own channel
  // and die. The channel and die bits of the index are swapped in place.
  logic        [HCACHE_INDEX_W-1:0] rekey_index;
  hcache_tag_t                      rekey_tag;
  logic                             rekey_fire;

  assign rekey_index = slot_index_q[rekey_slot_q] ^ {
    slot_tag_q[rekey_slot_q].channel ^ rekey_channel_q,
    slot_tag_q[rekey_slot_q].die ^ rekey_die_q,
    4'b0000
  };

  always_comb begin
    rekey_tag         = slot_tag_q[rekey_slot_q];
    rekey_tag.channel = rekey_channel_q;
    rekey_tag.die     = rekey_die_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_index_q[s]       <= '0;
        slot_tag_q[s]         <= '0;
        slot_strobe_code_q[s] <= '0;
        slot_step_q[s]        <= '0;
        slot_neighbor_q[s]    <= 1'b0;
      end
    end else begin
      if (sched_retry_admit_valid) begin
        slot_index_q[sched_retry_admit.slot] <= admit_index;
        slot_tag_q[sched_retry_admit.slot]   <= admit_tag;
      end
      if (rekey_fire) begin
        slot_index_q[rekey_slot_q] <= rekey_index;
        slot_tag_q[rekey_slot_q]   <= rekey_tag;
      end
      if (issue_stage_valid) begin
        slot_strobe_code_q[issue_stage_slot] <= issue_stage_strobe_code;
        slot_step_q[issue_stage_slot]        <= issue_stage_step;
        slot_neighbor_q[issue_stage_slot]    <= issue_stage_neighbor;
      end
    end
  end

  // ===========================================================================
  // Offset direction of a converged decode
  // ===========================================================================

  // The bins either side of the hard-read level are picked in the cycle of
  // the result, and folded and compared in the next one. A neighbor stage
  // adds the bins of neighbor bit 1 to those of neighbor bit 0.
  logic                               direction_valid_q;
  logic [     SLOT_W-1:0]             direction_slot_q;
  logic                               direction_strobes_q;
  logic [            1:0][HIST_W-1:0] direction_high_q;
  logic [            1:0][HIST_W-1:0] direction_low_q;
  logic [     FOLD_W-1:0]             direction_high_sum;
  logic [     FOLD_W-1:0]             direction_low_sum;
  logic [            1:0]             result_strobe_code;
  logic [BIN_INDEX_W-1:0]             result_high_bin;
  logic [BIN_INDEX_W-1:0]             result_low_bin;
  logic                               result_neighbor;

  assign result_strobe_code = slot_strobe_code_q[result_taken_slot];
  assign result_neighbor    = slot_neighbor_q[result_taken_slot];
  assign result_high_bin    = BIN_INDEX_W'(result_strobe_code);
  assign result_low_bin     = result_high_bin + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direction_valid_q   <= 1'b0;
      direction_slot_q    <= '0;
      direction_strobes_q <= 1'b0;
      direction_high_q    <= '0;
      direction_low_q     <= '0;
    end else begin
      direction_valid_q <= result_taken_valid;
      if (result_taken_valid) begin
        direction_slot_q <= result_taken_slot;
        direction_strobes_q <= result_strobe_code != '0;
        direction_high_q[0] <= result_taken_histogram[result_high_bin];
        direction_low_q[0] <= result_taken_histogram[result_low_bin];
        direction_high_q[1] <= result_neighbor
            ? result_taken_histogram[result_high_bin+BIN_INDEX_W'(NEIGHBOR_BIN)] : '0;
        direction_low_q[1] <= result_neighbor
            ? result_taken_histogram[result_low_bin+BIN_INDEX_W'(NEIGHBOR_BIN)] : '0;
      end
    end
  end

  assign direction_high_sum = FOLD_W'(direction_high_q[0]) + FOLD_W'(direction_high_q[1]);
  assign direction_low_sum  = FOLD_W'(direction_low_q[0]) + FOLD_W'(direction_low_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_raise_q[s] <= 1'b0;
        slot_lower_q[s] <= 1'b0;
      end
    end else if (direction_valid_q) begin
      slot_raise_q[direction_slot_q] <= direction_strobes_q
          && direction_low_sum > direction_high_sum;
      slot_lower_q[direction_slot_q] <= direction_strobes_q
          && direction_high_sum > direction_low_sum;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  // An update takes the RAM port the cycle after its end pick and never
  // waits, so the job's slot still holds its key and stage entry. A job
  // decoded by its first pass leaves the entry as it was.
  logic                              update_valid_q;
  logic                              update_write_q;
  logic          [       SLOT_W-1:0] update_slot_q;
  logic          [      STAGE_W-1:0] update_stage_q;
  logic          [READ_OFFSET_W-1:0] update_offset_q;
  logic                              update_take;
  logic signed   [       MOVE_W-1:0] update_move;
  logic signed   [       MOVE_W-1:0] update_sum;
  logic          [READ_OFFSET_W-1:0] update_new_offset;
  hcache_entry_t                     update_entry;

  // A member whose walk failed clears its entry at the job end, under the
  // member's key that the slot still holds.
  assign update_take = end_pick_fire && !end_pick_fp_decoded
      && (end_pick_status == ST_OK || end_pick_status == ST_UNCORRECTABLE
          || end_pick_status == ST_CRC_MISMATCH || end_pick_status == ST_REBUILD_MEMBER);

  // Rebuild updates wait for a cycle with no job-end update.
  logic                     member_write_pending_q;
  logic [       SLOT_W-1:0] member_write_slot_q;
  logic [      STAGE_W-1:0] member_write_stage_q;
  logic [READ_OFFSET_W-1:0] member_write_offset_q;
  logic [    NUM_SLOTS-1:0] clear_pending_q;
  logic                     clear_grant_valid;
  logic [       SLOT_W-1:0] clear_grant_slot;
  logic                     member_write_fire;
  logic                     clear_fire;

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_clear_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (clear_pending_q),
      .advance    (clear_fire),
      .grant_valid(clear_grant_valid),
      .grant_index(clear_grant_slot)
  );

  assign member_write_fire = member_write_pending_q && !update_take;
  assign clear_fire = clear_grant_valid && !update_take && !member_write_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_write_pending_q <= 1'b0;
      member_write_slot_q    <= '0;
      member_write_stage_q   <= '0;
      member_write_offset_q  <= '0;
      clear_pending_q        <= '0;
    end else begin
      if (rebuild_write_valid) begin
        member_write_pending_q <= 1'b1;
        member_write_slot_q    <= rebuild_write_slot;
        member_write_stage_q   <= rebuild_write_stage;
        member_write_offset_q  <= rebuild_write_offset;
      end else if (member_write_fire) begin
        member_write_pending_q <= 1'b0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (rebuild_clear[s]) begin
          clear_pending_q[s] <= 1'b1;
        end else if (clear_fire && clear_grant_slot == SLOT_W'(s)) begin
          clear_pending_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q  <= 1'b0;
      update_write_q  <= 1'b0;
      update_slot_q   <= '0;
      update_stage_q  <= '0;
      update_offset_q <= '0;
    end else begin
      update_valid_q <= update_take || member_write_fire || clear_fire;
      if (update_take) begin
        update_write_q  <= end_pick_status == ST_OK;
        update_slot_q   <= end_pick_slot;
        update_stage_q  <= end_pick_stage;
        update_offset_q <= end_pick_tracked_offset;
      end else if (member_write_fire) begin
        update_write_q  <= 1'b1;
        update_slot_q   <= member_write_slot_q;
        update_stage_q  <= member_write_stage_q;
        update_offset_q <= member_write_offset_q;
      end else if (clear_fire) begin
        update_write_q <= 1'b0;
        update_slot_q  <= clear_grant_slot;
      end
    end
  end

  // A new member key waits for every update of the slot under the old one.
  assign rekey_fire = rekey_pending_q && !member_write_pending_q
      && !clear_pending_q[rekey_slot_q] && !(update_valid_q && update_slot_q == rekey_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rekey_pending_q <= 1'b0;
      rekey_slot_q    <= '0;
      rekey_channel_q <= '0;
      rekey_die_q     <= '0;
    end else begin
      if (rebuild_rekey_valid) begin
        rekey_pending_q <= 1'b1;
        rekey_slot_q    <= rebuild_rekey_slot;
        rekey_channel_q <= rebuild_rekey_channel;
        rekey_die_q     <= rebuild_rekey_die;
      end else if (rekey_fire) begin
        rekey_pending_q <= 1'b0;
      end
    end
  end

  // Step toward the fuller bin
  always_comb begin
    if (slot_raise_q[update_slot_q]) begin
      update_move = MOVE_W'(slot_step_q[update_slot_q]);
    end else if (slot_lower_q[update_slot_q]) begin
      update_move = -MOVE_W'(slot_step_q[update_slot_q]);
    end else begin
      update_move = '0;
    end
    update_sum = MOVE_W'($signed(update_offset_q)) + update_move;
    if (update_sum > MOVE_W'(127)) begin
      update_new_offset = 8'sd127;
    end else if (update_sum < -MOVE_W'(128)) begin
      update_new_offset = -8'sd128;
    end else begin
      update_new_offset = update_sum[READ_OFFSET_W-1:0];
    end
  end

  assign update_entry.tag            = slot_tag_q[update_slot_q];
  assign update_entry.stage          = update_stage_q;
  assign update_entry.tracked_offset = update_new_offset;

  assign hcache_update_valid         = update_valid_q;
  assign hcache_update_write         = update_write_q;
  assign hcache_update_slot          = update_slot_q;
  assign hcache_update_index         = slot_index_q[update_slot_q];

  // ===========================================================================
  // Valid bits
  // ===========================================================================

  // Valid bits sit in flops so that a commit clears every entry in one cycle.
  // A commit in the cycle of an update wins.
  logic [HCACHE_ENTRIES-1:0] entry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (regs_retry_commit) begin
      entry_valid_q <= '0;
    end else if (update_valid_q) begin
      entry_valid_q[hcache_update_index] <= update_write_q;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  logic        [     NUM_SLOTS-1:0] lookup_pending_q;
  logic                             lookup_grant_valid;
  logic        [        SLOT_W-1:0] lookup_grant_slot;
  logic                             lookup_fire;
  logic                             lookup_valid_q;
  logic        [        SLOT_W-1:0] lookup_slot_q;
  logic        [HCACHE_INDEX_W-1:0] lookup_index_q;
  hcache_tag_t                      lookup_tag_q;

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_lookup_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lookup_pending_q),
      .advance    (lookup_fire),
      .grant_valid(lookup_grant_valid),
      .grant_index(lookup_grant_slot)
  );

  // Updates take the RAM port first.
  assign lookup_fire = lookup_grant_valid && !update_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s)) begin
          lookup_pending_q[s] <= 1'b1;
        end else if (rekey_fire && rekey_slot_q == SLOT_W'(s)) begin
          lookup_pending_q[s] <= 1'b1;
        end else if (lookup_fire && lookup_grant_slot == SLOT_W'(s)) begin
          lookup_pending_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_slot_q  <= '0;
      lookup_index_q <= '0;
      lookup_tag_q   <= '0;
    end else begin
      lookup_valid_q <= lookup_fire;
      if (lookup_fire) begin
        lookup_slot_q  <= lookup_grant_slot;
        lookup_index_q <= slot_index_q[lookup_grant_slot];
        lookup_tag_q   <= slot_tag_q[lookup_grant_slot];
      end
    end
  end

  // ===========================================================================
  // Entry RAM
  // ===========================================================================

  logic                               ram_en;
  logic                               ram_we;
  logic          [HCACHE_INDEX_W-1:0] ram_addr;
  logic          [       ENTRY_W-1:0] ram_rdata;
  hcache_entry_t                      lookup_entry;

  assign ram_we   = update_valid_q && update_write_q;
  assign ram_en   = ram_we || lookup_fire;
  assign ram_addr = ram_we ? hcache_update_index : slot_index_q[lookup_grant_slot];

  lsh_ram_1rw #(
      .DEPTH(HCACHE_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(update_entry),
      .rdata(ram_rdata)
  );

  assign lookup_entry = hcache_entry_t'(ram_rdata);

  // ===========================================================================
  // Lookup answer
  // ===========================================================================

  // The answer reflects every update and commit up to the cycle of the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcache_lookup_valid  <= 1'b0;
      hcache_lookup_slot   <= '0;
      hcache_lookup_hit    <= 1'b0;
      hcache_lookup_stage  <= '0;
      hcache_lookup_offset <= '0;
      hcache_lookup_index  <= '0;
    end else begin
      hcache_lookup_valid <= lookup_valid_q;
      if (lookup_valid_q) begin
        hcache_lookup_slot   <= lookup_slot_q;
        hcache_lookup_hit    <= entry_valid_q[lookup_index_q] && lookup_entry.tag == lookup_tag_q;
        hcache_lookup_stage  <= lookup_entry.stage;
        hcache_lookup_offset <= lookup_entry.tracked_offset;
        hcache_lookup_index  <= lookup_index_q;
      end
    end
  end

endmodule

// =============================================================================
// lsh_retry_messages.sv : ready, stop, expectation, job end and release
// =============================================================================

module lsh_retry_messages
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input slot_state_t slot_q[NUM_SLOTS],

    // Picks
    input logic              ready_pick_fire,
    input logic [SLOT_W-1:0] ready_pick_slot,
    input logic              stop_pick_fire,
    input logic [SLOT_W-1:0] stop_pick_slot,
    input logic              clear_pick_fire,
    input logic [SLOT_W-1:0] clear_pick_slot,
    input logic              end_pick_fire,
    input logic [SLOT_W-1:0] end_pick_slot,
    input logic              release_pick_valid,
    input logic [SLOT_W-1:0] release_pick_slot,

    // Destination read for the ready job, and the stage expectation
    input logic        [ADDR_W-1:0] job_rdata_dest_addr,
    input logic                     issue_expect_valid,
    input lsh_expect_t              issue_expect,

    // Rebuild counts of the owner
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the owner's slot and counts are used here.
    input owner_ctx_t owner,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                          retry_sched_ready_valid,
    output lsh_job_ctx_t                  retry_sched_ready,
    output logic                          retry_engine_stop_valid,
    output lsh_jid_t                      retry_engine_stop_jid,
    output logic                          retry_sched_stop_valid,
    output logic         [    SLOT_W-1:0] retry_sched_stop_slot,
    output logic                          retry_assembler_expect_valid,
    output lsh_expect_t                   retry_assembler_expect,
    output logic                          retry_output_end_valid,
    input  logic                          retry_output_end_ready,
    output lsh_job_end_t                  retry_output_end,
    output logic                          retry_sched_release_valid,
    output logic         [    SLOT_W-1:0] retry_sched_release_slot,
    output logic         [SLOT_CNT_W-1:0] retry_regs_bank_use         [2]
);

  localparam int NUM_BANKS = 2;


  // ===========================================================================
  // Ready job
  // ===========================================================================

  logic       ready_send_q;
  ready_ctx_t ready_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_send_q <= 1'b0;
      ready_ctx_q  <= '0;
    end else begin
      ready_send_q <= ready_pick_fire;
      if (ready_pick_fire) begin
        ready_ctx_q.first_pass <= first_pass_of(slot_q[ready_pick_slot]);
        ready_ctx_q.jid.epoch  <= slot_q[ready_pick_slot].epoch;
        ready_ctx_q.jid.slot   <= ready_pick_slot;
        ready_ctx_q.queue_id   <= slot_q[ready_pick_slot].job_queue;
        ready_ctx_q.profile    <= slot_q[ready_pick_slot].profile;
        ready_ctx_q.page_type  <= slot_q[ready_pick_slot].page_type;
        ready_ctx_q.llr_table  <= slot_q[ready_pick_slot].llr_table;
        ready_ctx_q.bank       <= slot_q[ready_pick_slot].bank;
      end
    end
  end

  always_comb begin
    retry_sched_ready.first_pass = ready_ctx_q.first_pass;
    retry_sched_ready.jid        = ready_ctx_q.jid;
    retry_sched_ready.queue      = ready_ctx_q.queue_id;
    retry_sched_ready.profile    = ready_ctx_q.profile;
    retry_sched_ready.page_type  = ready_ctx_q.page_type;
    retry_sched_ready.llr_table  = ready_ctx_q.llr_table;
    retry_sched_ready.bank       = ready_ctx_q.bank;
    retry_sched_ready.dest_addr  = job_rdata_dest_addr;
  end

  assign retry_sched_ready_valid = ready_send_q;

  // ===========================================================================
  // Stop pulse
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_engine_stop_valid <= 1'b0;
      retry_engine_stop_jid   <= '0;
      retry_sched_stop_valid  <= 1'b0;
      retry_sched_stop_slot   <= '0;
    end else begin
      retry_engine_stop_valid <= stop_pick_fire;
      retry_sched_stop_valid  <= stop_pick_fire;
      if (stop_pick_fire) begin
        retry_engine_stop_jid.epoch <= slot_q[stop_pick_slot].epoch;
        retry_engine_stop_jid.slot  <= stop_pick_slot;
        retry_sched_stop_slot       <= stop_pick_slot;
      end
    end
  end

  // ===========================================================================
  // Stage expectation or clear
  // ===========================================================================

  always_comb begin
    retry_assembler_expect_valid = issue_expect_valid || clear_pick_fire;
    if (issue_expect_valid) begin
      retry_assembler_expect = issue_expect;
    end else begin
      retry_assembler_expect.jid.epoch       = sense_epoch_of(slot_q[clear_pick_slot]);
      retry_assembler_expect.jid.slot        = clear_pick_slot;
      retry_assembler_expect.neighbor_preset = 1'b0;
      retry_assembler_expect.strobe_mask     = '0;
    end
  end

  // ===========================================================================
  // Job end
  // ===========================================================================

  // Only the owner of the accumulator carries rebuild counts.
  logic owner_end;

  assign owner_end = owner.valid && owner.slot == end_pick_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_output_end_valid <= 1'b0;
      retry_output_end       <= '0;
    end else begin
      if (end_pick_fire) begin
        retry_output_end_valid        <= 1'b1;
        retry_output_end.jid.epoch    <= slot_q[end_pick_slot].epoch;
        retry_output_end.jid.slot     <= end_pick_slot;
        retry_output_end.tag          <= slot_q[end_pick_slot].tag;
        retry_output_end.queue        <= slot_q[end_pick_slot].job_queue;
        retry_output_end.status       <= slot_q[end_pick_slot].end_status;
        retry_output_end.iterations   <= slot_q[end_pick_slot].iterations;
        retry_output_end.stage        <= slot_q[end_pick_slot].last_stage;
        retry_output_end.decodes      <= slot_q[end_pick_slot].decodes;
        retry_output_end.stalls       <= slot_q[end_pick_slot].stalls;
        retry_output_end.fp_ran       <= slot_q[end_pick_slot].fp_ran;
        retry_output_end.fp_decoded   <= slot_q[end_pick_slot].fp_decoded;
        retry_output_end.rb_members   <= owner_end ? owner.members : '0;
        retry_output_end.rb_decodes   <= owner_end ? owner.decodes : '0;
        retry_output_end.rb_restarted <= owner_end && owner.restarted;
      end else if (retry_output_end_ready) begin
        retry_output_end_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Slot release
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_sched_release_valid <= 1'b0;
      retry_sched_release_slot  <= '0;
    end else begin
      retry_sched_release_valid <= release_pick_valid;
      if (release_pick_valid) begin
        retry_sched_release_slot <= release_pick_slot;
      end
    end
  end

  // ===========================================================================
  // Bank use
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        retry_regs_bank_use[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        retry_regs_bank_use[b] <= bank_count(b[0]);
      end
    end
  end

  function automatic logic [SLOT_CNT_W-1:0] bank_count(input logic bank);
    logic [SLOT_CNT_W-1:0] count;
    count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      count = count + SLOT_CNT_W'(slot_q[s].phase != PH_IDLE && slot_q[s].bank == bank
          && !slot_q[s].quarantined);
    end
    return count;
  endfunction

endmodule

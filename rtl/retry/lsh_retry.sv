// =============================================================================
// lsh_retry.sv : job table, stage decisions, job end and slot release
// =============================================================================

module lsh_retry
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Reduced-build size override
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic                         regs_all_tbl_wr_valid,
    input  lsh_tbl_wr_t                  regs_all_tbl_wr,
    input  logic        [          31:0] regs_retry_watchdog,
    input  logic        [          31:0] regs_retry_rebuild_watchdog,
    input  logic                         regs_retry_commit,
    output logic        [SLOT_CNT_W-1:0] retry_regs_bank_use        [2],
    output logic                         retry_regs_event_valid,
    output lsh_event_t                   retry_regs_event,

    // Scheduler
    input  logic                          sched_retry_admit_valid,
    input  lsh_admit_t                    sched_retry_admit,
    input  logic                          sched_retry_admit_abort,
    input  logic         [NUM_QUEUES-1:0] sched_retry_abort,
    output logic                          retry_sched_ready_valid,
    output lsh_job_ctx_t                  retry_sched_ready,
    output logic                          retry_sched_release_valid,
    output logic         [    SLOT_W-1:0] retry_sched_release_slot,
    output logic                          retry_sched_stop_valid,
    output logic         [    SLOT_W-1:0] retry_sched_stop_slot,
    input  logic                          sched_retry_drop_valid,
    input  logic         [    SLOT_W-1:0] sched_retry_drop_slot,

    // Read commands
    output logic [RCMD_W-1:0] m_axis_rcmd_tdata,
    output logic [ TID_W-1:0] m_axis_rcmd_tid,
    output logic              m_axis_rcmd_tvalid,
    input  logic              m_axis_rcmd_tready,

    // Assembler
    output logic            retry_assembler_expect_valid,
    output lsh_expect_t     retry_assembler_expect,
    input  logic            assembler_retry_pkt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the epoch of a packet report is used here.
    input  lsh_pkt_report_t assembler_retry_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            assembler_retry_done_valid,
    input  lsh_sense_done_t assembler_retry_done,

    // Engines
    input  logic            engine_retry_result_valid[NUM_ENGINES],
    output logic            retry_engine_result_ready[NUM_ENGINES],
    input  lsh_dec_result_t engine_retry_result      [NUM_ENGINES],
    output logic            retry_engine_stop_valid,
    output lsh_jid_t        retry_engine_stop_jid,

    // First-pass engine
    input  logic            bf_retry_result_valid,
    output logic            retry_bf_result_ready,
    input  lsh_dec_result_t bf_retry_result,

    // Output
    input  logic                      output_retry_verdict_valid,
    input  lsh_verdict_t              output_retry_verdict,
    output logic                      retry_output_end_valid,
    input  logic                      retry_output_end_ready,
    output lsh_job_end_t              retry_output_end,
    input  logic                      output_retry_end_done_valid,
    input  logic         [SLOT_W-1:0] output_retry_end_done_slot,

    // Rebuild commands and accumulator faults
    output logic        retry_output_rb_valid,
    output lsh_rb_cmd_t retry_output_rb,
    input  logic        output_retry_rb_ready,
    input  logic        output_retry_rb_fault_valid,
    input  logic        output_retry_rb_fault_begun
);

  // ===========================================================================
  // Sizes, phases and slot state
  // ===========================================================================

  localparam int NUM_BANKS = 2;

  // Job-table read words
  typedef struct packed {
    logic [ADDR_W-1:0]  dest_addr;
    logic [3:0]         codeword;
    logic [PAGE_W-1:0]  page;
    logic [15:0]        block;
    logic [3:0]         die;
    logic [3:0]         channel;
    logic [PTYPE_W-1:0] page_type;
    logic               no_aggressor;
  } job_word_t;

  localparam int JOB_WORD_W = $bits(job_word_t);

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_state_t                   slot_q   [NUM_SLOTS];
  slot_state_t                   slot_next[NUM_SLOTS];
  logic        [ WATCHDOG_W-1:0] now_q;
  logic        [STAGE_CNT_W-1:0] length_q [NUM_BANKS] [NUM_PAGE_TYPES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_q[s]          <= '0;
        slot_q[s].phase    <= PH_IDLE;
        slot_q[s].rb_state <= RBS_NONE;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_q[s] <= slot_next[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // The stage counts of both banks reset to 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
          length_q[b][p] <= STAGE_CNT_W'(1);
        end
      end
    end else if (regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_RETRY_LEN) begin
      length_q[regs_all_tbl_wr.bank][regs_all_tbl_wr.index[PTYPE_W-1:0]] <=
          regs_all_tbl_wr.data[STAGE_CNT_W-1:0];
    end
  end

  // ===========================================================================
  // Job table words
  // ===========================================================================

  logic                       job_ren;
  logic      [    SLOT_W-1:0] job_raddr;
  logic      [JOB_WORD_W-1:0] job_rdata_raw;
  job_word_t                  job_rdata;
  job_word_t                  job_wdata;

  assign job_wdata.dest_addr    = sched_retry_admit.desc.dest_addr;
  assign job_wdata.codeword     = sched_retry_admit.desc.codeword;
  assign job_wdata.page         = sched_retry_admit.desc.page;
  assign job_wdata.block        = sched_retry_admit.desc.block;
  assign job_wdata.die          = sched_retry_admit.desc.die;
  assign job_wdata.channel      = sched_retry_admit.desc.channel;
  assign job_wdata.page_type    = sched_retry_admit.desc.page_type;
  assign job_wdata.no_aggressor = sched_retry_admit.desc.no_aggressor;

  lsh_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(JOB_WORD_W)
  ) u_job_ram (
      .clk  (clk),
      .ren  (job_ren),
      .raddr(job_raddr),
      .rdata(job_rdata_raw),
      .wen  (sched_retry_admit_valid),
      .waddr(sched_retry_admit.slot),
      .wdata(job_wdata)
  );

  assign job_rdata = job_word_t'(job_rdata_raw);

  // ===========================================================================
  // Stage issue
  // ===========================================================================

  logic        [    NUM_SLOTS-1:0]                    start_request;
  logic        [    NUM_SLOTS-1:0]                    slot_first_pass;
  logic        [    NUM_SLOTS-1:0]                    slot_bank;
  logic        [    NUM_SLOTS-1:0][      PTYPE_W-1:0] slot_page_type;
  logic        [    NUM_SLOTS-1:0][      STAGE_W-1:0] slot_stage;
  logic        [    NUM_SLOTS-1:0][SENSE_EPOCH_W-1:0] slot_epoch;
  logic        [    NUM_SLOTS-1:0][READ_OFFSET_W-1:0] slot_tracked_offset;
  logic                                               issue_desc_ren;
  logic        [       SLOT_W-1:0]                    issue_desc_raddr;
  rcmd_addr_t                                         issue_desc;
  logic                                               issue_pick_valid;
  logic        [       SLOT_W-1:0]                    issue_pick_slot;
  logic                                               issue_stage_valid;
  logic        [       SLOT_W-1:0]                    issue_stage_slot;
  logic        [SENSE_EPOCH_W-1:0]                    issue_stage_epoch;
  logic        [       MASK_W-1:0]                    issue_stage_mask;
  logic        [  LLR_TABLE_W-1:0]                    issue_stage_llr_table;
  logic        [              1:0]                    issue_stage_strobe_code;
  logic                                               issue_stage_neighbor;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the checker only
  logic        [      PTYPE_W-1:0]                    issue_stage_neighbor_page_type;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [STROBE_STEP_W-1:0]                    issue_stage_step;
  logic                                               issue_fault_valid;
  logic        [       SLOT_W-1:0]                    issue_fault_slot;
  logic        [       MASK_W-1:0]                    issue_fault_unsent;
  logic                                               issue_expect_valid;
  lsh_expect_t                                        issue_expect;
  logic                                               ready_pick_fire;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_first_pass[s] = first_pass_of(slot_q[s]);
      slot_bank[s] = slot_q[s].bank;
      slot_page_type[s] = slot_q[s].page_type;
      slot_stage[s] = slot_q[s].stage;
      slot_epoch[s] = sense_epoch_of(slot_q[s]);
      slot_tracked_offset[s] = slot_q[s].tracked_offset;
    end
  end

  // A member stage reads the member's channel and die. The slot is the one
  // whose job word the issue reads in this cycle.
  owner_ctx_t              owner;
  logic                    issue_emit_hold;
  logic                    member_read;
  logic                    rebuild_job_ren;
  logic       [SLOT_W-1:0] rebuild_job_raddr;
  logic                    member_counted;
  logic                    member_matched;

  assign member_read = owner.valid && owner.slot == issue_stage_slot
      && slot_q[owner.slot].rb_state == RBS_MEMBER;

  always_comb begin
    issue_desc.channel   = member_read ? owner.channel : job_rdata.channel;
    issue_desc.die       = member_read ? owner.die : job_rdata.die;
    issue_desc.block     = job_rdata.block;
    issue_desc.page      = job_rdata.page;
    issue_desc.codeword  = job_rdata.codeword;
    issue_desc.page_type = job_rdata.page_type;
  end

  lsh_retry_issue u_issue (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_all_tbl_wr_valid         (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr               (regs_all_tbl_wr),
      .slot_start_request            (start_request),
      .slot_first_pass               (slot_first_pass),
      .slot_bank                     (slot_bank),
      .slot_page_type                (slot_page_type),
      .slot_stage                    (slot_stage),
      .slot_epoch                    (slot_epoch),
      .slot_tracked_offset           (slot_tracked_offset),
      .desc_port_busy                (ready_pick_fire),
      .desc_ren                      (issue_desc_ren),
      .desc_raddr                    (issue_desc_raddr),
      .desc_rdata                    (issue_desc),
      .desc_rdata_no_aggressor       (job_rdata.no_aggressor),
      .issue_pick_valid              (issue_pick_valid),
      .issue_pick_slot               (issue_pick_slot),
      .issue_stage_valid             (issue_stage_valid),
      .issue_stage_slot              (issue_stage_slot),
      .issue_stage_epoch             (issue_stage_epoch),
      .issue_stage_mask              (issue_stage_mask),
      .issue_stage_llr_table         (issue_stage_llr_table),
      .issue_stage_strobe_code       (issue_stage_strobe_code),
      .issue_stage_neighbor          (issue_stage_neighbor),
      .issue_stage_neighbor_page_type(issue_stage_neighbor_page_type),
      .issue_stage_step              (issue_stage_step),
      .issue_fault_valid             (issue_fault_valid),
      .issue_fault_slot              (issue_fault_slot),
      .issue_fault_unsent            (issue_fault_unsent),
      .issue_expect_valid            (issue_expect_valid),
      .issue_expect                  (issue_expect),
      .issue_emit_hold               (issue_emit_hold),
      .m_axis_rcmd_tdata             (m_axis_rcmd_tdata),
      .m_axis_rcmd_tid               (m_axis_rcmd_tid),
      .m_axis_rcmd_tvalid            (m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready            (m_axis_rcmd_tready)
  );

  // ===========================================================================
  // Work picks: ready, stop, clear, end and release
  // ===========================================================================

  logic            [SLOT_W-1:0] ready_pick_slot;
  logic            [SLOT_W-1:0] stop_pick_slot;
  logic                         stop_pick_fire;
  logic            [SLOT_W-1:0] clear_pick_slot;
  logic                         clear_pick_fire;
  logic            [SLOT_W-1:0] end_pick_slot;
  logic                         end_pick_fire;
  logic                         release_pick_valid;
  logic            [SLOT_W-1:0] release_pick_slot;

  logic                         result_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The cycle count is used by the scheduler only.
  lsh_dec_result_t              result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         result_taken_valid;

  lsh_retry_picks #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_picks (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_q                   (slot_q),
      .owner                    (owner),
      .issue_expect_valid       (issue_expect_valid),
      .retry_output_end_valid   (retry_output_end_valid),
      .retry_output_end_ready   (retry_output_end_ready),
      .start_request            (start_request),
      .ready_pick_slot          (ready_pick_slot),
      .ready_pick_fire          (ready_pick_fire),
      .stop_pick_slot           (stop_pick_slot),
      .stop_pick_fire           (stop_pick_fire),
      .clear_pick_slot          (clear_pick_slot),
      .clear_pick_fire          (clear_pick_fire),
      .end_pick_slot            (end_pick_slot),
      .end_pick_fire            (end_pick_fire),
      .release_pick_valid       (release_pick_valid),
      .release_pick_slot        (release_pick_slot),
      .engine_retry_result_valid(engine_retry_result_valid),
      .retry_engine_result_ready(retry_engine_result_ready),
      .engine_retry_result      (engine_retry_result),
      .bf_retry_result_valid    (bf_retry_result_valid),
      .retry_bf_result_ready    (retry_bf_result_ready),
      .bf_retry_result          (bf_retry_result),
      .result_valid             (result_valid),
      .result                   (result),
      .result_taken_valid       (result_taken_valid)
  );

  // The ready path takes the job-table port first, then the stage issue and
  // the rebuild reads.
  assign job_ren = ready_pick_fire || issue_desc_ren || rebuild_job_ren;
  assign job_raddr = ready_pick_fire ? ready_pick_slot
      : issue_desc_ren ? issue_desc_raddr : rebuild_job_raddr;

  // ===========================================================================
  // Rebuild: map checks, grant and the accumulator owner
  // ===========================================================================

  rebuild_step_t                     rebuild_step;
  logic          [    NUM_SLOTS-1:0] rebuild_clear;
  logic                              rebuild_write_valid;
  logic          [       SLOT_W-1:0] rebuild_write_slot;
  logic          [      STAGE_W-1:0] rebuild_write_stage;
  logic          [READ_OFFSET_W-1:0] rebuild_write_offset;
  logic                              rebuild_rekey_valid;
  logic          [       SLOT_W-1:0] rebuild_rekey_slot;
  logic          [              3:0] rebuild_rekey_channel;
  logic          [              3:0] rebuild_rekey_die;

  lsh_retry_rebuild u_rebuild (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .slot_q               (slot_q),
      .job_port_busy        (ready_pick_fire || issue_desc_ren),
      .rebuild_job_ren      (rebuild_job_ren),
      .rebuild_job_raddr    (rebuild_job_raddr),
      .job_rdata_channel    (job_rdata.channel),
      .job_rdata_die        (job_rdata.die),
      .job_rdata_dest_addr  (job_rdata.dest_addr),
      .member_counted       (member_counted),
      .member_matched       (member_matched),
      .issue_pick_valid     (issue_pick_valid),
      .issue_pick_slot      (issue_pick_slot),
      .end_pick_fire        (end_pick_fire),
      .end_pick_slot        (end_pick_slot),
      .rebuild_step         (rebuild_step),
      .owner                (owner),
      .issue_emit_hold      (issue_emit_hold),
      .rebuild_write_valid  (rebuild_write_valid),
      .rebuild_write_slot   (rebuild_write_slot),
      .rebuild_write_stage  (rebuild_write_stage),
      .rebuild_write_offset (rebuild_write_offset),
      .rebuild_rekey_valid  (rebuild_rekey_valid),
      .rebuild_rekey_slot   (rebuild_rekey_slot),
      .rebuild_rekey_channel(rebuild_rekey_channel),
      .rebuild_rekey_die    (rebuild_rekey_die),
      .retry_output_rb_valid(retry_output_rb_valid),
      .retry_output_rb      (retry_output_rb),
      .output_retry_rb_ready(output_retry_rb_ready)
  );

  // ===========================================================================
  // History cache
  // ===========================================================================

  logic                      hcache_lookup_valid;
  logic [        SLOT_W-1:0] hcache_lookup_slot;
  logic                      hcache_lookup_hit;
  logic [       STAGE_W-1:0] hcache_lookup_stage;
  logic [ READ_OFFSET_W-1:0] hcache_lookup_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the checker only
  logic [HCACHE_INDEX_W-1:0] hcache_lookup_index;
  logic                      hcache_update_valid;
  logic                      hcache_update_write;
  logic [        SLOT_W-1:0] hcache_update_slot;
  logic [HCACHE_INDEX_W-1:0] hcache_update_index;
  /* verilator lint_on UNUSEDSIGNAL */

  lsh_retry_hcache u_hcache (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_retry_commit      (regs_retry_commit),
      .sched_retry_admit_valid(sched_retry_admit_valid),
      .sched_retry_admit      (sched_retry_admit),
      .issue_stage_valid      (issue_stage_valid),
      .issue_stage_slot       (issue_stage_slot),
      .issue_stage_strobe_code(issue_stage_strobe_code),
      .issue_stage_step       (issue_stage_step),
      .issue_stage_neighbor   (issue_stage_neighbor),
      .result_taken_valid     (result_taken_valid),
      .result_taken_slot      (result.jid.slot),
      .result_taken_histogram (result.histogram),
      .end_pick_fire          (end_pick_fire),
      .end_pick_slot          (end_pick_slot),
      .end_pick_status        (slot_q[end_pick_slot].end_status),
      .end_pick_fp_decoded    (slot_q[end_pick_slot].fp_decoded),
      .end_pick_stage         (slot_q[end_pick_slot].last_stage),
      .end_pick_tracked_offset(slot_q[end_pick_slot].tracked_offset),
      .rebuild_clear          (rebuild_clear),
      .rebuild_write_valid    (rebuild_write_valid),
      .rebuild_write_slot     (rebuild_write_slot),
      .rebuild_write_stage    (rebuild_write_stage),
      .rebuild_write_offset   (rebuild_write_offset),
      .rebuild_rekey_valid    (rebuild_rekey_valid),
      .rebuild_rekey_slot     (rebuild_rekey_slot),
      .rebuild_rekey_channel  (rebuild_rekey_channel),
      .rebuild_rekey_die      (rebuild_rekey_die),
      .hcache_lookup_valid    (hcache_lookup_valid),
      .hcache_lookup_slot     (hcache_lookup_slot),
      .hcache_lookup_hit      (hcache_lookup_hit),
      .hcache_lookup_stage    (hcache_lookup_stage),
      .hcache_lookup_offset   (hcache_lookup_offset),
      .hcache_lookup_index    (hcache_lookup_index),
      .hcache_update_valid    (hcache_update_valid),
      .hcache_update_write    (hcache_update_write),
      .hcache_update_slot     (hcache_update_slot),
      .hcache_update_index    (hcache_update_index)
  );

  // ===========================================================================
  // Slot decisions
  // ===========================================================================

  logic [  NUM_SLOTS-1:0] expire;
  logic [  NUM_SLOTS-1:0] fault_event;
  logic [  NUM_SLOTS-1:0] lost;
  logic [STAGE_CNT_W-1:0] admit_length;
  logic [  NUM_SLOTS-1:0] slot_member_counted;
  logic [  NUM_SLOTS-1:0] slot_member_matched;
  logic [ WATCHDOG_W-1:0] rebuild_watchdog_q;
  logic [ WATCHDOG_W-1:0] rebuild_deadline_q;

  // The rebuild deadline is formed a cycle ahead, from the next count, to
  // keep the adder out of the slots' next-state paths. REBUILD_WDOG is
  // registered before the adder, to keep its port off the adder too. This
  // only delays a software write by a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_watchdog_q <= '1;
      rebuild_deadline_q <= '0;
    end else begin
      rebuild_watchdog_q <= regs_retry_rebuild_watchdog;
      rebuild_deadline_q <= now_q + rebuild_watchdog_q + 1'b1;
    end
  end
  assign admit_length = length_q[sched_retry_admit.bank][sched_retry_admit.desc.page_type];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lsh_retry_slot #(
        .SLOT(s)
    ) u_slot (
        .state_q                    (slot_q[s]),
        .state_next                 (slot_next[s]),
        .expire                     (expire[s]),
        .fault_event                (fault_event[s]),
        .lost                       (lost[s]),
        .now_q                      (now_q),
        .regs_retry_watchdog        (regs_retry_watchdog),
        .sched_retry_admit_valid    (sched_retry_admit_valid),
        .sched_retry_admit          (sched_retry_admit),
        .sched_retry_admit_abort    (sched_retry_admit_abort),
        .admit_length               (admit_length),
        .sched_retry_abort          (sched_retry_abort),
        .hcache_lookup_valid        (hcache_lookup_valid),
        .hcache_lookup_slot         (hcache_lookup_slot),
        .hcache_lookup_hit          (hcache_lookup_hit),
        .hcache_lookup_stage        (hcache_lookup_stage),
        .hcache_lookup_offset       (hcache_lookup_offset),
        .issue_pick_valid           (issue_pick_valid),
        .issue_pick_slot            (issue_pick_slot),
        .issue_stage_valid          (issue_stage_valid),
        .issue_stage_slot           (issue_stage_slot),
        .issue_stage_epoch          (issue_stage_epoch),
        .issue_stage_mask           (issue_stage_mask),
        .issue_stage_llr_table      (issue_stage_llr_table),
        .issue_fault_valid          (issue_fault_valid),
        .issue_fault_slot           (issue_fault_slot),
        .issue_fault_unsent         (issue_fault_unsent),
        .assembler_retry_pkt_valid  (assembler_retry_pkt_valid),
        .assembler_retry_pkt        (assembler_retry_pkt),
        .assembler_retry_done_valid (assembler_retry_done_valid),
        .assembler_retry_done       (assembler_retry_done),
        .result_valid               (result_valid),
        .result                     (result),
        .output_retry_verdict_valid (output_retry_verdict_valid),
        .output_retry_verdict       (output_retry_verdict),
        .sched_retry_drop_valid     (sched_retry_drop_valid),
        .sched_retry_drop_slot      (sched_retry_drop_slot),
        .ready_pick_fire            (ready_pick_fire),
        .ready_pick_slot            (ready_pick_slot),
        .stop_pick_fire             (stop_pick_fire),
        .stop_pick_slot             (stop_pick_slot),
        .clear_pick_fire            (clear_pick_fire),
        .clear_pick_slot            (clear_pick_slot),
        .end_pick_fire              (end_pick_fire),
        .end_pick_slot              (end_pick_slot),
        .output_retry_end_done_valid(output_retry_end_done_valid),
        .output_retry_end_done_slot (output_retry_end_done_slot),
        .release_pick_valid         (release_pick_valid),
        .release_pick_slot          (release_pick_slot),
        .rebuild_deadline           (rebuild_deadline_q),
        .owner                      (owner),
        .rebuild_step               (rebuild_step),
        .output_retry_rb_fault_valid(output_retry_rb_fault_valid),
        .output_retry_rb_fault_begun(output_retry_rb_fault_begun),
        .member_counted             (slot_member_counted[s]),
        .member_matched             (slot_member_matched[s])
    );
  end

  // The walk of a rebuild job failed in this cycle.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rebuild_clear[s] = slot_next[s].rb_entered && !slot_q[s].rb_entered;
    end
  end

  assign member_counted = |slot_member_counted;
  assign member_matched = |slot_member_matched;

  // ===========================================================================
  // Messages out
  // ===========================================================================

  lsh_retry_messages u_messages (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .slot_q                      (slot_q),
      .ready_pick_fire             (ready_pick_fire),
      .ready_pick_slot             (ready_pick_slot),
      .stop_pick_fire              (stop_pick_fire),
      .stop_pick_slot              (stop_pick_slot),
      .clear_pick_fire             (clear_pick_fire),
      .clear_pick_slot             (clear_pick_slot),
      .end_pick_fire               (end_pick_fire),
      .end_pick_slot               (end_pick_slot),
      .release_pick_valid          (release_pick_valid),
      .release_pick_slot           (release_pick_slot),
      .job_rdata_dest_addr         (job_rdata.dest_addr),
      .issue_expect_valid          (issue_expect_valid),
      .issue_expect                (issue_expect),
      .owner                       (owner),
      .retry_sched_ready_valid     (retry_sched_ready_valid),
      .retry_sched_ready           (retry_sched_ready),
      .retry_engine_stop_valid     (retry_engine_stop_valid),
      .retry_engine_stop_jid       (retry_engine_stop_jid),
      .retry_sched_stop_valid      (retry_sched_stop_valid),
      .retry_sched_stop_slot       (retry_sched_stop_slot),
      .retry_assembler_expect_valid(retry_assembler_expect_valid),
      .retry_assembler_expect      (retry_assembler_expect),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .retry_sched_release_valid   (retry_sched_release_valid),
      .retry_sched_release_slot    (retry_sched_release_slot),
      .retry_regs_bank_use         (retry_regs_bank_use)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // read by the testbench only
  logic [NUM_SLOTS-1:0] event_pending_q[3];
  /* verilator lint_on UNUSEDSIGNAL */

  lsh_retry_events u_events (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fault_event           (fault_event),
      .issue_fault_valid     (issue_fault_valid),
      .issue_fault_slot      (issue_fault_slot),
      .expire                (expire),
      .lost                  (lost),
      .event_pending_q       (event_pending_q),
      .retry_regs_event_valid(retry_regs_event_valid),
      .retry_regs_event      (retry_regs_event)
  );

endmodule

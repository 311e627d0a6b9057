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
    input  logic                         regs_retry_commit,
    output logic        [SLOT_CNT_W-1:0] retry_regs_bank_use   [2],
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
    input  logic         [SLOT_W-1:0] output_retry_end_done_slot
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
        slot_q[s]       <= '0;
        slot_q[s].phase <= PH_IDLE;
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
  logic        [    NUM_SLOTS-1:0][      EPOCH_W-1:0] slot_epoch;
  logic        [    NUM_SLOTS-1:0][READ_OFFSET_W-1:0] slot_tracked_offset;
  logic                                               issue_desc_ren;
  logic        [       SLOT_W-1:0]                    issue_desc_raddr;
  rcmd_addr_t                                         issue_desc;
  logic                                               issue_pick_valid;
  logic        [       SLOT_W-1:0]                    issue_pick_slot;
  logic                                               issue_stage_valid;
  logic        [       SLOT_W-1:0]                    issue_stage_slot;
  logic        [      EPOCH_W-1:0]                    issue_stage_epoch;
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

  // A stage starts only with no read of the slot outstanding and its old
  // expectation cleared, so no packet of an older epoch is ever in flight.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      start_request[s] = slot_q[s].phase == PH_START && slot_q[s].outstanding == '0
          && !slot_q[s].clear_pending && !slot_q[s].stop_pending && !slot_q[s].lookup_pending;
      slot_first_pass[s] = first_pass_of(slot_q[s]);
      slot_bank[s] = slot_q[s].bank;
      slot_page_type[s] = slot_q[s].page_type;
      slot_stage[s] = slot_q[s].stage;
      slot_epoch[s] = slot_q[s].epoch;
      slot_tracked_offset[s] = slot_q[s].tracked_offset;
    end
  end

  always_comb begin
    issue_desc.channel   = job_rdata.channel;
    issue_desc.die       = job_rdata.die;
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
      .m_axis_rcmd_tdata             (m_axis_rcmd_tdata),
      .m_axis_rcmd_tvalid            (m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready            (m_axis_rcmd_tready)
  );

  // ===========================================================================
  // Work picks: ready, stop, clear, end and release
  // ===========================================================================

  logic [NUM_SLOTS-1:0] ready_request;
  logic [NUM_SLOTS-1:0] stop_request;
  logic [NUM_SLOTS-1:0] clear_request;
  logic [NUM_SLOTS-1:0] end_request;
  logic [NUM_SLOTS-1:0] release_request;
  logic                 ready_pick_valid;
  logic [   SLOT_W-1:0] ready_pick_slot;
  logic                 stop_pick_valid;
  logic [   SLOT_W-1:0] stop_pick_slot;
  logic                 stop_pick_fire;
  logic                 clear_pick_valid;
  logic [   SLOT_W-1:0] clear_pick_slot;
  logic                 clear_pick_fire;
  logic                 end_pick_valid;
  logic [   SLOT_W-1:0] end_pick_slot;
  logic                 end_pick_fire;
  logic                 release_pick_valid;
  logic [   SLOT_W-1:0] release_pick_slot;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ready_request[s] = slot_q[s].phase == PH_QUEUED && slot_q[s].ready_pending
          && !slot_q[s].stop_pending;
      stop_request[s] = slot_q[s].engine_held && !slot_q[s].stop_sent
          && (slot_q[s].stop_pending || slot_q[s].phase == PH_RECOVER);
      clear_request[s] = slot_q[s].clear_pending;
      end_request[s] = slot_q[s].end_pending;
      release_request[s] = slot_q[s].phase == PH_ENDED && slot_q[s].record_done
          && !slot_q[s].end_pending && !slot_q[s].clear_pending && slot_q[s].outstanding == '0
          && !slot_q[s].quarantined;
    end
  end

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_ready_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready_request),
      .advance    (ready_pick_fire),
      .grant_valid(ready_pick_valid),
      .grant_index(ready_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_stop_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (stop_request),
      .advance    (stop_pick_fire),
      .grant_valid(stop_pick_valid),
      .grant_index(stop_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_clear_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (clear_request),
      .advance    (clear_pick_fire),
      .grant_valid(clear_pick_valid),
      .grant_index(clear_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_end_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (end_request),
      .advance    (end_pick_fire),
      .grant_valid(end_pick_valid),
      .grant_index(end_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_release_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_request),
      .advance    (release_pick_valid),
      .grant_valid(release_pick_valid),
      .grant_index(release_pick_slot)
  );

  assign ready_pick_fire = ready_pick_valid;
  assign stop_pick_fire = stop_pick_valid;
  assign clear_pick_fire = clear_pick_valid && !issue_expect_valid;
  assign end_pick_fire = end_pick_valid && (!retry_output_end_valid || retry_output_end_ready);

  // The ready path takes the job-table port first.
  assign job_ren = ready_pick_fire || issue_desc_ren;
  assign job_raddr = ready_pick_fire ? ready_pick_slot : issue_desc_raddr;

  // ===========================================================================
  // Engine results, one per cycle, the first-pass engine last
  // ===========================================================================

  logic            result_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The cycle count is used by the scheduler only.
  lsh_dec_result_t result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            result_taken_valid;

  always_comb begin
    result_valid = 1'b0;
    result       = engine_retry_result[0];
    for (int e = 0; e < NUM_ENGINES; e++) begin
      retry_engine_result_ready[e] = engine_retry_result_valid[e] && !result_valid;
      if (engine_retry_result_valid[e] && !result_valid) begin
        result_valid = 1'b1;
        result       = engine_retry_result[e];
      end
    end
    retry_bf_result_ready = bf_retry_result_valid && !result_valid;
    if (bf_retry_result_valid && !result_valid) begin
      result_valid = 1'b1;
      result       = bf_retry_result;
    end
  end

  // Converged min-sum decode for the verdict and the offset direction
  assign result_taken_valid = result_valid && !first_pass_of(slot_q[result.jid.slot])
      && result.converged && !result.stalled
      && !result.aborted && !result.fault && !result.parity_error
      && slot_q[result.jid.slot].engine_held && slot_q[result.jid.slot].epoch == result.jid.epoch;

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
        .release_pick_slot          (release_pick_slot)
    );
  end

  // ===========================================================================
  // Messages out
  // ===========================================================================

  // Ready job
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
    retry_sched_ready.dest_addr  = job_rdata.dest_addr;
  end

  assign retry_sched_ready_valid = ready_send_q;

  // Stop pulse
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

  // Stage expectation or clear
  always_comb begin
    retry_assembler_expect_valid = issue_expect_valid || clear_pick_fire;
    if (issue_expect_valid) begin
      retry_assembler_expect = issue_expect;
    end else begin
      retry_assembler_expect.jid.epoch       = slot_q[clear_pick_slot].epoch;
      retry_assembler_expect.jid.slot        = clear_pick_slot;
      retry_assembler_expect.neighbor_preset = 1'b0;
      retry_assembler_expect.strobe_mask     = '0;
    end
  end

  // Job end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_output_end_valid <= 1'b0;
      retry_output_end       <= '0;
    end else begin
      if (end_pick_fire) begin
        retry_output_end_valid      <= 1'b1;
        retry_output_end.jid.epoch  <= slot_q[end_pick_slot].epoch;
        retry_output_end.jid.slot   <= end_pick_slot;
        retry_output_end.tag        <= slot_q[end_pick_slot].tag;
        retry_output_end.queue      <= slot_q[end_pick_slot].job_queue;
        retry_output_end.status     <= slot_q[end_pick_slot].end_status;
        retry_output_end.iterations <= slot_q[end_pick_slot].iterations;
        retry_output_end.stage      <= slot_q[end_pick_slot].last_stage;
        retry_output_end.decodes    <= slot_q[end_pick_slot].decodes;
        retry_output_end.stalls     <= slot_q[end_pick_slot].stalls;
        retry_output_end.fp_ran     <= slot_q[end_pick_slot].fp_ran;
        retry_output_end.fp_decoded <= slot_q[end_pick_slot].fp_decoded;
      end else if (retry_output_end_ready) begin
        retry_output_end_valid <= 1'b0;
      end
    end
  end

  // slot release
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

  // ===========================================================================
  // Events
  // ===========================================================================

  // FSM faults first, then watchdog expiries, then lost reads
  localparam int NUM_EVENT_KINDS = 3;
  localparam lsh_event_e EVENT_CODE[NUM_EVENT_KINDS] = '{EV_FSM_ILLEGAL, EV_WATCHDOG, EV_READ_LOST};

  logic       [NUM_SLOTS-1:0] event_pending_q  [NUM_EVENT_KINDS];
  logic       [NUM_SLOTS-1:0] event_raise      [NUM_EVENT_KINDS];
  logic       [NUM_SLOTS-1:0] event_take       [NUM_EVENT_KINDS];
  logic                       event_any;
  lsh_event_e                 event_code;
  logic       [   SLOT_W-1:0] event_slot;
  lsh_event_e                 event_out_code_q;
  logic       [   SLOT_W-1:0] event_out_slot_q;

  // A dead issue state is logged with its last slot, even when it holds none.
  assign event_raise[0] = fault_event | (NUM_SLOTS'(issue_fault_valid) << issue_fault_slot);
  assign event_raise[1] = expire;
  assign event_raise[2] = lost;

  always_comb begin
    event_any  = 1'b0;
    event_code = EV_NONE;
    event_slot = '0;
    for (int k = NUM_EVENT_KINDS - 1; k >= 0; k--) begin
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (event_pending_q[k][s]) begin
          event_any  = 1'b1;
          event_code = EVENT_CODE[k];
          event_slot = SLOT_W'(s);
        end
      end
    end
    for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        event_take[k][s] = event_any && event_code == EVENT_CODE[k] && event_slot == SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
        event_pending_q[k] <= '0;
      end
      retry_regs_event_valid <= 1'b0;
      event_out_slot_q       <= '0;
      event_out_code_q       <= EV_NONE;
    end else begin
      for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
        event_pending_q[k] <= (event_pending_q[k] & ~event_take[k]) | event_raise[k];
      end
      retry_regs_event_valid <= event_any;
      if (event_any) begin
        event_out_slot_q <= event_slot;
        event_out_code_q <= event_code;
      end
    end
  end

  assign retry_regs_event = '{unit: UNIT_RETRY, slot: event_out_slot_q, code: event_out_code_q};

endmodule

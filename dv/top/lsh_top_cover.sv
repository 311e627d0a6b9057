// =============================================================================
// lsh_top_cover.sv : test-plan cover points of the top level
// =============================================================================

module lsh_top_cover
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completion records
    input logic        record_issue_valid,
    input logic        record_issue_ready,
    input lsh_status_e record_issue_status,
    input logic        record_held,
    input logic        ring_space,
    input logic        ring_advance,
    input logic        ring_wrap,

    // dispatch and revocation
    input logic                 dispatch_valid  [NUM_ENGINES],
    input logic                 dispatch_ready  [NUM_ENGINES],
    input lsh_job_ctx_t         dispatch_ctx    [NUM_ENGINES],
    input logic                 revoke_ack_valid[NUM_ENGINES],
    input logic                 revoke_ack_hit  [NUM_ENGINES],

    // retry walk
    input logic                   stage_issue_valid,
    input logic [            1:0] stage_issue_strobe_code,
    input logic [    STAGE_W-1:0] stage_issue_stage,
    input logic [STAGE_CNT_W-1:0] stage_issue_length,
    input logic                   hcache_lookup_valid,
    input logic                   hcache_lookup_hit,
    input logic [  NUM_SLOTS-1:0] watchdog_expire,

    // sense data for an ended job
    input logic        sense_report_valid,
    input logic        sense_slot_ended,
    input lsh_status_e sense_slot_end_status,

    // queue configuration and held slots
    input logic      [  NUM_QUEUES-1:0] queue_enable,
    input lsh_qcfg_t                    queue_cfg   [NUM_QUEUES],
    input logic      [SLOT_CNT_W-1:0]   queue_held  [NUM_QUEUES],

    // unit events
    input logic       intake_event_valid,
    input lsh_event_t intake_event,
    input logic       sched_event_valid,
    input lsh_event_t sched_event,
    input logic       retry_event_valid,
    input lsh_event_t retry_event,
    input logic       assembler_event_valid,
    input lsh_event_t assembler_event,
    input logic       cwbuf_event_valid,
    input lsh_event_t cwbuf_event,
    input logic       engine_event_valid[NUM_ENGINES],
    input lsh_event_t engine_event      [NUM_ENGINES],
    input logic       output_event_valid,
    input lsh_event_t output_event,

    // write responses
    input logic       axi_bvalid,
    input logic       axi_bready,
    input logic [1:0] axi_bresp
);

  // ===========================================================================
  // Derived conditions
  // ===========================================================================

  logic                  record_fire;
  logic                  dispatch_fire;
  lsh_job_ctx_t          dispatch_fire_ctx;
  logic [NUM_QUEUES-1:0] queue_enable_q;
  logic [NUM_QUEUES-1:0] queue_disable_reserved;

  assign record_fire = record_issue_valid && record_issue_ready;

  // The scheduler dispatches to one engine per cycle, so engine 0 wins a tie.
  always_comb begin
    dispatch_fire     = 1'b0;
    dispatch_fire_ctx = dispatch_ctx[0];
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (dispatch_valid[engine] && dispatch_ready[engine]) begin
        dispatch_fire     = 1'b1;
        dispatch_fire_ctx = dispatch_ctx[engine];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_enable_q <= '0;
    end else begin
      queue_enable_q <= queue_enable;
    end
  end

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_disable_reserved[queue] = queue_enable_q[queue] && !queue_enable[queue]
          && (queue_held[queue] != '0) && (queue_cfg[queue].reservation != '0);
    end
  end

  // event codes raised by any unit in this cycle
  logic       [      8:0] event_valid;
  lsh_event_t             event_all   [9];
  logic       [     15:0] event_code_seen;

  always_comb begin
    event_valid  = {
      output_event_valid,
      engine_event_valid[1],
      engine_event_valid[0],
      cwbuf_event_valid,
      assembler_event_valid,
      retry_event_valid,
      sched_event_valid,
      intake_event_valid,
      1'b0
    };
    event_all[0] = '0;
    event_all[1] = intake_event;
    event_all[2] = sched_event;
    event_all[3] = retry_event;
    event_all[4] = assembler_event;
    event_all[5] = cwbuf_event;
    event_all[6] = engine_event[0];
    event_all[7] = engine_event[1];
    event_all[8] = output_event;
    event_code_seen = '0;
    for (int source = 0; source < 9; source++) begin
      if (event_valid[source]) begin
        event_code_seen[event_all[source].code] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Completion statuses
  // ===========================================================================

  covergroup cg_top_status @(posedge clk);
    cp_status: coverpoint record_issue_status iff (rst_n && record_fire) {
      bins ok = {ST_OK};
      bins uncorrectable = {ST_UNCORRECTABLE};
      bins crc_mismatch = {ST_CRC_MISMATCH};
      bins aborted = {ST_ABORTED};
      bins queue_full = {ST_QUEUE_FULL};
      bins queue_disabled = {ST_QUEUE_DISABLED};
      bins bad_descriptor = {ST_BAD_DESCRIPTOR};
      bins timeout = {ST_TIMEOUT};
      bins sense_error = {ST_SENSE_ERROR};
      bins buf_parity = {ST_BUF_PARITY};
      bins ctrl_fault = {ST_CTRL_FAULT};
      bins dma_error = {ST_DMA_ERROR};
    }
  endgroup

  // ===========================================================================
  // Profiles, strobes and retry stages
  // ===========================================================================

  covergroup cg_top_profile @(posedge clk);
    cp_profile: coverpoint dispatch_fire_ctx.profile iff (rst_n && dispatch_fire) {
      bins profile[] = {[0 : NUM_PROFILES - 1]};
    }
  endgroup

  covergroup cg_top_strobes @(posedge clk);
    cp_strobes: coverpoint stage_issue_strobe_code iff (rst_n && stage_issue_valid) {
      bins strobes_0 = {2'd0};
      bins strobes_2 = {2'd1};
      bins strobes_4 = {2'd2};
      bins strobes_6 = {2'd3};
    }
  endgroup

  covergroup cg_top_full_table @(posedge clk);
    cp_stage: coverpoint stage_issue_stage
        iff (rst_n && stage_issue_valid && stage_issue_length == STAGE_CNT_W'(MAX_STAGES)) {
      bins stage[] = {[0 : MAX_STAGES - 1]};
    }
  endgroup

  cg_top_status     u_cg_status = new();
  cg_top_profile    u_cg_profile = new();
  cg_top_strobes    u_cg_strobes = new();
  cg_top_full_table u_cg_full_table = new();

  // ===========================================================================
  // Corner cases of the block
  // ===========================================================================

  c_sense_for_aborted_job :
  cover property (@(posedge clk) disable iff (!rst_n)
    sense_report_valid && sense_slot_ended && sense_slot_end_status == ST_ABORTED);

  c_queue_disabled_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) |queue_disable_reserved);

  // ===========================================================================
  // History cache, revocation, watchdog and ring
  // ===========================================================================

  c_hcache_hit :
  cover property (@(posedge clk) disable iff (!rst_n) hcache_lookup_valid && hcache_lookup_hit);

  c_hcache_miss :
  cover property (@(posedge clk) disable iff (!rst_n) hcache_lookup_valid && !hcache_lookup_hit);

  c_revoke_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
    (revoke_ack_valid[0] && revoke_ack_hit[0]) || (revoke_ack_valid[1] && revoke_ack_hit[1]));

  c_watchdog_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) |watchdog_expire);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) record_held && !ring_space);

  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ring_advance && ring_wrap);

  // ===========================================================================
  // Write errors
  // ===========================================================================

  c_axi_bresp_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && axi_bready && axi_bresp == 2'b10);

  c_axi_bresp_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && axi_bready && axi_bresp == 2'b11);

  c_data_burst_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    output_event_valid && output_event.code == EV_DMA_ERROR);

  c_record_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    output_event_valid && output_event.code == EV_RING_WRITE_ERR);

  // ===========================================================================
  // Event codes, any unit
  // ===========================================================================

  c_event_fsm_illegal :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_FSM_ILLEGAL]);

  c_event_ptr_repaired :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_PTR_REPAIRED]);

  c_event_ptr_fatal :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_PTR_FATAL]);

  c_event_sense_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_SENSE_STALE]);

  c_event_sense_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_SENSE_DUPLICATE]);

  c_event_sense_malformed :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_SENSE_MALFORMED]);

  c_event_buf_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_BUF_PARITY]);

  c_event_dma_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_DMA_ERROR]);

  c_event_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_WATCHDOG]);

  c_event_read_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_READ_LOST]);

  c_event_ring_write_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    event_code_seen[EV_RING_WRITE_ERR]);

  // ===========================================================================
  // Control upsets, by unit
  // ===========================================================================

  c_upset_fsm_intake :
  cover property (@(posedge clk) disable iff (!rst_n)
    intake_event_valid && intake_event.code == EV_FSM_ILLEGAL);

  c_upset_fsm_sched :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_event_valid && sched_event.code == EV_FSM_ILLEGAL);

  c_upset_fsm_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
    retry_event_valid && retry_event.code == EV_FSM_ILLEGAL);

  c_upset_fsm_assembler :
  cover property (@(posedge clk) disable iff (!rst_n)
    assembler_event_valid && assembler_event.code == EV_FSM_ILLEGAL);

  c_upset_fsm_engine0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_event_valid[0] && engine_event[0].code == EV_FSM_ILLEGAL);

  c_upset_fsm_engine1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_event_valid[1] && engine_event[1].code == EV_FSM_ILLEGAL);

  c_upset_fsm_output :
  cover property (@(posedge clk) disable iff (!rst_n)
    output_event_valid && output_event.code == EV_FSM_ILLEGAL);

  c_upset_ptr_intake :
  cover property (@(posedge clk) disable iff (!rst_n)
    intake_event_valid && intake_event.code == EV_PTR_REPAIRED);

  c_upset_ptr_engine0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_event_valid[0] && engine_event[0].code == EV_PTR_REPAIRED);

  c_upset_ptr_engine1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_event_valid[1] && engine_event[1].code == EV_PTR_REPAIRED);

endmodule

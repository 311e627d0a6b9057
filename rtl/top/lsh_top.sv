// =============================================================================
// lsh_top.sv : Lashio-LDPC top level
// =============================================================================

module lsh_top
  import lsh_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // Descriptors
    input  logic [DESC_W-1:0] s_axis_desc_tdata,
    input  logic              s_axis_desc_tvalid,
    output logic              s_axis_desc_tready,

    // Read commands
    output logic [RCMD_W-1:0] m_axis_rcmd_tdata,
    output logic [ TID_W-1:0] m_axis_rcmd_tid,
    output logic              m_axis_rcmd_tvalid,
    input  logic              m_axis_rcmd_tready,

    // Sense data
    input  logic [ SENSE_W-1:0] s_axis_sense_tdata,
    input  logic [   TID_W-1:0] s_axis_sense_tid,
    input  logic [STROBE_W-1:0] s_axis_sense_tuser,
    input  logic                s_axis_sense_tlast,
    input  logic                s_axis_sense_tvalid,
    output logic                s_axis_sense_tready,

    // AXI4 write master
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  DATA_W-1:0] m_axi_wdata,
    output logic [  STRB_W-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    output logic irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n_sync;

  lsh_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ===========================================================================
  // Unit connections
  // ===========================================================================

  // Registers
  logic                             regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                      regs_all_tbl_wr;
  logic                             regs_all_enable;
  logic                             regs_all_disabled;
  logic                             regs_all_active_bank;
  logic            [NUM_QUEUES-1:0] regs_sched_queue_enable;
  lsh_qcfg_t                        regs_sched_qcfg              [ NUM_QUEUES];
  logic            [          15:0] regs_sched_quantum;
  logic            [NUM_QUEUES-1:0] regs_sched_abort_set;
  logic            [NUM_QUEUES-1:0] sched_regs_abort_done;
  logic            [SLOT_CNT_W-1:0] sched_regs_slots_used;
  logic            [          31:0] regs_retry_watchdog;
  logic            [          31:0] regs_retry_rebuild_watchdog;
  logic                             regs_retry_commit;
  logic            [SLOT_CNT_W-1:0] retry_regs_bank_use          [          2];
  logic            [NUM_QUEUES-1:0] regs_intake_queue_enable;
  logic            [    ADDR_W-1:0] regs_intake_ring_base;
  logic            [           3:0] regs_intake_ring_size;
  logic            [          15:0] regs_intake_ring_cons;
  logic                             regs_intake_ring_clear;
  logic            [          31:0] regs_intake_coalesce;
  logic            [          15:0] intake_regs_ring_prod;
  logic                             intake_regs_irq_completion;
  logic                             intake_regs_busy;
  logic                             output_regs_busy;
  logic                             output_regs_count_valid;
  lsh_count_t                       output_regs_count;

  // Events
  logic                             intake_regs_event_valid;
  lsh_event_t                       intake_regs_event;
  logic                             sched_regs_event_valid;
  lsh_event_t                       sched_regs_event;
  logic                             retry_regs_event_valid;
  lsh_event_t                       retry_regs_event;
  logic                             assembler_regs_event_valid;
  lsh_event_t                       assembler_regs_event;
  logic                             cwbuf_regs_event_valid;
  lsh_event_t                       cwbuf_regs_event;
  logic                             engine_regs_event_valid      [NUM_ENGINES];
  lsh_event_t                       engine_regs_event            [NUM_ENGINES];
  logic                             output_regs_event_valid;
  lsh_event_t                       output_regs_event;

  // Intake
  logic            [NUM_QUEUES-1:0] intake_sched_nonempty;
  logic                             sched_intake_peek_valid;
  logic            [   QUEUE_W-1:0] sched_intake_peek_queue;
  logic                             intake_sched_peek_ready;
  logic                             intake_sched_head_valid;
  lsh_desc_t                        intake_sched_head;
  logic                             sched_intake_pop;
  logic                             intake_output_reject_valid;
  logic                             intake_output_reject_ready;
  lsh_reject_t                      intake_output_reject;
  logic            [    ADDR_W-1:0] intake_output_ring_addr;
  logic                             intake_output_ring_phase;
  logic                             intake_output_ring_space;
  logic                             output_intake_ring_advance;

  // Scheduler
  logic                             sched_retry_admit_valid;
  lsh_admit_t                       sched_retry_admit;
  logic                             retry_sched_ready_valid;
  lsh_job_ctx_t                     retry_sched_ready;
  logic                             retry_sched_release_valid;
  logic            [    SLOT_W-1:0] retry_sched_release_slot;
  logic                             sched_retry_admit_abort;
  logic            [NUM_QUEUES-1:0] sched_retry_abort;
  logic                             retry_sched_stop_valid;
  logic            [    SLOT_W-1:0] retry_sched_stop_slot;
  logic                             sched_retry_drop_valid;
  logic            [    SLOT_W-1:0] sched_retry_drop_slot;
  logic                             sched_engine_dispatch_valid  [NUM_ENGINES];
  logic                             engine_sched_dispatch_ready  [NUM_ENGINES];
  lsh_job_ctx_t                     sched_engine_dispatch        [NUM_ENGINES];
  logic                             sched_engine_revoke_valid    [NUM_ENGINES];
  logic                             engine_sched_revoke_ack_valid[NUM_ENGINES];
  logic                             engine_sched_revoke_ack_hit  [NUM_ENGINES];
  logic                             engine_sched_start_valid     [NUM_ENGINES];
  logic                             engine_sched_end_valid       [NUM_ENGINES];
  logic            [   CYCLE_W-1:0] engine_sched_end_cycles      [NUM_ENGINES];

  // Retry sequencer
  logic                             retry_assembler_expect_valid;
  lsh_expect_t                      retry_assembler_expect;
  logic                             assembler_retry_pkt_valid;
  lsh_pkt_report_t                  assembler_retry_pkt;
  logic                             assembler_retry_done_valid;
  lsh_sense_done_t                  assembler_retry_done;
  logic                             engine_retry_result_valid    [NUM_ENGINES];
  logic                             retry_engine_result_ready    [NUM_ENGINES];
  lsh_dec_result_t                  engine_retry_result          [NUM_ENGINES];
  logic                             retry_engine_stop_valid;
  lsh_jid_t                         retry_engine_stop_jid;
  logic                             output_retry_verdict_valid;
  lsh_verdict_t                     output_retry_verdict;
  logic                             retry_output_end_valid;
  logic                             retry_output_end_ready;
  lsh_job_end_t                     retry_output_end;
  logic                             output_retry_end_done_valid;
  logic            [    SLOT_W-1:0] output_retry_end_done_slot;
  logic                             retry_output_rb_valid;
  lsh_rb_cmd_t                      retry_output_rb;
  logic                             output_retry_rb_ready;
  logic                             output_retry_rb_fault_valid;
  logic                             output_retry_rb_fault_begun;

  // Codeword buffer
  logic                             assembler_cwbuf_req_valid;
  logic                             cwbuf_assembler_req_ready;
  lsh_buf_req_t                     assembler_cwbuf_req;
  logic                             assembler_cwbuf_wr_valid;
  lsh_buf_req_t                     assembler_cwbuf_wr;
  logic                             assembler_cwbuf_wr_poison;
  logic                             cwbuf_assembler_rsp_valid;
  lsh_buf_rsp_t                     cwbuf_assembler_rsp;
  logic                             engine_cwbuf_req_valid       [NUM_ENGINES];
  logic                             cwbuf_engine_req_ready       [NUM_ENGINES];
  lsh_buf_req_t                     engine_cwbuf_req             [NUM_ENGINES];
  logic                             cwbuf_engine_rsp_valid       [NUM_ENGINES];
  lsh_buf_rsp_t                     cwbuf_engine_rsp             [NUM_ENGINES];

  // First-pass engine
  logic                             sched_bf_dispatch_valid;
  logic                             bf_sched_dispatch_ready;
  lsh_job_ctx_t                     sched_bf_dispatch;
  logic                             sched_bf_dispatch_stop;
  logic                             bf_sched_start_valid;
  logic                             bf_sched_end_valid;
  logic            [   CYCLE_W-1:0] bf_sched_end_cycles;
  lsh_jid_t                         bf_sched_end_jid;
  logic                             bf_cwbuf_req_valid;
  logic                             cwbuf_bf_req_ready;
  lsh_buf_req_t                     bf_cwbuf_req;
  logic                             cwbuf_bf_rsp_valid;
  lsh_buf_hard_rsp_t                cwbuf_bf_rsp;
  logic                             bf_retry_result_valid;
  logic                             retry_bf_result_ready;
  lsh_dec_result_t                  bf_retry_result;
  logic                             bf_output_unload_valid;
  logic                             output_bf_unload_ready;
  logic            [    DATA_W-1:0] bf_output_unload_data;
  logic                             bf_output_unload_last;
  lsh_unload_hdr_t                  bf_output_unload_hdr;
  logic                             bf_output_unload_discard;
  logic                             bf_regs_fp_unusable;
  logic                             bf_regs_event_valid;
  lsh_event_t                       bf_regs_event;

  // Engine unload
  logic                             engine_output_unload_valid   [NUM_ENGINES];
  logic                             output_engine_unload_ready   [NUM_ENGINES];
  logic            [    DATA_W-1:0] engine_output_unload_data    [NUM_ENGINES];
  logic                             engine_output_unload_last    [NUM_ENGINES];
  lsh_unload_hdr_t                  engine_output_unload_hdr     [NUM_ENGINES];
  logic                             engine_output_unload_discard [NUM_ENGINES];

  // ===========================================================================
  // Registers
  // ===========================================================================

  lsh_regs u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (s_axil_awprot),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_arprot             (s_axil_arprot),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .regs_all_tbl_wr_valid     (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr           (regs_all_tbl_wr),
      .regs_all_enable           (regs_all_enable),
      .regs_all_disabled         (regs_all_disabled),
      .regs_all_active_bank      (regs_all_active_bank),
      .regs_sched_queue_enable   (regs_sched_queue_enable),
      .regs_sched_qcfg           (regs_sched_qcfg),
      .regs_sched_quantum        (regs_sched_quantum),
      .regs_sched_abort_set      (regs_sched_abort_set),
      .sched_regs_abort_done     (sched_regs_abort_done),
      .sched_regs_slots_used     (sched_regs_slots_used),
      .regs_retry_watchdog       (regs_retry_watchdog),
      .regs_retry_rebuild_watchdog(regs_retry_rebuild_watchdog),
      .regs_retry_commit         (regs_retry_commit),
      .retry_regs_bank_use       (retry_regs_bank_use),
      .regs_intake_queue_enable  (regs_intake_queue_enable),
      .regs_intake_ring_base     (regs_intake_ring_base),
      .regs_intake_ring_size     (regs_intake_ring_size),
      .regs_intake_ring_cons     (regs_intake_ring_cons),
      .regs_intake_ring_clear    (regs_intake_ring_clear),
      .regs_intake_coalesce      (regs_intake_coalesce),
      .intake_regs_ring_prod     (intake_regs_ring_prod),
      .intake_regs_irq_completion(intake_regs_irq_completion),
      .intake_regs_busy          (intake_regs_busy),
      .output_regs_busy          (output_regs_busy),
      .output_regs_count_valid   (output_regs_count_valid),
      .output_regs_count         (output_regs_count),
      .intake_regs_event_valid   (intake_regs_event_valid),
      .intake_regs_event         (intake_regs_event),
      .sched_regs_event_valid    (sched_regs_event_valid),
      .sched_regs_event          (sched_regs_event),
      .retry_regs_event_valid    (retry_regs_event_valid),
      .retry_regs_event          (retry_regs_event),
      .assembler_regs_event_valid(assembler_regs_event_valid),
      .assembler_regs_event      (assembler_regs_event),
      .cwbuf_regs_event_valid    (cwbuf_regs_event_valid),
      .cwbuf_regs_event          (cwbuf_regs_event),
      .engine_regs_event_valid   (engine_regs_event_valid),
      .engine_regs_event         (engine_regs_event),
      .output_regs_event_valid   (output_regs_event_valid),
      .output_regs_event         (output_regs_event),
      .bf_regs_fp_unusable       (bf_regs_fp_unusable),
      .bf_regs_event_valid       (bf_regs_event_valid),
      .bf_regs_event             (bf_regs_event),
      .irq                       (irq)
  );

  // ===========================================================================
  // Intake
  // ===========================================================================

  lsh_intake u_intake (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .s_axis_desc_tdata         (s_axis_desc_tdata),
      .s_axis_desc_tvalid        (s_axis_desc_tvalid),
      .s_axis_desc_tready        (s_axis_desc_tready),
      .regs_all_enable           (regs_all_enable),
      .regs_intake_queue_enable  (regs_intake_queue_enable),
      .regs_intake_ring_base     (regs_intake_ring_base),
      .regs_intake_ring_size     (regs_intake_ring_size),
      .regs_intake_ring_cons     (regs_intake_ring_cons),
      .regs_intake_ring_clear    (regs_intake_ring_clear),
      .regs_intake_coalesce      (regs_intake_coalesce),
      .intake_regs_ring_prod     (intake_regs_ring_prod),
      .intake_regs_irq_completion(intake_regs_irq_completion),
      .intake_regs_busy          (intake_regs_busy),
      .intake_regs_event_valid   (intake_regs_event_valid),
      .intake_regs_event         (intake_regs_event),
      .intake_sched_nonempty     (intake_sched_nonempty),
      .sched_intake_peek_valid   (sched_intake_peek_valid),
      .sched_intake_peek_queue   (sched_intake_peek_queue),
      .intake_sched_peek_ready   (intake_sched_peek_ready),
      .intake_sched_head_valid   (intake_sched_head_valid),
      .intake_sched_head         (intake_sched_head),
      .sched_intake_pop          (sched_intake_pop),
      .intake_output_reject_valid(intake_output_reject_valid),
      .intake_output_reject_ready(intake_output_reject_ready),
      .intake_output_reject      (intake_output_reject),
      .intake_output_ring_addr   (intake_output_ring_addr),
      .intake_output_ring_phase  (intake_output_ring_phase),
      .intake_output_ring_space  (intake_output_ring_space),
      .output_intake_ring_advance(output_intake_ring_advance)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  lsh_sched #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_sched (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .regs_all_enable              (regs_all_enable),
      .regs_all_active_bank         (regs_all_active_bank),
      .regs_all_tbl_wr_valid        (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr              (regs_all_tbl_wr),
      .regs_sched_queue_enable      (regs_sched_queue_enable),
      .regs_sched_qcfg              (regs_sched_qcfg),
      .regs_sched_quantum           (regs_sched_quantum),
      .regs_sched_abort_set         (regs_sched_abort_set),
      .sched_regs_abort_done        (sched_regs_abort_done),
      .sched_regs_slots_used        (sched_regs_slots_used),
      .sched_regs_event_valid       (sched_regs_event_valid),
      .sched_regs_event             (sched_regs_event),
      .intake_sched_nonempty        (intake_sched_nonempty),
      .sched_intake_peek_valid      (sched_intake_peek_valid),
      .sched_intake_peek_queue      (sched_intake_peek_queue),
      .intake_sched_peek_ready      (intake_sched_peek_ready),
      .intake_sched_head_valid      (intake_sched_head_valid),
      .intake_sched_head            (intake_sched_head),
      .sched_intake_pop             (sched_intake_pop),
      .sched_retry_admit_valid      (sched_retry_admit_valid),
      .sched_retry_admit            (sched_retry_admit),
      .sched_retry_admit_abort      (sched_retry_admit_abort),
      .sched_retry_abort            (sched_retry_abort),
      .retry_sched_ready_valid      (retry_sched_ready_valid),
      .retry_sched_ready            (retry_sched_ready),
      .retry_sched_release_valid    (retry_sched_release_valid),
      .retry_sched_release_slot     (retry_sched_release_slot),
      .retry_sched_stop_valid       (retry_sched_stop_valid),
      .retry_sched_stop_slot        (retry_sched_stop_slot),
      .sched_retry_drop_valid       (sched_retry_drop_valid),
      .sched_retry_drop_slot        (sched_retry_drop_slot),
      .sched_engine_dispatch_valid  (sched_engine_dispatch_valid),
      .engine_sched_dispatch_ready  (engine_sched_dispatch_ready),
      .sched_engine_dispatch        (sched_engine_dispatch),
      .sched_engine_revoke_valid    (sched_engine_revoke_valid),
      .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
      .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
      .engine_sched_start_valid     (engine_sched_start_valid),
      .engine_sched_end_valid       (engine_sched_end_valid),
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .sched_bf_dispatch_valid      (sched_bf_dispatch_valid),
      .bf_sched_dispatch_ready      (bf_sched_dispatch_ready),
      .sched_bf_dispatch            (sched_bf_dispatch),
      .sched_bf_dispatch_stop       (sched_bf_dispatch_stop),
      .bf_sched_start_valid         (bf_sched_start_valid),
      .bf_sched_end_valid           (bf_sched_end_valid),
      .bf_sched_end_cycles          (bf_sched_end_cycles),
      .bf_sched_end_jid             (bf_sched_end_jid)
  );

  // ===========================================================================
  // Retry sequencer
  // ===========================================================================

  lsh_retry #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_retry (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .regs_all_tbl_wr_valid       (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr             (regs_all_tbl_wr),
      .regs_retry_watchdog         (regs_retry_watchdog),
      .regs_retry_rebuild_watchdog (regs_retry_rebuild_watchdog),
      .regs_retry_commit           (regs_retry_commit),
      .retry_regs_bank_use         (retry_regs_bank_use),
      .retry_regs_event_valid      (retry_regs_event_valid),
      .retry_regs_event            (retry_regs_event),
      .sched_retry_admit_valid     (sched_retry_admit_valid),
      .sched_retry_admit           (sched_retry_admit),
      .sched_retry_admit_abort     (sched_retry_admit_abort),
      .sched_retry_abort           (sched_retry_abort),
      .retry_sched_ready_valid     (retry_sched_ready_valid),
      .retry_sched_ready           (retry_sched_ready),
      .retry_sched_release_valid   (retry_sched_release_valid),
      .retry_sched_release_slot    (retry_sched_release_slot),
      .retry_sched_stop_valid      (retry_sched_stop_valid),
      .retry_sched_stop_slot       (retry_sched_stop_slot),
      .sched_retry_drop_valid      (sched_retry_drop_valid),
      .sched_retry_drop_slot       (sched_retry_drop_slot),
      .m_axis_rcmd_tdata           (m_axis_rcmd_tdata),
      .m_axis_rcmd_tid             (m_axis_rcmd_tid),
      .m_axis_rcmd_tvalid          (m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready          (m_axis_rcmd_tready),
      .retry_assembler_expect_valid(retry_assembler_expect_valid),
      .retry_assembler_expect      (retry_assembler_expect),
      .assembler_retry_pkt_valid   (assembler_retry_pkt_valid),
      .assembler_retry_pkt         (assembler_retry_pkt),
      .assembler_retry_done_valid  (assembler_retry_done_valid),
      .assembler_retry_done        (assembler_retry_done),
      .engine_retry_result_valid   (engine_retry_result_valid),
      .retry_engine_result_ready   (retry_engine_result_ready),
      .engine_retry_result         (engine_retry_result),
      .retry_engine_stop_valid     (retry_engine_stop_valid),
      .retry_engine_stop_jid       (retry_engine_stop_jid),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot),
      .bf_retry_result_valid       (bf_retry_result_valid),
      .retry_bf_result_ready       (retry_bf_result_ready),
      .bf_retry_result             (bf_retry_result),
      .retry_output_rb_valid       (retry_output_rb_valid),
      .retry_output_rb             (retry_output_rb),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun)
  );

  // ===========================================================================
  // Soft-read assembler and codeword buffer
  // ===========================================================================

  lsh_assembler u_assembler (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .s_axis_sense_tdata          (s_axis_sense_tdata),
      .s_axis_sense_tid            (s_axis_sense_tid),
      .s_axis_sense_tuser          (s_axis_sense_tuser),
      .s_axis_sense_tlast          (s_axis_sense_tlast),
      .s_axis_sense_tvalid         (s_axis_sense_tvalid),
      .s_axis_sense_tready         (s_axis_sense_tready),
      .regs_all_disabled           (regs_all_disabled),
      .retry_assembler_expect_valid(retry_assembler_expect_valid),
      .retry_assembler_expect      (retry_assembler_expect),
      .assembler_retry_pkt_valid   (assembler_retry_pkt_valid),
      .assembler_retry_pkt         (assembler_retry_pkt),
      .assembler_retry_done_valid  (assembler_retry_done_valid),
      .assembler_retry_done        (assembler_retry_done),
      .assembler_cwbuf_req_valid   (assembler_cwbuf_req_valid),
      .cwbuf_assembler_req_ready   (cwbuf_assembler_req_ready),
      .assembler_cwbuf_req         (assembler_cwbuf_req),
      .assembler_cwbuf_wr_valid    (assembler_cwbuf_wr_valid),
      .assembler_cwbuf_wr          (assembler_cwbuf_wr),
      .assembler_cwbuf_wr_poison   (assembler_cwbuf_wr_poison),
      .cwbuf_assembler_rsp_valid   (cwbuf_assembler_rsp_valid),
      .cwbuf_assembler_rsp         (cwbuf_assembler_rsp),
      .assembler_regs_event_valid  (assembler_regs_event_valid),
      .assembler_regs_event        (assembler_regs_event)
  );

  lsh_cwbuf #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_cwbuf (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .assembler_cwbuf_req_valid(assembler_cwbuf_req_valid),
      .cwbuf_assembler_req_ready(cwbuf_assembler_req_ready),
      .assembler_cwbuf_req      (assembler_cwbuf_req),
      .assembler_cwbuf_wr_valid (assembler_cwbuf_wr_valid),
      .assembler_cwbuf_wr       (assembler_cwbuf_wr),
      .assembler_cwbuf_wr_poison(assembler_cwbuf_wr_poison),
      .cwbuf_assembler_rsp_valid(cwbuf_assembler_rsp_valid),
      .cwbuf_assembler_rsp      (cwbuf_assembler_rsp),
      .engine_cwbuf_req_valid   (engine_cwbuf_req_valid),
      .cwbuf_engine_req_ready   (cwbuf_engine_req_ready),
      .engine_cwbuf_req         (engine_cwbuf_req),
      .cwbuf_engine_rsp_valid   (cwbuf_engine_rsp_valid),
      .cwbuf_engine_rsp         (cwbuf_engine_rsp),
      .bf_cwbuf_req_valid       (bf_cwbuf_req_valid),
      .cwbuf_bf_req_ready       (cwbuf_bf_req_ready),
      .bf_cwbuf_req             (bf_cwbuf_req),
      .cwbuf_bf_rsp_valid       (cwbuf_bf_rsp_valid),
      .cwbuf_bf_rsp             (cwbuf_bf_rsp),
      .cwbuf_regs_event_valid   (cwbuf_regs_event_valid),
      .cwbuf_regs_event         (cwbuf_regs_event)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    lsh_engine #(
        .ENGINE_ID(engine),
        .LANES    (LANES)
    ) u_engine (
        .clk                          (clk),
        .rst_n                        (rst_n_sync),
        .regs_all_tbl_wr_valid        (regs_all_tbl_wr_valid),
        .regs_all_tbl_wr              (regs_all_tbl_wr),
        .sched_engine_dispatch_valid  (sched_engine_dispatch_valid[engine]),
        .engine_sched_dispatch_ready  (engine_sched_dispatch_ready[engine]),
        .sched_engine_dispatch        (sched_engine_dispatch[engine]),
        .sched_engine_revoke_valid    (sched_engine_revoke_valid[engine]),
        .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid[engine]),
        .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit[engine]),
        .engine_sched_start_valid     (engine_sched_start_valid[engine]),
        .engine_sched_end_valid       (engine_sched_end_valid[engine]),
        .engine_sched_end_cycles      (engine_sched_end_cycles[engine]),
        .retry_engine_stop_valid      (retry_engine_stop_valid),
        .retry_engine_stop_jid        (retry_engine_stop_jid),
        .engine_cwbuf_req_valid       (engine_cwbuf_req_valid[engine]),
        .cwbuf_engine_req_ready       (cwbuf_engine_req_ready[engine]),
        .engine_cwbuf_req             (engine_cwbuf_req[engine]),
        .cwbuf_engine_rsp_valid       (cwbuf_engine_rsp_valid[engine]),
        .cwbuf_engine_rsp             (cwbuf_engine_rsp[engine]),
        .engine_retry_result_valid    (engine_retry_result_valid[engine]),
        .retry_engine_result_ready    (retry_engine_result_ready[engine]),
        .engine_retry_result          (engine_retry_result[engine]),
        .engine_output_unload_valid   (engine_output_unload_valid[engine]),
        .output_engine_unload_ready   (output_engine_unload_ready[engine]),
        .engine_output_unload_data    (engine_output_unload_data[engine]),
        .engine_output_unload_last    (engine_output_unload_last[engine]),
        .engine_output_unload_hdr     (engine_output_unload_hdr[engine]),
        .engine_output_unload_discard (engine_output_unload_discard[engine]),
        .engine_regs_event_valid      (engine_regs_event_valid[engine]),
        .engine_regs_event            (engine_regs_event[engine])
    );
  end

  // ===========================================================================
  // First-pass engine
  // ===========================================================================

  lsh_bf u_bf (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .regs_all_tbl_wr_valid   (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr         (regs_all_tbl_wr),
      .regs_all_enable         (regs_all_enable),
      .bf_regs_fp_unusable     (bf_regs_fp_unusable),
      .sched_bf_dispatch_valid (sched_bf_dispatch_valid),
      .bf_sched_dispatch_ready (bf_sched_dispatch_ready),
      .sched_bf_dispatch       (sched_bf_dispatch),
      .sched_bf_dispatch_stop  (sched_bf_dispatch_stop),
      .bf_sched_start_valid    (bf_sched_start_valid),
      .bf_sched_end_valid      (bf_sched_end_valid),
      .bf_sched_end_cycles     (bf_sched_end_cycles),
      .bf_sched_end_jid        (bf_sched_end_jid),
      .retry_engine_stop_valid (retry_engine_stop_valid),
      .retry_engine_stop_jid   (retry_engine_stop_jid),
      .bf_cwbuf_req_valid      (bf_cwbuf_req_valid),
      .cwbuf_bf_req_ready      (cwbuf_bf_req_ready),
      .bf_cwbuf_req            (bf_cwbuf_req),
      .cwbuf_bf_rsp_valid      (cwbuf_bf_rsp_valid),
      .cwbuf_bf_rsp            (cwbuf_bf_rsp),
      .bf_retry_result_valid   (bf_retry_result_valid),
      .retry_bf_result_ready   (retry_bf_result_ready),
      .bf_retry_result         (bf_retry_result),
      .bf_output_unload_valid  (bf_output_unload_valid),
      .output_bf_unload_ready  (output_bf_unload_ready),
      .bf_output_unload_data   (bf_output_unload_data),
      .bf_output_unload_last   (bf_output_unload_last),
      .bf_output_unload_hdr    (bf_output_unload_hdr),
      .bf_output_unload_discard(bf_output_unload_discard),
      .bf_regs_event_valid     (bf_regs_event_valid),
      .bf_regs_event           (bf_regs_event)
  );

  // ===========================================================================
  // Output
  // ===========================================================================

  lsh_output u_output (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .engine_output_unload_valid (engine_output_unload_valid),
      .output_engine_unload_ready (output_engine_unload_ready),
      .engine_output_unload_data  (engine_output_unload_data),
      .engine_output_unload_last  (engine_output_unload_last),
      .engine_output_unload_hdr   (engine_output_unload_hdr),
      .engine_output_unload_discard(engine_output_unload_discard),
      .bf_output_unload_valid     (bf_output_unload_valid),
      .output_bf_unload_ready     (output_bf_unload_ready),
      .bf_output_unload_data      (bf_output_unload_data),
      .bf_output_unload_last      (bf_output_unload_last),
      .bf_output_unload_hdr       (bf_output_unload_hdr),
      .bf_output_unload_discard   (bf_output_unload_discard),
      .output_retry_verdict_valid (output_retry_verdict_valid),
      .output_retry_verdict       (output_retry_verdict),
      .retry_output_end_valid     (retry_output_end_valid),
      .retry_output_end_ready     (retry_output_end_ready),
      .retry_output_end           (retry_output_end),
      .output_retry_end_done_valid(output_retry_end_done_valid),
      .output_retry_end_done_slot (output_retry_end_done_slot),
      .retry_output_rb_valid      (retry_output_rb_valid),
      .output_retry_rb_ready      (output_retry_rb_ready),
      .retry_output_rb            (retry_output_rb),
      .output_retry_rb_fault_valid(output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun(output_retry_rb_fault_begun),
      .intake_output_reject_valid (intake_output_reject_valid),
      .intake_output_reject_ready (intake_output_reject_ready),
      .intake_output_reject       (intake_output_reject),
      .intake_output_ring_addr    (intake_output_ring_addr),
      .intake_output_ring_phase   (intake_output_ring_phase),
      .intake_output_ring_space   (intake_output_ring_space),
      .output_intake_ring_advance (output_intake_ring_advance),
      .output_regs_busy           (output_regs_busy),
      .output_regs_count_valid    (output_regs_count_valid),
      .output_regs_count          (output_regs_count),
      .output_regs_event_valid    (output_regs_event_valid),
      .output_regs_event          (output_regs_event),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awcache              (m_axi_awcache),
      .m_axi_awprot               (m_axi_awprot),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready)
  );

endmodule

// =============================================================================
// lsh_output.sv : output unit, staging, CRC, DMA and records
// =============================================================================

module lsh_output
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // engine unloads
    input  logic                           engine_output_unload_valid  [NUM_ENGINES],
    output logic                           output_engine_unload_ready  [NUM_ENGINES],
    input  logic            [  DATA_W-1:0] engine_output_unload_data   [NUM_ENGINES],
    input  logic                           engine_output_unload_last   [NUM_ENGINES],
    input  lsh_unload_hdr_t                engine_output_unload_hdr    [NUM_ENGINES],
    input  logic                           engine_output_unload_discard[NUM_ENGINES],
    // first-pass engine unload
    input  logic                           bf_output_unload_valid,
    output logic                           output_bf_unload_ready,
    input  logic            [  DATA_W-1:0] bf_output_unload_data,
    input  logic                           bf_output_unload_last,
    input  lsh_unload_hdr_t                bf_output_unload_hdr,
    input  logic                           bf_output_unload_discard,
    // retry sequencer
    output logic                           output_retry_verdict_valid,
    output lsh_verdict_t                   output_retry_verdict,
    input  logic                           retry_output_end_valid,
    output logic                           retry_output_end_ready,
    input  lsh_job_end_t                   retry_output_end,
    output logic                           output_retry_end_done_valid,
    output logic            [  SLOT_W-1:0] output_retry_end_done_slot,
    // intake
    input  logic                           intake_output_reject_valid,
    output logic                           intake_output_reject_ready,
    input  lsh_reject_t                    intake_output_reject,
    input  logic            [  ADDR_W-1:0] intake_output_ring_addr,
    input  logic                           intake_output_ring_phase,
    input  logic                           intake_output_ring_space,
    output logic                           output_intake_ring_advance,
    // registers
    output logic                           output_regs_busy,
    output logic                           output_regs_count_valid,
    output lsh_count_t                     output_regs_count,
    output logic                           output_regs_event_valid,
    output lsh_event_t                     output_regs_event,
    // AXI4 write master
    output logic            [AXI_ID_W-1:0] m_axi_awid,
    output logic            [  ADDR_W-1:0] m_axi_awaddr,
    output logic            [         7:0] m_axi_awlen,
    output logic            [         2:0] m_axi_awsize,
    output logic            [         1:0] m_axi_awburst,
    output logic            [         3:0] m_axi_awcache,
    output logic            [         2:0] m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic            [  DATA_W-1:0] m_axi_wdata,
    output logic            [  STRB_W-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic            [AXI_ID_W-1:0] m_axi_bid,
    input  logic            [         1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready
);

  // ===========================================================================
  // Unload sources
  // ===========================================================================

  logic                         source_output_unload_valid  [NUM_SOURCES];
  logic                         output_source_unload_ready  [NUM_SOURCES];
  logic            [DATA_W-1:0] source_output_unload_data   [NUM_SOURCES];
  logic                         source_output_unload_last   [NUM_SOURCES];
  lsh_unload_hdr_t              source_output_unload_hdr    [NUM_SOURCES];
  logic                         source_output_unload_discard[NUM_SOURCES];

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      source_output_unload_valid[e]   = engine_output_unload_valid[e];
      source_output_unload_data[e]    = engine_output_unload_data[e];
      source_output_unload_last[e]    = engine_output_unload_last[e];
      source_output_unload_hdr[e]     = engine_output_unload_hdr[e];
      source_output_unload_discard[e] = engine_output_unload_discard[e];
      output_engine_unload_ready[e]   = output_source_unload_ready[e];
    end
    source_output_unload_valid[SOURCE_FIRST]   = bf_output_unload_valid;
    source_output_unload_data[SOURCE_FIRST]    = bf_output_unload_data;
    source_output_unload_last[SOURCE_FIRST]    = bf_output_unload_last;
    source_output_unload_hdr[SOURCE_FIRST]     = bf_output_unload_hdr;
    source_output_unload_discard[SOURCE_FIRST] = bf_output_unload_discard;
    output_bf_unload_ready                     = output_source_unload_ready[SOURCE_FIRST];
  end

  // ===========================================================================
  // Staging per source
  // ===========================================================================

  logic                            stage_output_start_valid    [NUM_SOURCES];
  logic         [      SLOT_W-1:0] stage_output_start_slot     [NUM_SOURCES];
  logic                            stage_output_job_valid      [NUM_SOURCES];
  lsh_out_job_t                    stage_output_job            [NUM_SOURCES];
  logic                            stage_output_job_crc_ok     [NUM_SOURCES];
  logic                            output_stage_job_take       [NUM_SOURCES];
  logic                            writer_stage_read_en        [NUM_SOURCES];
  logic         [STAGE_ADDR_W-1:0] writer_stage_read_addr;
  logic         [      DATA_W-1:0] stage_writer_read_data      [NUM_SOURCES];
  logic                            writer_stage_release_valid  [NUM_SOURCES];
  logic         [ STAGE_BUF_W-1:0] writer_stage_release_buffer;
  logic                            stage_output_fsm_illegal    [NUM_SOURCES];
  logic         [      SLOT_W-1:0] stage_output_fsm_slot       [NUM_SOURCES];

  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_stage
    lsh_output_stage #(
        .SOURCE(SOURCE_W'(e))
    ) u_stage (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .source_output_unload_valid  (source_output_unload_valid[e]),
        .output_source_unload_ready  (output_source_unload_ready[e]),
        .source_output_unload_data   (source_output_unload_data[e]),
        .source_output_unload_last   (source_output_unload_last[e]),
        .source_output_unload_hdr    (source_output_unload_hdr[e]),
        .source_output_unload_discard(source_output_unload_discard[e]),
        .stage_output_start_valid    (stage_output_start_valid[e]),
        .stage_output_start_slot     (stage_output_start_slot[e]),
        .stage_output_job_valid      (stage_output_job_valid[e]),
        .stage_output_job            (stage_output_job[e]),
        .stage_output_job_crc_ok     (stage_output_job_crc_ok[e]),
        .output_stage_job_take       (output_stage_job_take[e]),
        .writer_stage_read_en        (writer_stage_read_en[e]),
        .writer_stage_read_addr      (writer_stage_read_addr),
        .stage_writer_read_data      (stage_writer_read_data[e]),
        .writer_stage_release_valid  (writer_stage_release_valid[e]),
        .writer_stage_release_buffer (writer_stage_release_buffer),
        .stage_output_fsm_illegal    (stage_output_fsm_illegal[e]),
        .stage_output_fsm_slot       (stage_output_fsm_slot[e])
    );
  end

  // ===========================================================================
  // Job selection
  // ===========================================================================

  logic         [SOURCE_W-1:0] priority_q;
  logic         [SOURCE_W-1:0] priority_next;
  logic         [SOURCE_W-1:0] select;
  logic                        select_valid;
  logic                        select_crc_ok;
  lsh_out_job_t                select_job;
  logic                        output_writer_job_valid;
  logic                        writer_output_job_ready;
  logic                        take_good;
  logic                        take_bad;
  logic                        writer_output_done_valid;
  lsh_jid_t                    writer_output_done_jid;
  logic                        writer_output_done_error;

  // Source round robin, searched from the source after the last one taken.
  // A source that has nothing staged is passed over, so with the first-pass
  // engine idle the engines alternate exactly as with two sources.
  function automatic logic [SOURCE_W-1:0] source_after(input logic [SOURCE_W-1:0] source,
                                                       input logic [SOURCE_W-1:0] step);
    logic [SOURCE_W:0] sum;
    sum = (SOURCE_W + 1)'(source) + (SOURCE_W + 1)'(step);
    if (sum >= (SOURCE_W + 1)'(NUM_SOURCES)) begin
      sum = sum - (SOURCE_W + 1)'(NUM_SOURCES);
    end
    return sum[SOURCE_W-1:0];
  endfunction

  always_comb begin
    logic [SOURCE_W-1:0] candidate;
    select = priority_q;
    for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
      candidate = source_after(priority_q, SOURCE_W'(i));
      for (int e = 0; e < NUM_SOURCES; e++) begin
        if ((candidate == SOURCE_W'(e)) && stage_output_job_valid[e]) begin
          select = candidate;
        end
      end
    end
  end

  always_comb begin
    select_valid  = 1'b0;
    select_crc_ok = 1'b0;
    select_job    = '0;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (select == SOURCE_W'(e)) begin
        select_valid  = stage_output_job_valid[e];
        select_crc_ok = stage_output_job_crc_ok[e];
        select_job    = stage_output_job[e];
      end
    end
  end

  // A CRC mismatch needs no write. Its verdict goes out at once unless the
  // writer reports a finished job in the same cycle.
  assign output_writer_job_valid = select_valid && select_crc_ok;
  assign take_good = output_writer_job_valid && writer_output_job_ready;
  assign take_bad = select_valid && !select_crc_ok && !writer_output_done_valid;

  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      output_stage_job_take[e] = (take_good || take_bad) && (select == SOURCE_W'(e));
    end
  end

  assign priority_next = source_after(select, SOURCE_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (take_good || take_bad) begin
      priority_q <= priority_next;
    end
  end

  // ===========================================================================
  // Verdicts and busy slots
  // ===========================================================================

  logic [NUM_SLOTS-1:0] slot_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_retry_verdict_valid <= 1'b0;
      output_retry_verdict       <= '0;
    end else begin
      output_retry_verdict_valid <= writer_output_done_valid || take_bad;
      if (writer_output_done_valid) begin
        output_retry_verdict.jid     <= writer_output_done_jid;
        output_retry_verdict.verdict <= writer_output_done_error ? VERDICT_DMA : VERDICT_OK;
      end else if (take_bad) begin
        output_retry_verdict.jid     <= select_job.jid;
        output_retry_verdict.verdict <= VERDICT_CRC;
      end
    end
  end

  // A slot is busy from its first unload beat to its verdict. Its record
  // waits meanwhile, so no record can overtake a data write of its job. A
  // discard keeps the slot busy, because the source sends the unload again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic start;
        logic finish;
        start  = 1'b0;
        finish = output_retry_verdict_valid && (output_retry_verdict.jid.slot == SLOT_W'(s));
        for (int e = 0; e < NUM_SOURCES; e++) begin
          start = start || (stage_output_start_valid[e] && (stage_output_start_slot[e] == SLOT_W'(s)));
        end
        if (start) begin
          slot_busy_q[s] <= 1'b1;
        end else if (finish) begin
          slot_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  logic                         record_writer_valid;
  logic                         writer_record_ready;
  lsh_out_record_t              record_writer_record;
  logic                         writer_record_done_valid;
  logic                         writer_record_done_error;
  logic                         record_output_ring_error;
  logic            [SLOT_W-1:0] record_output_ring_error_slot;
  logic                         record_output_fsm_illegal;
  logic            [SLOT_W-1:0] record_output_fsm_slot;

  lsh_output_records u_records (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .retry_output_end_valid       (retry_output_end_valid),
      .retry_output_end_ready       (retry_output_end_ready),
      .retry_output_end             (retry_output_end),
      .intake_output_reject_valid   (intake_output_reject_valid),
      .intake_output_reject_ready   (intake_output_reject_ready),
      .intake_output_reject         (intake_output_reject),
      .intake_output_ring_addr      (intake_output_ring_addr),
      .intake_output_ring_phase     (intake_output_ring_phase),
      .intake_output_ring_space     (intake_output_ring_space),
      .output_intake_ring_advance   (output_intake_ring_advance),
      .output_record_slot_busy      (slot_busy_q),
      .record_writer_valid          (record_writer_valid),
      .writer_record_ready          (writer_record_ready),
      .record_writer_record         (record_writer_record),
      .writer_record_done_valid     (writer_record_done_valid),
      .writer_record_done_error     (writer_record_done_error),
      .output_retry_end_done_valid  (output_retry_end_done_valid),
      .output_retry_end_done_slot   (output_retry_end_done_slot),
      .output_regs_busy             (output_regs_busy),
      .output_regs_count_valid      (output_regs_count_valid),
      .output_regs_count            (output_regs_count),
      .record_output_ring_error     (record_output_ring_error),
      .record_output_ring_error_slot(record_output_ring_error_slot),
      .record_output_fsm_illegal    (record_output_fsm_illegal),
      .record_output_fsm_slot       (record_output_fsm_slot)
  );

  // ===========================================================================
  // AXI writer
  // ===========================================================================

  logic              writer_output_fsm_illegal;
  logic [SLOT_W-1:0] writer_output_fsm_slot;

  lsh_axi_writer u_writer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .output_writer_job_valid    (output_writer_job_valid),
      .writer_output_job_ready    (writer_output_job_ready),
      .output_writer_job          (select_job),
      .record_writer_valid        (record_writer_valid),
      .writer_record_ready        (writer_record_ready),
      .record_writer_record       (record_writer_record),
      .writer_stage_read_en       (writer_stage_read_en),
      .writer_stage_read_addr     (writer_stage_read_addr),
      .stage_writer_read_data     (stage_writer_read_data),
      .writer_stage_release_valid (writer_stage_release_valid),
      .writer_stage_release_buffer(writer_stage_release_buffer),
      .writer_output_done_valid   (writer_output_done_valid),
      .writer_output_done_jid     (writer_output_done_jid),
      .writer_output_done_error   (writer_output_done_error),
      .writer_record_done_valid   (writer_record_done_valid),
      .writer_record_done_error   (writer_record_done_error),
      .writer_output_fsm_illegal  (writer_output_fsm_illegal),
      .writer_output_fsm_slot     (writer_output_fsm_slot),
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

  // ===========================================================================
  // Events
  // ===========================================================================

  // Events are rare, so each source keeps one pending entry and the lowest
  // pending source is sent first. A second event of a source that is still
  // pending replaces the first.
  localparam int EVENT_SOURCES = NUM_SOURCES + 4;
  localparam int EVENT_DMA = NUM_SOURCES;
  localparam int EVENT_RING = NUM_SOURCES + 1;
  localparam int EVENT_WRITER = NUM_SOURCES + 2;
  localparam int EVENT_RECORD = NUM_SOURCES + 3;

  logic       [EVENT_SOURCES-1:0] event_raise;
  logic       [       SLOT_W-1:0] event_slot       [EVENT_SOURCES];
  lsh_event_e                     event_code       [EVENT_SOURCES];
  logic       [EVENT_SOURCES-1:0] event_pending_q;
  logic       [       SLOT_W-1:0] event_slot_q     [EVENT_SOURCES];
  logic       [EVENT_SOURCES-1:0] event_send;
  logic       [       SLOT_W-1:0] event_out_slot_q;
  lsh_event_e                     event_out_code_q;

  // Every code is fixed by its source, so only the slot is held.
  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      event_raise[e] = stage_output_fsm_illegal[e];
      event_slot[e]  = stage_output_fsm_slot[e];
      event_code[e]  = EV_FSM_ILLEGAL;
    end
    event_raise[EVENT_DMA] = output_retry_verdict_valid && (output_retry_verdict.verdict == VERDICT_DMA);
    event_slot[EVENT_DMA] = output_retry_verdict.jid.slot;
    event_code[EVENT_DMA] = EV_DMA_ERROR;
    event_raise[EVENT_RING] = record_output_ring_error;
    event_slot[EVENT_RING] = record_output_ring_error_slot;
    event_code[EVENT_RING] = EV_RING_WRITE_ERR;
    event_raise[EVENT_WRITER] = writer_output_fsm_illegal;
    event_slot[EVENT_WRITER] = writer_output_fsm_slot;
    event_code[EVENT_WRITER] = EV_FSM_ILLEGAL;
    event_raise[EVENT_RECORD] = record_output_fsm_illegal;
    event_slot[EVENT_RECORD] = record_output_fsm_slot;
    event_code[EVENT_RECORD] = EV_FSM_ILLEGAL;
  end

  always_comb begin
    event_send = '0;
    for (int i = EVENT_SOURCES - 1; i >= 0; i--) begin
      if (event_pending_q[i]) begin
        event_send    = '0;
        event_send[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pending_q         <= '0;
      output_regs_event_valid <= 1'b0;
      event_out_slot_q        <= '0;
      event_out_code_q        <= EV_NONE;
    end else begin
      event_pending_q         <= (event_pending_q & ~event_send) | event_raise;
      output_regs_event_valid <= (event_send != '0);
      for (int i = 0; i < EVENT_SOURCES; i++) begin
        if (event_send[i]) begin
          event_out_slot_q <= event_slot_q[i];
          event_out_code_q <= event_code[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < EVENT_SOURCES; i++) begin
      if (event_raise[i]) begin
        event_slot_q[i] <= event_slot[i];
      end
    end
  end

  assign output_regs_event = '{
          unit: UNIT_OUTPUT,
          slot: event_out_slot_q,
          code: event_out_code_q
      };

endmodule

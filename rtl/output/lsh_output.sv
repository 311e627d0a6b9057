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
    input  logic                           retry_output_rb_valid,
    output logic                           output_retry_rb_ready,
    input  lsh_rb_cmd_t                    retry_output_rb,
    output logic                           output_retry_rb_fault_valid,
    output logic                           output_retry_rb_fault_begun,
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

  logic                            stage_output_start_valid     [NUM_SOURCES];
  logic         [      SLOT_W-1:0] stage_output_start_slot      [NUM_SOURCES];
  logic                            stage_output_job_valid       [NUM_SOURCES];
  lsh_out_job_t                    stage_output_job             [NUM_SOURCES];
  logic                            stage_output_job_crc_ok      [NUM_SOURCES];
  logic                            stage_output_job_member      [NUM_SOURCES];
  logic                            output_stage_job_take        [NUM_SOURCES];
  logic                            stage_output_draining        [NUM_SOURCES];
  logic                            writer_stage_read_en         [NUM_SOURCES];
  logic         [STAGE_ADDR_W-1:0] writer_stage_read_addr;
  logic         [      DATA_W-1:0] stage_writer_read_data       [NUM_SOURCES];
  logic                            writer_stage_release_valid   [NUM_SOURCES];
  logic         [ STAGE_BUF_W-1:0] writer_stage_release_buffer;
  logic                            stage_read_en                [NUM_SOURCES];
  logic         [STAGE_ADDR_W-1:0] stage_read_addr              [NUM_SOURCES];
  logic                            stage_release_valid          [NUM_SOURCES];
  logic         [ STAGE_BUF_W-1:0] stage_release_buffer         [NUM_SOURCES];
  logic                            stage_rebuild_member_filled  [NUM_SOURCES];
  logic                            stage_output_fsm_illegal     [NUM_SOURCES];
  logic         [      SLOT_W-1:0] stage_output_fsm_slot        [NUM_SOURCES];
  logic                            rebuild_stage_member_valid;
  lsh_jid_t                        rebuild_stage_member_jid;
  logic                            rebuild_stage_member_adjust;
  logic                            rebuild_stage_void_valid;
  lsh_jid_t                        rebuild_stage_void_jid;
  lsh_jid_t                        output_rebuild_unload_jid    [NUM_SOURCES];
  logic                            rebuild_stage_hold;
  logic         [    SOURCE_W-1:0] rebuild_stage_source;
  logic                            rebuild_stage_read_en;
  logic         [STAGE_ADDR_W-1:0] rebuild_stage_read_addr;
  logic                            rebuild_stage_release_valid;
  logic         [ STAGE_BUF_W-1:0] rebuild_stage_release_buffer;

  // The XOR pass takes over the staging read port of its source. The source
  // is kept from the writer meanwhile, so the two never read it together.
  // The pass releases its buffer as it lets the source go.
  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (rebuild_stage_hold && (rebuild_stage_source == SOURCE_W'(e))) begin
        stage_read_en[e]   = rebuild_stage_read_en;
        stage_read_addr[e] = rebuild_stage_read_addr;
      end else begin
        stage_read_en[e]   = writer_stage_read_en[e];
        stage_read_addr[e] = writer_stage_read_addr;
      end
      if (rebuild_stage_release_valid && (rebuild_stage_source == SOURCE_W'(e))) begin
        stage_release_valid[e]  = 1'b1;
        stage_release_buffer[e] = rebuild_stage_release_buffer;
      end else begin
        stage_release_valid[e]  = writer_stage_release_valid[e];
        stage_release_buffer[e] = writer_stage_release_buffer;
      end
    end
  end

  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_stage
    lsh_output_stage #(
        .SOURCE (SOURCE_W'(e)),
        .MEMBERS(e < NUM_ENGINES)
    ) u_stage (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .source_output_unload_valid  (source_output_unload_valid[e]),
        .output_source_unload_ready  (output_source_unload_ready[e]),
        .source_output_unload_data   (source_output_unload_data[e]),
        .source_output_unload_last   (source_output_unload_last[e]),
        .source_output_unload_hdr    (source_output_unload_hdr[e]),
        .source_output_unload_discard(source_output_unload_discard[e]),
        .rebuild_stage_member_valid  (rebuild_stage_member_valid),
        .rebuild_stage_member_jid    (rebuild_stage_member_jid),
        .rebuild_stage_member_adjust (rebuild_stage_member_adjust),
        .rebuild_stage_void_valid    (rebuild_stage_void_valid),
        .rebuild_stage_void_jid      (rebuild_stage_void_jid),
        .stage_rebuild_member_filled (stage_rebuild_member_filled[e]),
        .stage_output_start_valid    (stage_output_start_valid[e]),
        .stage_output_start_slot     (stage_output_start_slot[e]),
        .stage_output_job_valid      (stage_output_job_valid[e]),
        .stage_output_job            (stage_output_job[e]),
        .stage_output_job_crc_ok     (stage_output_job_crc_ok[e]),
        .stage_output_job_member     (stage_output_job_member[e]),
        .output_stage_job_take       (output_stage_job_take[e]),
        .stage_output_draining       (stage_output_draining[e]),
        .writer_stage_read_en        (stage_read_en[e]),
        .writer_stage_read_addr      (stage_read_addr[e]),
        .stage_writer_read_data      (stage_writer_read_data[e]),
        .writer_stage_release_valid  (stage_release_valid[e]),
        .writer_stage_release_buffer (stage_release_buffer[e]),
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
  logic                        select_open                 [NUM_SOURCES];
  logic                        select_valid;
  logic                        select_crc_ok;
  logic                        select_member;
  logic                        select_draining;
  lsh_out_job_t                select_job;
  logic                        output_writer_job_valid;
  lsh_out_job_t                output_writer_job;
  logic                        writer_output_job_ready;
  logic                        take_good;
  logic                        take_bad;
  logic                        take_member;
  logic                        rebuild_output_member_ready;
  logic                        rebuild_writer_job_valid;
  lsh_out_job_t                rebuild_writer_job;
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

  // A source whose staging the XOR pass reads is passed over
  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      select_open[e] = stage_output_job_valid[e] &&
          !(rebuild_stage_hold && (rebuild_stage_source == SOURCE_W'(e)));
    end
  end

  always_comb begin
    logic [SOURCE_W-1:0] candidate;
    select = priority_q;
    for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
      candidate = source_after(priority_q, SOURCE_W'(i));
      for (int e = 0; e < NUM_SOURCES; e++) begin
        if ((candidate == SOURCE_W'(e)) && select_open[e]) begin
          select = candidate;
        end
      end
    end
  end

  always_comb begin
    select_valid    = 1'b0;
    select_crc_ok   = 1'b0;
    select_member   = 1'b0;
    select_draining = 1'b0;
    select_job      = '0;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (select == SOURCE_W'(e)) begin
        select_valid    = select_open[e];
        select_crc_ok   = stage_output_job_crc_ok[e];
        select_member   = stage_output_job_member[e];
        select_draining = stage_output_draining[e];
        select_job      = stage_output_job[e];
      end
    end
  end

  // A CRC mismatch needs no write. Its verdict goes out at once unless the
  // writer reports a finished job in the same cycle. A member whose CRC
  // matches goes to the XOR pass once the writer has read the other buffer
  // of its source. The rebuilt write goes ahead of staged jobs.
  assign output_writer_job_valid = rebuild_writer_job_valid || (select_valid && select_crc_ok && !select_member);
  assign output_writer_job = rebuild_writer_job_valid ? rebuild_writer_job : select_job;
  assign take_good = select_valid && select_crc_ok && !select_member && writer_output_job_ready &&
      !rebuild_writer_job_valid;
  assign take_bad = select_valid && !select_crc_ok && !writer_output_done_valid;
  assign take_member = select_valid && select_crc_ok && select_member && !select_draining &&
      rebuild_output_member_ready;

  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      output_stage_job_take[e] = (take_good || take_bad || take_member) && (select == SOURCE_W'(e));
    end
  end

  assign priority_next = source_after(select, SOURCE_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (take_good || take_bad || take_member) begin
      priority_q <= priority_next;
    end
  end

  // ===========================================================================
  // Rebuild accumulator
  // ===========================================================================

  logic                        writer_accum_read_en;
  logic         [  DATA_W-1:0] accum_writer_read_data;
  logic                        accum_writer_read_error;
  logic                        rebuild_writer_abort;
  logic                        writer_accum_done_valid;
  logic                        writer_accum_done_error;
  logic                        writer_accum_done_parity;
  logic                        rebuild_output_verdict_valid;
  lsh_verdict_t                rebuild_output_verdict;
  logic                        output_rebuild_verdict_take;
  logic                        rebuild_output_busy_valid;
  logic         [  SLOT_W-1:0] rebuild_output_busy_slot;
  logic                        rebuild_output_abandon_valid;
  logic         [  SLOT_W-1:0] rebuild_output_abandon_slot;
  logic                        rebuild_output_parity_valid;
  logic         [  SLOT_W-1:0] rebuild_output_parity_slot;
  logic                        rebuild_output_fsm_illegal;
  logic         [  SLOT_W-1:0] rebuild_output_fsm_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic         [COLUMN_W-1:0] rebuild_stage_read_column;
  logic                        rebuild_output_owner_fault;
  logic                        rebuild_output_accum_write;
  logic                        rebuild_output_xor_done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      output_rebuild_unload_jid[e] = source_output_unload_hdr[e].jid;
    end
  end

  lsh_output_rebuild u_rebuild (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .retry_output_rb_valid       (retry_output_rb_valid),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .retry_output_rb             (retry_output_rb),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun),
      .rebuild_stage_member_valid  (rebuild_stage_member_valid),
      .rebuild_stage_member_jid    (rebuild_stage_member_jid),
      .rebuild_stage_member_adjust (rebuild_stage_member_adjust),
      .rebuild_stage_void_valid    (rebuild_stage_void_valid),
      .rebuild_stage_void_jid      (rebuild_stage_void_jid),
      .stage_rebuild_member_filled (stage_rebuild_member_filled),
      .stage_rebuild_start_valid   (stage_output_start_valid),
      .output_rebuild_unload_jid   (output_rebuild_unload_jid),
      .rebuild_output_member_ready (rebuild_output_member_ready),
      .output_rebuild_member_take  (take_member),
      .output_rebuild_member_jid   (select_job.jid),
      .output_rebuild_member_source(select_job.source),
      .output_rebuild_member_buffer(select_job.buffer),
      .rebuild_stage_hold          (rebuild_stage_hold),
      .rebuild_stage_source        (rebuild_stage_source),
      .rebuild_stage_read_en       (rebuild_stage_read_en),
      .rebuild_stage_read_addr     (rebuild_stage_read_addr),
      .rebuild_stage_read_column   (rebuild_stage_read_column),
      .stage_rebuild_read_data     (stage_writer_read_data),
      .rebuild_stage_release_valid (rebuild_stage_release_valid),
      .rebuild_stage_release_buffer(rebuild_stage_release_buffer),
      .rebuild_writer_job_valid    (rebuild_writer_job_valid),
      .rebuild_writer_job          (rebuild_writer_job),
      .writer_output_job_ready     (writer_output_job_ready),
      .writer_accum_read_en        (writer_accum_read_en),
      .writer_accum_read_addr      (writer_stage_read_addr[ACCUM_ADDR_W-1:0]),
      .accum_writer_read_data      (accum_writer_read_data),
      .accum_writer_read_error     (accum_writer_read_error),
      .rebuild_writer_abort        (rebuild_writer_abort),
      .writer_accum_done_valid     (writer_accum_done_valid),
      .writer_accum_done_error     (writer_accum_done_error),
      .writer_accum_done_parity    (writer_accum_done_parity),
      .rebuild_output_verdict_valid(rebuild_output_verdict_valid),
      .rebuild_output_verdict      (rebuild_output_verdict),
      .output_rebuild_verdict_take (output_rebuild_verdict_take),
      .rebuild_output_busy_valid   (rebuild_output_busy_valid),
      .rebuild_output_busy_slot    (rebuild_output_busy_slot),
      .rebuild_output_abandon_valid(rebuild_output_abandon_valid),
      .rebuild_output_abandon_slot (rebuild_output_abandon_slot),
      .rebuild_output_parity_valid (rebuild_output_parity_valid),
      .rebuild_output_parity_slot  (rebuild_output_parity_slot),
      .rebuild_output_fsm_illegal  (rebuild_output_fsm_illegal),
      .rebuild_output_fsm_slot     (rebuild_output_fsm_slot),
      .rebuild_output_owner_fault  (rebuild_output_owner_fault),
      .rebuild_output_accum_write  (rebuild_output_accum_write),
      .rebuild_output_xor_done     (rebuild_output_xor_done)
  );

  // ===========================================================================
  // Verdicts and busy slots
  // ===========================================================================

  logic [NUM_SLOTS-1:0] slot_busy_q;
  logic [NUM_SLOTS-1:0] record_slot_busy;

  // Rebuild verdicts wait for a cycle with no other verdict
  assign output_rebuild_verdict_take = rebuild_output_verdict_valid && !writer_output_done_valid && !take_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_retry_verdict_valid <= 1'b0;
      output_retry_verdict       <= '0;
    end else begin
      output_retry_verdict_valid <= writer_output_done_valid || take_bad || output_rebuild_verdict_take;
      if (writer_output_done_valid) begin
        output_retry_verdict.jid     <= writer_output_done_jid;
        output_retry_verdict.verdict <= writer_output_done_error ? VERDICT_DMA : VERDICT_OK;
        output_retry_verdict.begun   <= 1'b0;
      end else if (take_bad) begin
        output_retry_verdict.jid     <= select_job.jid;
        output_retry_verdict.verdict <= VERDICT_CRC;
        output_retry_verdict.begun   <= 1'b0;
      end else if (output_rebuild_verdict_take) begin
        output_retry_verdict <= rebuild_output_verdict;
      end
    end
  end

  // A slot is busy from its first unload beat to its verdict. Its record
  // waits meanwhile, so no record can overtake a data write of its job. A
  // discard keeps the slot busy, because the source sends the unload again.
  // A member unload dropped by a rebuild fault gets no verdict and frees its
  // slot at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic start;
        logic finish;
        start = 1'b0;
        finish = (output_retry_verdict_valid && (output_retry_verdict.jid.slot == SLOT_W'(s))) ||
            (rebuild_output_abandon_valid && (rebuild_output_abandon_slot == SLOT_W'(s)));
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

  // The owner's record also waits for every response of its rebuilt write
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      record_slot_busy[s] = slot_busy_q[s] ||
          (rebuild_output_busy_valid && (rebuild_output_busy_slot == SLOT_W'(s)));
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
      .output_record_slot_busy      (record_slot_busy),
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
      .output_writer_job          (output_writer_job),
      .record_writer_valid        (record_writer_valid),
      .writer_record_ready        (writer_record_ready),
      .record_writer_record       (record_writer_record),
      .writer_stage_read_en       (writer_stage_read_en),
      .writer_stage_read_addr     (writer_stage_read_addr),
      .stage_writer_read_data     (stage_writer_read_data),
      .writer_stage_release_valid (writer_stage_release_valid),
      .writer_stage_release_buffer(writer_stage_release_buffer),
      .writer_accum_read_en       (writer_accum_read_en),
      .accum_writer_read_data     (accum_writer_read_data),
      .accum_writer_read_error    (accum_writer_read_error),
      .rebuild_writer_abort       (rebuild_writer_abort),
      .writer_output_done_valid   (writer_output_done_valid),
      .writer_output_done_jid     (writer_output_done_jid),
      .writer_output_done_error   (writer_output_done_error),
      .writer_accum_done_valid    (writer_accum_done_valid),
      .writer_accum_done_error    (writer_accum_done_error),
      .writer_accum_done_parity   (writer_accum_done_parity),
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
  localparam int EVENT_SOURCES = NUM_SOURCES + 6;
  localparam int EVENT_DMA = NUM_SOURCES;
  localparam int EVENT_RING = NUM_SOURCES + 1;
  localparam int EVENT_WRITER = NUM_SOURCES + 2;
  localparam int EVENT_RECORD = NUM_SOURCES + 3;
  localparam int EVENT_REBUILD = NUM_SOURCES + 4;
  localparam int EVENT_PARITY = NUM_SOURCES + 5;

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
    event_raise[EVENT_REBUILD] = rebuild_output_fsm_illegal;
    event_slot[EVENT_REBUILD] = rebuild_output_fsm_slot;
    event_code[EVENT_REBUILD] = EV_FSM_ILLEGAL;
    event_raise[EVENT_PARITY] = rebuild_output_parity_valid;
    event_slot[EVENT_PARITY] = rebuild_output_parity_slot;
    event_code[EVENT_PARITY] = EV_BUF_PARITY;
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

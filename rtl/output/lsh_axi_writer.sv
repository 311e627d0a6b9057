// =============================================================================
// lsh_axi_writer.sv : AXI4 write master for staged data and records
// =============================================================================

module lsh_axi_writer
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Staged job
    input  logic                               output_writer_job_valid,
    output logic                               writer_output_job_ready,
    input  lsh_out_job_t                       output_writer_job,
    // completion record
    input  logic                               record_writer_valid,
    output logic                               writer_record_ready,
    input  lsh_out_record_t                    record_writer_record,
    // staging reads
    output logic                               writer_stage_read_en       [NUM_SOURCES],
    output logic            [STAGE_ADDR_W-1:0] writer_stage_read_addr,
    input  logic            [      DATA_W-1:0] stage_writer_read_data     [NUM_SOURCES],
    output logic                               writer_stage_release_valid [NUM_SOURCES],
    output logic            [ STAGE_BUF_W-1:0] writer_stage_release_buffer,
    // rebuild accumulator reads
    output logic                               writer_accum_read_en,
    input  logic            [      DATA_W-1:0] accum_writer_read_data,
    input  logic                               accum_writer_read_error,
    input  logic                               rebuild_writer_abort,
    // outcomes
    output logic                               writer_output_done_valid,
    output lsh_jid_t                           writer_output_done_jid,
    output logic                               writer_output_done_error,
    output logic                               writer_accum_done_valid,
    output logic                               writer_accum_done_error,
    output logic                               writer_accum_done_parity,
    output logic                               writer_record_done_valid,
    output logic                               writer_record_done_error,
    output logic                               writer_output_fsm_illegal,
    output logic            [      SLOT_W-1:0] writer_output_fsm_slot,
    // AXI4 write channels
    output logic            [    AXI_ID_W-1:0] m_axi_awid,
    output logic            [      ADDR_W-1:0] m_axi_awaddr,
    output logic            [   AXI_LEN_W-1:0] m_axi_awlen,
    output logic            [             2:0] m_axi_awsize,
    output logic            [             1:0] m_axi_awburst,
    output logic            [             3:0] m_axi_awcache,
    output logic            [             2:0] m_axi_awprot,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic            [      DATA_W-1:0] m_axi_wdata,
    output logic            [      STRB_W-1:0] m_axi_wstrb,
    output logic                               m_axi_wlast,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every ID is 0. The checker tests the response ID.
    input  logic            [    AXI_ID_W-1:0] m_axi_bid,
    input  logic            [             1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready
);

  typedef enum logic [1:0] {
    ISSUE_IDLE = 2'b01,
    ISSUE_DATA = 2'b10
  } issue_state_e;

  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Burst issue
  // ===========================================================================

  issue_state_e                       issue_state_q;
  logic                               issue_illegal;
  lsh_jid_t                           job_jid_q;
  logic           [     SOURCE_W-1:0] job_source_q;
  logic           [  STAGE_BUF_W-1:0] job_buffer_q;
  logic           [       ADDR_W-1:0] job_addr_q;
  logic           [       BEAT_W-1:0] job_remaining_q;
  logic           [       BEAT_W-1:0] job_remaining_next;
  logic           [ STAGE_ADDR_W-1:0] job_stage_addr_q;
  logic           [       BEAT_W-1:0] page_room;
  logic           [       BEAT_W-1:0] burst_beats;
  logic           [    PAGE_BEAT_W:0] page_beat_next;
  logic           [       ADDR_W-1:0] job_addr_next;
  logic                               burst_job_last;
  logic           [OUTSTANDING_W-1:0] outstanding_q;
  logic                               job_accum_q;
  logic                               accum_poison_q;
  logic                               accum_cut;
  logic                               aw_free;
  logic                               aw_load;
  logic                               load_record;
  logic                               load_data;
  logic                               job_accept;
  logic                               aw_valid_q;
  logic           [       ADDR_W-1:0] aw_addr_q;
  lsh_out_burst_t                     aw_burst_q;
  lsh_out_burst_t                     aw_burst_next;
  logic           [       ADDR_W-1:0] aw_addr_next;
  logic                               aw_handshake;
  logic                               b_handshake;
  lsh_out_compl_t                     record_data_q;

  lsh_fsm_check #(
      .WIDTH($bits(issue_state_e))
  ) u_issue_check (
      .state  (issue_state_q),
      .illegal(issue_illegal)
  );

  assign writer_output_fsm_illegal = issue_illegal;
  assign writer_output_fsm_slot = job_jid_q.slot;

  // A burst is the least of MAX_BURST beats, the beats left and the beats to
  // the next 4 KiB page.
  assign page_room = BEAT_W'(PAGE_BEATS) - BEAT_W'(job_addr_q[PAGE_SHIFT-1:BEAT_SHIFT]);

  always_comb begin
    burst_beats = (job_remaining_q < BEAT_W'(MAX_BURST)) ? job_remaining_q : BEAT_W'(MAX_BURST);
    if (page_room < burst_beats) begin
      burst_beats = page_room;
    end
  end

  assign burst_job_last = (job_remaining_q == burst_beats);

  // A burst ends at or before the page end, so the upper address bits only
  // step when it lands exactly on the boundary.
  assign page_beat_next = {1'b0, job_addr_q[PAGE_SHIFT-1:BEAT_SHIFT]} + (PAGE_BEAT_W + 1)'(burst_beats);
  assign job_addr_next = {
    job_addr_q[ADDR_W-1:PAGE_SHIFT] + (ADDR_W - PAGE_SHIFT)'(page_beat_next[PAGE_BEAT_W]),
    page_beat_next[PAGE_BEAT_W-1:0],
    BEAT_SHIFT'(0)
  };

  // address slot and credit
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign aw_load = aw_free && (outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING));

  // Records go first at a job boundary. They wait on the ring, so a data job
  // never waits behind more than one record.
  assign load_record = (issue_state_q == ISSUE_IDLE) && record_writer_valid && aw_load;
  // A poisoned rebuild write issues no further burst
  assign accum_cut = job_accum_q && accum_poison_q && (issue_state_q == ISSUE_DATA);
  assign load_data = (issue_state_q == ISSUE_DATA) && aw_load && !accum_cut;
  assign writer_record_ready = load_record;
  assign writer_output_job_ready = alive_q && (issue_state_q == ISSUE_IDLE) && !record_writer_valid;
  assign job_accept = output_writer_job_valid && writer_output_job_ready;

  always_comb begin
    aw_burst_next = '0;
    aw_addr_next  = job_addr_q;
    if (load_record) begin
      aw_addr_next             = record_writer_record.addr;
      aw_burst_next.record     = 1'b1;
      aw_burst_next.job_last   = 1'b1;
      aw_burst_next.slot_valid = record_writer_record.slot_valid;
      aw_burst_next.jid.slot   = record_writer_record.slot;
    end else begin
      aw_burst_next.job_last   = burst_job_last;
      aw_burst_next.slot_valid = 1'b1;
      aw_burst_next.jid        = job_jid_q;
      aw_burst_next.source     = job_source_q;
      aw_burst_next.buffer     = job_buffer_q;
      aw_burst_next.stage_addr = job_stage_addr_q;
      aw_burst_next.len        = AXI_LEN_W'(burst_beats - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_state_q <= ISSUE_IDLE;
    end else if (issue_illegal) begin
      // The job in hand resumes from its next burst, which the counters hold.
      issue_state_q <= (job_remaining_next != '0) ? ISSUE_DATA : ISSUE_IDLE;
    end else begin
      unique case (issue_state_q)
        ISSUE_IDLE: begin
          if (job_accept) begin
            issue_state_q <= ISSUE_DATA;
          end
        end
        ISSUE_DATA: begin
          if (accum_cut || (load_data && burst_job_last)) begin
            issue_state_q <= ISSUE_IDLE;
          end
        end
        default: issue_state_q <= ISSUE_IDLE;
      endcase
    end
  end

  always_comb begin
    job_remaining_next = job_remaining_q;
    if (job_accept) begin
      job_remaining_next = BEAT_W'(DATA_BEATS);
    end else if (accum_cut) begin
      job_remaining_next = '0;
    end else if (load_data) begin
      job_remaining_next = job_remaining_q - burst_beats;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_remaining_q <= '0;
      job_accum_q     <= 1'b0;
    end else begin
      job_remaining_q <= job_remaining_next;
      if (job_accept) begin
        job_accum_q <= (output_writer_job.source == SOURCE_W'(SOURCE_ACCUM));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_jid_q        <= output_writer_job.jid;
      job_source_q     <= output_writer_job.source;
      job_buffer_q     <= output_writer_job.buffer;
      job_addr_q       <= output_writer_job.dest_addr;
      job_stage_addr_q <= (output_writer_job.buffer != '0) ? STAGE_ADDR_W'(DATA_BEATS) : '0;
    end else if (load_data) begin
      job_addr_q       <= job_addr_next;
      job_stage_addr_q <= job_stage_addr_q + STAGE_ADDR_W'(burst_beats);
    end
    if (load_record) begin
      record_data_q <= record_writer_record.data;
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  assign aw_handshake = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (load_record || load_data) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_record || load_data) begin
      aw_addr_q  <= aw_addr_next;
      aw_burst_q <= aw_burst_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((load_record || load_data) != b_handshake) begin
      outstanding_q <= b_handshake ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_burst_q.len;
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = AXI_PROT_DATA;
  assign m_axi_awvalid = aw_valid_q;

  // ===========================================================================
  // Data channel
  // ===========================================================================

  // Beats are read from staging ahead of the data channel into a short buffer,
  // so a burst never pauses once its first beat is valid.
  localparam int WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);

  logic                               wcmd_valid;
  logic                               wcmd_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  lsh_out_burst_t                     wcmd_head;
  logic           [OUTSTANDING_W-1:0] wcmd_count;
  logic                               wcmd_full;
  logic                               wbuf_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    AXI_LEN_W-1:0] wbeat_q;
  logic                               read_issue;
  logic                               read_burst_last;
  logic                               read_valid_s1;
  logic                               read_record_s1;
  logic                               read_last_s1;
  logic           [     SOURCE_W-1:0] read_source_s1;
  logic           [       DATA_W-1:0] read_data_s1;
  logic                               read_accum_s1;
  logic                               read_poison_s1;
  logic                               read_zero_s1;
  logic           [ WBUF_COUNT_W-1:0] wbuf_count;
  logic           [       DATA_W-1:0] wbuf_push_data;
  logic           [       DATA_W+1:0] wbuf_head;

  lsh_output_fifo #(
      .WIDTH  ($bits(lsh_out_burst_t)),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(OUTSTANDING_W)
  ) u_wcmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_handshake),
      .push_data (aw_burst_q),
      .pop_ready (wcmd_pop),
      .pop_valid (wcmd_valid),
      .pop_data  (wcmd_head),
      .count     (wcmd_count),
      .full      (wcmd_full)
  );

  assign read_issue = wcmd_valid &&
      ((WBUF_COUNT_W + 1)'(wbuf_count) + (WBUF_COUNT_W + 1)'(read_valid_s1) < (WBUF_COUNT_W + 1)'(WBUF_DEPTH));
  assign read_burst_last = (wbeat_q == wcmd_head.len);
  assign wcmd_pop = read_issue && read_burst_last;

  always_comb begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      writer_stage_read_en[e] = read_issue && !wcmd_head.record && (wcmd_head.source == SOURCE_W'(e));
    end
  end

  assign writer_accum_read_en = read_issue && !wcmd_head.record &&
      (wcmd_head.source == SOURCE_W'(SOURCE_ACCUM));

  assign writer_stage_read_addr = wcmd_head.stage_addr + STAGE_ADDR_W'(wbeat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_q <= '0;
    end else if (read_issue) begin
      wbeat_q <= read_burst_last ? '0 : wbeat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_accum_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue;
      read_accum_s1 <= writer_accum_read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_record_s1 <= wcmd_head.record;
      read_last_s1   <= read_burst_last;
      read_source_s1 <= wcmd_head.source;
    end
  end

  // The staging buffer is released once its last beat has been read. The read
  // data is already on its way, and the next fill writes a cycle later still.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_SOURCES; e++) begin
        writer_stage_release_valid[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < NUM_SOURCES; e++) begin
        writer_stage_release_valid[e] <= wcmd_pop && !wcmd_head.record && wcmd_head.job_last &&
            (wcmd_head.source == SOURCE_W'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wcmd_pop) begin
      writer_stage_release_buffer <= wcmd_head.buffer;
    end
  end

  // Staging read data of the burst's source
  always_comb begin
    read_data_s1 = accum_writer_read_data;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (read_source_s1 == SOURCE_W'(e)) begin
        read_data_s1 = stage_writer_read_data[e];
      end
    end
  end

  assign wbuf_push_data = read_record_s1 ? DATA_W'(compl_beat(record_data_q)) : read_data_s1;

  // From a parity error or an abort of the rebuild write on, its beats go out
  // with no strobe. Beats already queued for the data channel are written.
  assign read_poison_s1 = read_accum_s1 && accum_writer_read_error;
  assign read_zero_s1 = read_accum_s1 && (accum_poison_q || read_poison_s1 || rebuild_writer_abort);

  lsh_output_fifo #(
      .WIDTH  (DATA_W + 2),
      .DEPTH  (WBUF_DEPTH),
      .COUNT_W(WBUF_COUNT_W)
  ) u_wbuf_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_s1),
      .push_data ({read_zero_s1, read_last_s1, wbuf_push_data}),
      .pop_ready (m_axi_wready),
      .pop_valid (m_axi_wvalid),
      .pop_data  (wbuf_head),
      .count     (wbuf_count),
      .full      (wbuf_full)
  );

  assign m_axi_wdata = wbuf_head[DATA_W-1:0];
  assign m_axi_wlast = wbuf_head[DATA_W];
  assign m_axi_wstrb = wbuf_head[DATA_W+1] ? '0 : '1;

  // ===========================================================================
  // Response channel
  // ===========================================================================

  lsh_out_track_t                     track_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic                               track_valid;
  lsh_out_track_t                     track_head;
  logic           [OUTSTANDING_W-1:0] track_count;
  logic                               track_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               b_error;
  logic                               job_error_q;

  assign track_push = '{
          rebuild: !aw_burst_q.record && (aw_burst_q.source == SOURCE_W'(SOURCE_ACCUM)),
          record: aw_burst_q.record,
          job_last: aw_burst_q.job_last,
          slot_valid: aw_burst_q.slot_valid,
          jid: aw_burst_q.jid
      };

  lsh_output_fifo #(
      .WIDTH  ($bits(lsh_out_track_t)),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(OUTSTANDING_W)
  ) u_track_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_handshake),
      .push_data (track_push),
      .pop_ready (b_handshake),
      .pop_valid (track_valid),
      .pop_data  (track_head),
      .count     (track_count),
      .full      (track_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  // SLVERR and DECERR both set bit 1.
  assign b_handshake = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_error_q              <= 1'b0;
      writer_output_done_valid <= 1'b0;
      writer_output_done_error <= 1'b0;
      writer_output_done_jid   <= '0;
      writer_record_done_valid <= 1'b0;
      writer_record_done_error <= 1'b0;
    end else begin
      writer_output_done_valid <= b_handshake && !track_head.record && !track_head.rebuild &&
          track_head.job_last;
      writer_record_done_valid <= b_handshake && track_head.record;
      if (b_handshake && track_head.record) begin
        writer_record_done_error <= b_error;
      end
      if (b_handshake && !track_head.record && !track_head.rebuild) begin
        if (track_head.job_last) begin
          job_error_q              <= 1'b0;
          writer_output_done_error <= job_error_q || b_error;
          writer_output_done_jid   <= track_head.jid;
        end else begin
          job_error_q <= job_error_q || b_error;
        end
      end
    end
  end

  // ===========================================================================
  // Rebuild write
  // ===========================================================================

  // The rebuild write is done once it issues no more bursts and every burst
  // it issued has its response. A write cut short has no last burst, so the
  // bursts are counted rather than marked.
  logic                     accum_active_q;
  logic                     accum_issuing_next;
  logic                     accum_load;
  logic                     accum_response;
  logic [OUTSTANDING_W-1:0] accum_bursts_q;
  logic [OUTSTANDING_W-1:0] accum_bursts_next;
  logic                     accum_done;
  logic                     accum_error_q;
  logic                     accum_parity_q;

  assign accum_load = load_data && job_accum_q;
  assign accum_response = b_handshake && track_head.rebuild;
  assign accum_bursts_next = accum_bursts_q + OUTSTANDING_W'(accum_load) - OUTSTANDING_W'(accum_response);
  assign accum_issuing_next = job_accum_q && (job_remaining_next != '0);
  assign accum_done = accum_active_q && !accum_issuing_next && (accum_bursts_next == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_active_q           <= 1'b0;
      accum_bursts_q           <= '0;
      accum_poison_q           <= 1'b0;
      accum_error_q            <= 1'b0;
      accum_parity_q           <= 1'b0;
      writer_accum_done_valid  <= 1'b0;
      writer_accum_done_error  <= 1'b0;
      writer_accum_done_parity <= 1'b0;
    end else begin
      accum_bursts_q          <= accum_bursts_next;
      writer_accum_done_valid <= accum_done;
      if (accum_done) begin
        writer_accum_done_error  <= accum_error_q || (accum_response && b_error);
        writer_accum_done_parity <= accum_parity_q || (read_valid_s1 && read_poison_s1);
      end
      if (accum_done) begin
        accum_active_q <= 1'b0;
        accum_poison_q <= 1'b0;
        accum_error_q  <= 1'b0;
        accum_parity_q <= 1'b0;
      end else begin
        if (job_accept && (output_writer_job.source == SOURCE_W'(SOURCE_ACCUM))) begin
          accum_active_q <= 1'b1;
        end
        if (accum_active_q && ((read_valid_s1 && read_poison_s1) || rebuild_writer_abort)) begin
          accum_poison_q <= 1'b1;
        end
        if (accum_active_q && read_valid_s1 && read_poison_s1) begin
          accum_parity_q <= 1'b1;
        end
        if (accum_response && b_error) begin
          accum_error_q <= 1'b1;
        end
      end
    end
  end

endmodule

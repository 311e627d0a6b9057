// =============================================================================
// tb_lsh_output.sv : output unit testbench with source, DRAM and ring models
// =============================================================================

module tb_lsh_output;
  import lsh_pkg::*;
  import lsh_output_pkg::*;

  localparam int MAX_JOBS = 1200;
  localparam int RING_LOG2 = 3;
  localparam int RING_ENTRIES = 1 << RING_LOG2;
  localparam logic [ADDR_W-1:0] RING_BASE = 40'h00_7FFF_FF00;
  localparam logic [ADDR_W-1:0] DATA_BASE = 40'h12_0000_0000;
  localparam int JOB_SPAN = 16384;
  localparam int INFO_BYTES = DATA_BEATS * BEAT_BYTES;
  localparam int CRC_BYTES = CRC_W / 8;
  localparam int THROUGHPUT_PERIOD = 300;
  localparam int STAGE_UPSETS = 40;
  localparam int PHASE_TIMEOUT = 400000;
  localparam int WATCHDOG_CYCLES = 2000000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                           engine_output_unload_valid  [NUM_ENGINES];
  logic                           output_engine_unload_ready  [NUM_ENGINES];
  logic            [  DATA_W-1:0] engine_output_unload_data   [NUM_ENGINES];
  logic                           engine_output_unload_last   [NUM_ENGINES];
  lsh_unload_hdr_t                engine_output_unload_hdr    [NUM_ENGINES];
  logic                           engine_output_unload_discard[NUM_ENGINES];
  logic                           bf_output_unload_valid;
  logic                           output_bf_unload_ready;
  logic            [  DATA_W-1:0] bf_output_unload_data;
  logic                           bf_output_unload_last;
  lsh_unload_hdr_t                bf_output_unload_hdr;
  logic                           bf_output_unload_discard;
  logic                           output_retry_verdict_valid;
  lsh_verdict_t                   output_retry_verdict;
  logic                           retry_output_end_valid;
  logic                           retry_output_end_ready;
  lsh_job_end_t                   retry_output_end;
  logic                           output_retry_end_done_valid;
  logic            [  SLOT_W-1:0] output_retry_end_done_slot;
  logic                           output_retry_rb_ready;
  logic                           output_retry_rb_fault_valid;
  logic                           output_retry_rb_fault_begun;
  logic                           intake_output_reject_valid;
  logic                           intake_output_reject_ready;
  lsh_reject_t                    intake_output_reject;
  logic            [  ADDR_W-1:0] intake_output_ring_addr;
  logic                           intake_output_ring_phase;
  logic                           intake_output_ring_space;
  logic                           output_intake_ring_advance;
  logic                           output_regs_busy;
  logic                           output_regs_count_valid;
  lsh_count_t                     output_regs_count;
  logic                           output_regs_event_valid;
  lsh_event_t                     output_regs_event;
  logic            [AXI_ID_W-1:0] m_axi_awid;
  logic            [  ADDR_W-1:0] m_axi_awaddr;
  logic            [         7:0] m_axi_awlen;
  logic            [         2:0] m_axi_awsize;
  logic            [         1:0] m_axi_awburst;
  logic            [         3:0] m_axi_awcache;
  logic            [         2:0] m_axi_awprot;
  logic                           m_axi_awvalid;
  logic                           m_axi_awready;
  logic            [  DATA_W-1:0] m_axi_wdata;
  logic            [  STRB_W-1:0] m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_wvalid;
  logic                           m_axi_wready;
  logic            [AXI_ID_W-1:0] m_axi_bid;
  logic            [         1:0] m_axi_bresp;
  logic                           m_axi_bvalid;
  logic                           m_axi_bready;

  lsh_output u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .engine_output_unload_valid  (engine_output_unload_valid),
      .output_engine_unload_ready  (output_engine_unload_ready),
      .engine_output_unload_data   (engine_output_unload_data),
      .engine_output_unload_last   (engine_output_unload_last),
      .engine_output_unload_hdr    (engine_output_unload_hdr),
      .engine_output_unload_discard(engine_output_unload_discard),
      .bf_output_unload_valid      (bf_output_unload_valid),
      .output_bf_unload_ready      (output_bf_unload_ready),
      .bf_output_unload_data       (bf_output_unload_data),
      .bf_output_unload_last       (bf_output_unload_last),
      .bf_output_unload_hdr        (bf_output_unload_hdr),
      .bf_output_unload_discard    (bf_output_unload_discard),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot),
      .retry_output_rb_valid       (1'b0),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .retry_output_rb             ('0),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun),
      .intake_output_reject_valid  (intake_output_reject_valid),
      .intake_output_reject_ready  (intake_output_reject_ready),
      .intake_output_reject        (intake_output_reject),
      .intake_output_ring_addr     (intake_output_ring_addr),
      .intake_output_ring_phase    (intake_output_ring_phase),
      .intake_output_ring_space    (intake_output_ring_space),
      .output_intake_ring_advance  (output_intake_ring_advance),
      .output_regs_busy            (output_regs_busy),
      .output_regs_count_valid     (output_regs_count_valid),
      .output_regs_count           (output_regs_count),
      .output_regs_event_valid     (output_regs_event_valid),
      .output_regs_event           (output_regs_event),
      .m_axi_awid                  (m_axi_awid),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_awsize                (m_axi_awsize),
      .m_axi_awburst               (m_axi_awburst),
      .m_axi_awcache               (m_axi_awcache),
      .m_axi_awprot                (m_axi_awprot),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wstrb                 (m_axi_wstrb),
      .m_axi_wlast                 (m_axi_wlast),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_bid                   (m_axi_bid),
      .m_axi_bresp                 (m_axi_bresp),
      .m_axi_bvalid                (m_axi_bvalid),
      .m_axi_bready                (m_axi_bready)
  );

  // ===========================================================================
  // Failure, watchdog and knobs
  // ===========================================================================

  int cycle = 0;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    if (rst_n && output_retry_rb_fault_valid) fail("rebuild fault with no rebuild");
  end

  // Every model below drives at the falling edge with blocking assignments
  // and reads the unit's outputs there, which hold until the next rising edge.
  bit run_jobs = 0;
  bit flush = 0;
  int jobs_to_start = 0;
  int unload_gap_pct = 20;
  int unload_period = 0;
  int nodata_pct = 15;
  int early_end_pct = 20;
  int crc_bad_pct = 20;
  int aw_ready_pct = 70;
  int w_ready_pct = 80;
  int b_delay_max = 20;
  int b_error_pct = 3;
  int record_error_pct = 5;
  int reject_pct = 2;
  int end_delay_max = 6;
  int consume_delay_max = 10;
  int discard_pct = 0;
  bit source_on[NUM_SOURCES] = '{default: 1'b1};

  // ===========================================================================
  // Random streams
  // ===========================================================================

  // Every process that draws random numbers seeds its own generator from
  // +seed at its first run, because a seed set in the initial block does not
  // reach the other processes in every simulator.
  localparam int NUM_STREAMS = 8;
  localparam int STREAM_ENDS = 0;
  localparam int STREAM_RING = 1;
  localparam int STREAM_DRAM = 2;
  localparam int STREAM_UPSETS = 3;
  localparam int STREAM_ENGINE = 4;

  bit stream_seeded[NUM_STREAMS];

  task automatic seed_stream(input int stream);
    int unsigned seed;
    if (!stream_seeded[stream]) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      process::self().srandom(seed * NUM_STREAMS + stream);
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    bit                slot_valid;
    logic [SLOT_W-1:0] slot;
    lsh_compl_t        record;
  } expect_record_t;

  logic           [DATA_W-1:0] job_beat                 [ MAX_JOBS]                [DATA_BEATS];
  logic           [ADDR_W-1:0] job_dest                 [ MAX_JOBS];
  bit                          job_nodata               [ MAX_JOBS];
  bit                          job_crc_good             [ MAX_JOBS];
  bit                          job_early_end            [ MAX_JOBS];
  bit                          job_dma_error            [ MAX_JOBS];
  bit                          job_verdict              [ MAX_JOBS];
  bit                          job_done                 [ MAX_JOBS];
  int                          job_beats_seen           [ MAX_JOBS];
  bit                          slot_free                [NUM_SLOTS];
  int                          slot_job                 [NUM_SLOTS];
  int                          next_job = 0;
  int                          jobs_done = 0;
  int                          data_jobs = 0;
  int                          verdicts = 0;
  int                          verdict_dma = 0;
  int                          verdict_crc = 0;
  int                          owner                    [logic       [ADDR_W-1:0]];
  logic           [DATA_W-1:0] memory                   [logic       [ADDR_W-1:0]];
  expect_record_t              expect_records           [        $];
  bit                          record_error             [        $];
  int                          records_written = 0;
  int                          records_checked = 0;
  int                          records_counted = 0;
  int                          records_stalled = 0;
  int                          records_fp_failed = 0;
  int                          records_fp_decoded = 0;
  int                          ring_events_expected = 0;
  int                          ring_events = 0;
  int                          dma_events = 0;
  int                          fsm_events = 0;
  int                          state_upsets = 0;

  // waits at falling edges for a state, failing after a while
  localparam int STATE_WAIT = 200000;

  task automatic wait_record_state(input logic [3:0] state);
    int waited;
    waited = 0;
    @(negedge clk);
    while (4'(u_dut.u_records.state_q) != state && waited < STATE_WAIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited == STATE_WAIT) fail($sformatf("record state %b never seen", state));
  endtask

  task automatic wait_writer_state(input logic [1:0] state);
    int waited;
    waited = 0;
    @(negedge clk);
    while (2'(u_dut.u_writer.issue_state_q) != state && waited < STATE_WAIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited == STATE_WAIT) fail($sformatf("writer state %b never seen", state));
  endtask

  task automatic wait_buffer_state(input logic [4:0] state);
    int waited;
    waited = 0;
    @(negedge clk);
    while (5'(u_dut.g_stage[0].u_stage.buf_state_q[0]) != state && waited < STATE_WAIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited == STATE_WAIT) fail($sformatf("staging state %b never seen", state));
  endtask
  int unload_stalls = 0;
  int w_beats = 0;

  function automatic logic [31:0] ref_crc(input logic [7:0] bytes[], input int length);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc = crc ^ {24'h0, bytes[i]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic lsh_jid_t job_jid(input int k);
    lsh_jid_t jid;
    jid.slot  = SLOT_W'(k % NUM_SLOTS);
    jid.epoch = EPOCH_W'(k / NUM_SLOTS);
    return jid;
  endfunction

  // Payload with its CRC, corrupted by one flipped bit for a bad job. The
  // destination starts anywhere in a page so that bursts meet 4 KiB bounds.
  task automatic make_job(input int k);
    logic [7:0] info[];
    logic [31:0] crc;
    int flip;
    info = new[INFO_BYTES];
    foreach (info[i]) info[i] = 8'($urandom);
    crc = ref_crc(info, INFO_BYTES - CRC_BYTES);
    for (int i = 0; i < CRC_BYTES; i++) info[INFO_BYTES-CRC_BYTES+i] = crc[8*i+:8];
    job_crc_good[k] = (($urandom % 100) >= crc_bad_pct);
    if (!job_crc_good[k]) begin
      flip = $urandom % (INFO_BYTES * 8);
      info[flip/8][flip%8] = !info[flip/8][flip%8];
    end
    for (int c = 0; c < DATA_BEATS; c++) begin
      for (int b = 0; b < BEAT_BYTES; b++) job_beat[k][c][8*b+:8] = info[c*BEAT_BYTES+b];
    end
    case ($urandom % 4)
      0: job_dest[k] = DATA_BASE + ADDR_W'(k * JOB_SPAN);
      1: job_dest[k] = DATA_BASE + ADDR_W'(k * JOB_SPAN) + ADDR_W'(4096 - BEAT_BYTES);
      default:
      job_dest[k] = DATA_BASE + ADDR_W'(k * JOB_SPAN) + ADDR_W'(($urandom % 128) * BEAT_BYTES);
    endcase
    job_dma_error[k] = 1'b0;
    job_verdict[k] = 1'b0;
    job_done[k] = 1'b0;
    job_beats_seen[k] = 0;
    if (job_crc_good[k]) begin
      for (int c = 0; c < DATA_BEATS; c++) owner[job_dest[k]+ADDR_W'(c*BEAT_BYTES)] = k;
    end
  endtask

  // ===========================================================================
  // Retry model: job ends
  // ===========================================================================

  typedef struct {
    int          job;
    lsh_status_e status;
  } end_t;

  end_t end_queue[$];
  int end_delay = 0;
  bit end_fired = 0;

  function automatic lsh_job_end_t make_end(input end_t item);
    lsh_job_end_t value;
    int           stalls;
    stalls = ($urandom % 4 == 0) ? item.job % 17 : $urandom_range(0, item.job % 17);
    value.jid = job_jid(item.job);
    value.tag = TAG_W'(item.job * 7 + 3);
    value.queue = QUEUE_W'(item.job % NUM_QUEUES);
    value.status = item.status;
    value.iterations = ITER_W'(item.job % 33);
    value.stage = STAGE_W'(item.job % 16);
    value.decodes = STAGE_CNT_W'(item.job % 17);
    value.stalls = STAGE_CNT_W'(stalls);
    value.fp_ran = (item.job % 3) != 0;
    value.fp_decoded = value.fp_ran && (item.job % 2 == 0) &&
        (item.status inside {ST_OK, ST_DMA_ERROR});
    value.rb_members = RB_MEMBERS_W'(item.job % 31);
    value.rb_decodes = RB_DECODES_W'((item.job * 7) % 481);
    value.rb_restarted = (item.job % 5) == 0;
    return value;
  endfunction

  function automatic expect_record_t record_of_end(input lsh_job_end_t value);
    expect_record_t rec;
    rec.slot_valid          = 1'b1;
    rec.slot                = value.jid.slot;
    rec.record              = '0;
    rec.record.tag          = value.tag;
    rec.record.queue        = value.queue;
    rec.record.status       = value.status;
    rec.record.iterations   = value.iterations;
    rec.record.stage        = value.stage;
    rec.record.decodes      = value.decodes;
    rec.record.stalls       = value.stalls;
    rec.record.fp_ran       = value.fp_ran;
    rec.record.fp_decoded   = value.fp_decoded;
    rec.record.rb_members   = value.rb_members;
    rec.record.rb_decodes   = value.rb_decodes;
    rec.record.rb_restarted = value.rb_restarted;
    return rec;
  endfunction

  always @(negedge clk) begin
    seed_stream(STREAM_ENDS);
    if (flush || !rst_n) begin
      retry_output_end_valid = 1'b0;
      end_fired = 1'b0;
      end_queue.delete();
    end else begin
      if (end_fired) begin
        void'(end_queue.pop_front());
        retry_output_end_valid = 1'b0;
        end_delay = $urandom % (end_delay_max + 1);
      end
      if (!retry_output_end_valid && end_queue.size() != 0) begin
        if (end_delay > 0) begin
          end_delay--;
        end else begin
          retry_output_end_valid = 1'b1;
          retry_output_end = make_end(end_queue[0]);
        end
      end
      end_fired = retry_output_end_valid && retry_output_end_ready;
      if (end_fired) expect_records.push_back(record_of_end(retry_output_end));

      // verdicts
      if (output_retry_verdict_valid) begin
        int k;
        lsh_verdict_e expected;
        k = slot_job[output_retry_verdict.jid.slot];
        if (job_jid(k) != output_retry_verdict.jid || job_nodata[k] || job_verdict[k]) begin
          fail($sformatf("verdict for jid %0h matches no waiting job", output_retry_verdict.jid));
        end
        expected = !job_crc_good[k] ? VERDICT_CRC : (job_dma_error[k] ? VERDICT_DMA : VERDICT_OK);
        if (output_retry_verdict.verdict != expected) begin
          fail($sformatf(
               "job %0d verdict %0d, expected %0d", k, output_retry_verdict.verdict, expected));
        end
        if (expected == VERDICT_OK && job_beats_seen[k] != DATA_BEATS) begin
          fail($sformatf("job %0d passed with %0d beats written", k, job_beats_seen[k]));
        end
        job_verdict[k] = 1'b1;
        verdicts++;
        if (expected == VERDICT_DMA) verdict_dma++;
        if (expected == VERDICT_CRC) verdict_crc++;
        if (!job_early_end[k]) begin
          end_queue.push_back('{job: k,
                              status:
                              expected
                              ==
                              VERDICT_OK
                              ?
                              ST_OK
                              : (
                              expected == VERDICT_DMA ? ST_DMA_ERROR : ST_CRC_MISMATCH
                              )
                              });
        end
      end

      // record written
      if (output_retry_end_done_valid) begin
        int k;
        k = slot_job[output_retry_end_done_slot];
        if (slot_free[output_retry_end_done_slot] || job_done[k]) begin
          fail($sformatf("end done for idle slot %0d", output_retry_end_done_slot));
        end
        if (!job_nodata[k] && !job_verdict[k]) begin
          fail($sformatf("record of job %0d written before its verdict", k));
        end
        job_done[k] = 1'b1;
        slot_free[output_retry_end_done_slot] = 1'b1;
        jobs_done++;
      end
    end
  end

  // ===========================================================================
  // Unload source models
  // ===========================================================================

  // Sources 0 and 1 are the min-sum engines and the last the first-pass
  // engine. Each model drives its own copy of the port, mapped below.
  logic                         src_valid        [NUM_SOURCES];
  logic                         src_ready        [NUM_SOURCES];
  logic            [DATA_W-1:0] src_data         [NUM_SOURCES];
  logic                         src_last         [NUM_SOURCES];
  lsh_unload_hdr_t              src_hdr          [NUM_SOURCES];
  logic                         src_discard      [NUM_SOURCES];
  int                           engine_job       [NUM_SOURCES];
  int                           engine_beat      [NUM_SOURCES];
  bit                           engine_active    [NUM_SOURCES];
  bit                           engine_fired     [NUM_SOURCES];
  int                           engine_next_start[NUM_SOURCES];
  int                           drop_beat        [NUM_SOURCES];
  int                           source_unloads   [NUM_SOURCES];
  int                           source_discards  [NUM_SOURCES];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_port
    assign engine_output_unload_valid[e]   = src_valid[e];
    assign engine_output_unload_data[e]    = src_data[e];
    assign engine_output_unload_last[e]    = src_last[e];
    assign engine_output_unload_hdr[e]     = src_hdr[e];
    assign engine_output_unload_discard[e] = src_discard[e];
    assign src_ready[e]                    = output_engine_unload_ready[e];
  end

  assign bf_output_unload_valid   = src_valid[SOURCE_FIRST];
  assign bf_output_unload_data    = src_data[SOURCE_FIRST];
  assign bf_output_unload_last    = src_last[SOURCE_FIRST];
  assign bf_output_unload_hdr     = src_hdr[SOURCE_FIRST];
  assign bf_output_unload_discard = src_discard[SOURCE_FIRST];
  assign src_ready[SOURCE_FIRST]  = output_bf_unload_ready;

  // One shared job counter keeps slot reuse in order: job k + 32 starts only
  // after the record of job k.
  function automatic bit take_job(output int k);
    int slot;
    if (!run_jobs || next_job >= jobs_to_start) return 1'b0;
    slot = next_job % NUM_SLOTS;
    if (!slot_free[slot]) return 1'b0;
    k = next_job;
    next_job++;
    slot_free[slot] = 1'b0;
    slot_job[slot]  = k;
    return 1'b1;
  endfunction

  // Transfers are taken at the rising edge, because a discard changes the
  // unit's ready in the cycle the model drives it.
  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_engine
    always @(posedge clk) begin
      engine_fired[e] = rst_n && src_valid[e] && src_ready[e];
    end

    always @(negedge clk) begin
      int k;
      seed_stream(STREAM_ENGINE + e);
      if (flush || !rst_n) begin
        src_valid[e] = 1'b0;
        src_discard[e] = 1'b0;
        engine_active[e] = 1'b0;
        engine_next_start[e] = cycle;
        drop_beat[e] = -1;
      end else begin
        src_discard[e] = 1'b0;
        if (engine_fired[e]) begin
          engine_beat[e]++;
          if (engine_beat[e] == DATA_BEATS) begin
            engine_active[e] = 1'b0;
            src_valid[e] = 1'b0;
            source_unloads[e]++;
          end else if (engine_beat[e] == drop_beat[e]) begin
            // Discard with the next beat withdrawn, or with beat 0 of the
            // repeat already offered, which the unit must not take yet
            src_discard[e] = 1'b1;
            engine_beat[e] = 0;
            drop_beat[e]   = -1;
            source_discards[e]++;
            if ($urandom % 2 == 0) begin
              src_valid[e] = 1'b0;
            end else begin
              k = engine_job[e];
              src_valid[e] = 1'b1;
              src_data[e] = job_beat[k][0];
              src_last[e] = 1'b0;
            end
          end
        end
        if (!engine_active[e] && source_on[e] && cycle >= engine_next_start[e] && take_job(k)) begin
          make_job(k);
          job_nodata[k] = (($urandom % 100) < nodata_pct);
          job_early_end[k] = !job_nodata[k] && (($urandom % 100) < early_end_pct);
          if (job_nodata[k]) begin
            end_queue.push_back('{job: k, status: ST_UNCORRECTABLE});
          end else begin
            data_jobs++;
            if (job_early_end[k]) end_queue.push_back('{job: k, status: ST_ABORTED});
            engine_job[e] = k;
            engine_beat[e] = 0;
            engine_active[e] = 1'b1;
            engine_next_start[e] = cycle + unload_period;
            drop_beat[e] = -1;
            if (discard_pct > 0 && ($urandom % 100) < discard_pct) begin
              drop_beat[e] = $urandom_range(1, DATA_BEATS - 1);
            end
          end
        end
        if (engine_active[e] && !src_discard[e]) begin
          // a beat that was offered stays offered until taken
          if (!src_valid[e] && ($urandom % 100) < unload_gap_pct) begin
            src_valid[e] = 1'b0;
          end else begin
            k = engine_job[e];
            src_valid[e] = 1'b1;
            src_data[e] = job_beat[k][engine_beat[e]];
            src_last[e] = (engine_beat[e] == DATA_BEATS - 1);
            src_hdr[e].jid = job_jid(k);
            src_hdr[e].dest_addr = job_dest[k];
          end
        end
        if (src_valid[e] && !src_ready[e] && !src_discard[e]) unload_stalls++;
      end
    end
  end

  // ===========================================================================
  // Intake model: rejects and the ring
  // ===========================================================================

  logic [RING_LOG2-1:0] ring_prod = '0;
  logic [RING_LOG2-1:0] ring_cons = '0;
  bit                   ring_phase = 1'b1;
  bit                   cons_phase = 1'b1;
  bit                   advance_seen = 1'b0;
  int                   consume_delay = 0;
  int                   reject_count = 0;
  bit                   reject_fired = 0;

  // RING_PROD follows the advance one cycle late, as it would in intake.
  always @(negedge clk) begin
    seed_stream(STREAM_RING);
    if (flush || !rst_n) begin
      ring_prod = '0;
      ring_cons = '0;
      ring_phase = 1'b1;
      cons_phase = 1'b1;
      advance_seen = 1'b0;
      intake_output_reject_valid = 1'b0;
      reject_fired = 1'b0;
    end else begin
      if (advance_seen) begin
        ring_prod = ring_prod + 1'b1;
        if (ring_prod == '0) ring_phase = !ring_phase;
      end
      advance_seen = output_intake_ring_advance;

      // software consumer
      if (ring_cons != ring_prod) begin
        if (consume_delay > 0) begin
          consume_delay--;
        end else begin
          check_record();
          ring_cons = ring_cons + 1'b1;
          if (ring_cons == '0) cons_phase = !cons_phase;
          consume_delay = $urandom % (consume_delay_max + 1);
        end
      end

      // rejected descriptors
      if (reject_fired) intake_output_reject_valid = 1'b0;
      if (!intake_output_reject_valid && run_jobs && ($urandom % 100) < reject_pct) begin
        intake_output_reject_valid = 1'b1;
        intake_output_reject.tag = TAG_W'($urandom);
        intake_output_reject.queue = QUEUE_W'($urandom);
        intake_output_reject.status = lsh_status_e'(4 + $urandom % 3);
      end
      reject_fired = intake_output_reject_valid && intake_output_reject_ready;
      if (reject_fired) begin
        expect_record_t rec;
        rec.slot_valid = 1'b0;
        rec.slot = '0;
        rec.record = '0;
        rec.record.tag = intake_output_reject.tag;
        rec.record.queue = intake_output_reject.queue;
        rec.record.status = intake_output_reject.status;
        expect_records.push_back(rec);
        reject_count++;
      end
    end
    intake_output_ring_addr  = RING_BASE + ADDR_W'(ring_prod) * BEAT_BYTES;
    intake_output_ring_phase = ring_phase;
    intake_output_ring_space = (ring_prod + 1'b1) != ring_cons;
  end

  task automatic check_record();
    lsh_compl_t seen;
    lsh_compl_t expected;
    if (records_checked >= expect_records.size()) fail("record beyond those taken");
    expected = expect_records[records_checked].record;
    expected.phase = cons_phase;
    if (!record_error[records_checked]) begin
      seen = memory[RING_BASE+ADDR_W'(ring_cons)*BEAT_BYTES];
      if (seen !== expected) begin
        fail($sformatf("record %0d is %h, expected %h", records_checked, seen, expected));
      end
      if (expected.stalls != 0) records_stalled++;
      if (expected.fp_ran && !expected.fp_decoded) records_fp_failed++;
      if (expected.fp_decoded) records_fp_decoded++;
    end
    records_checked++;
  endtask

  // counter updates and events
  always @(negedge clk) begin
    if (rst_n && !flush) begin
      if (output_regs_count_valid) begin
        expect_record_t rec;
        rec = expect_records[records_counted];
        if (output_regs_count.queue != rec.record.queue ||
            output_regs_count.iterations != rec.record.iterations ||
            output_regs_count.decodes != rec.record.decodes ||
            output_regs_count.stalls != rec.record.stalls ||
            output_regs_count.failed != (rec.record.status != ST_OK) ||
            output_regs_count.fp_failed != (rec.record.fp_ran && !rec.record.fp_decoded)) begin
          fail($sformatf("count update %0d does not match its record", records_counted));
        end
        records_counted++;
      end
      if (output_regs_event_valid) begin
        if (output_regs_event.unit != UNIT_OUTPUT) fail("event with a foreign unit");
        case (output_regs_event.code)
          EV_RING_WRITE_ERR: ring_events++;
          EV_DMA_ERROR: dma_events++;
          EV_FSM_ILLEGAL: fsm_events++;
          default: fail($sformatf("unexpected event %0d", output_regs_event.code));
        endcase
      end
    end
  end

  // ===========================================================================
  // DRAM model
  // ===========================================================================

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                len;
  } aw_t;

  typedef struct {
    int         due;
    logic [1:0] resp;
  } b_t;

  aw_t aw_queue[$];
  b_t b_queue[$];
  int w_beat = 0;
  bit b_fired = 0;

  always @(negedge clk) begin
    seed_stream(STREAM_DRAM);
    if (flush || !rst_n) begin
      m_axi_awready = 1'b0;
      m_axi_wready = 1'b0;
      m_axi_bvalid = 1'b0;
      m_axi_bid = '0;
      m_axi_bresp = '0;
      aw_queue.delete();
      b_queue.delete();
      w_beat  = 0;
      b_fired = 1'b0;
    end else begin
      // address channel
      m_axi_awready = ($urandom % 100) < aw_ready_pct;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back('{addr: m_axi_awaddr, len: int'(m_axi_awlen) + 1});
      end

      // data channel
      m_axi_wready = ($urandom % 100) < w_ready_pct;
      if (m_axi_wvalid && m_axi_wready) begin
        logic [ADDR_W-1:0] addr;
        bit is_record;
        if (aw_queue.size() == 0) fail("write data ahead of its address");
        addr = aw_queue[0].addr + ADDR_W'(w_beat * BEAT_BYTES);
        is_record = (addr >= RING_BASE) && (addr < RING_BASE + RING_ENTRIES * BEAT_BYTES);
        if (m_axi_wlast != (w_beat == aw_queue[0].len - 1)) fail("WLAST out of place");
        if (!is_record) begin
          int k;
          int c;
          if (!owner.exists(addr)) fail($sformatf("write to %h, owned by no good job", addr));
          k = owner[addr];
          c = int'(addr - job_dest[k]) / BEAT_BYTES;
          if (m_axi_wdata !== job_beat[k][c]) fail($sformatf("job %0d beat %0d data", k, c));
          job_beats_seen[k]++;
        end
        w_beats++;
        w_beat++;
        if (m_axi_wlast) begin
          b_t item;
          bit error;
          error = is_record ? (($urandom % 100) < record_error_pct)
                            : (($urandom % 100) < b_error_pct);
          item.due = cycle + 1 + ($urandom % (b_delay_max + 1));
          item.resp = error ? (($urandom % 2) ? 2'b10 : 2'b11) : 2'b00;
          if (is_record) begin
            record_error.push_back(error);
            if (error) ring_events_expected++;
            records_written++;
          end else if (error) begin
            job_dma_error[owner[addr]] = 1'b1;
          end
          if (!error || !is_record) memory[addr] = m_axi_wdata;
          b_queue.push_back(item);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else if (!is_record) begin
          memory[addr] = m_axi_wdata;
        end
      end

      // response channel
      if (b_fired) begin
        m_axi_bvalid = 1'b0;
        void'(b_queue.pop_front());
      end
      if (!m_axi_bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        m_axi_bvalid = 1'b1;
        m_axi_bresp  = b_queue[0].resp;
      end
      b_fired = m_axi_bvalid && m_axi_bready;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic clear_model();
    for (int s = 0; s < NUM_SLOTS; s++) slot_free[s] = 1'b1;
    owner.delete();
    memory.delete();
    expect_records.delete();
    record_error.delete();
    records_written = 0;
    records_checked = 0;
    records_counted = 0;
    ring_events_expected = 0;
    ring_events = 0;
    dma_events = 0;
    fsm_events = 0;
    verdicts = 0;
    verdict_dma = 0;
    verdict_crc = 0;
    data_jobs = 0;
    jobs_done = 0;
    next_job = 0;
    reject_count = 0;
    unload_stalls = 0;
    w_beats = 0;
  endtask

  // A job ended early can finish its unload after its record
  function automatic bit sources_active();
    for (int e = 0; e < NUM_SOURCES; e++) if (engine_active[e]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_phase(input string name, input int jobs);
    int start;
    start = cycle;
    jobs_to_start = jobs;
    run_jobs = 1'b1;
    while (jobs_done < jobs || sources_active() || records_checked < expect_records.size() ||
           records_written < expect_records.size() || output_regs_busy ||
           intake_output_reject_valid || end_queue.size() != 0) begin
      @(negedge clk);
      if (jobs_done >= jobs) run_jobs = 1'b0;
      if (cycle - start > PHASE_TIMEOUT) fail($sformatf("%s did not finish", name));
    end
    run_jobs = 1'b0;
    repeat (20) @(negedge clk);
    if (verdicts != data_jobs)
      fail($sformatf("%0d verdicts for %0d data jobs", verdicts, data_jobs));
    if (dma_events != verdict_dma)
      fail($sformatf("%0d DMA events for %0d", dma_events, verdict_dma));
    if (ring_events != ring_events_expected) begin
      fail($sformatf("%0d ring events for %0d", ring_events, ring_events_expected));
    end
    if (records_counted != records_checked) begin
      fail($sformatf("%0d count updates for %0d records", records_counted, records_checked));
    end
    $display("%s: %0d jobs (%0d with data, %0d CRC, %0d DMA), %0d rejects, %0d records, %0d cycles",
             name, jobs, data_jobs, verdict_crc, verdict_dma, reject_count, records_checked,
             cycle - start);
  endtask

  // Every source must unload, and the split is shown
  task automatic check_shares(input string name);
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (source_unloads[e] == 0) fail($sformatf("%s: no unload from source %0d", name, e));
    end
    $display("%s: %0d, %0d and %0d unloads by source", name, source_unloads[0], source_unloads[1],
             source_unloads[SOURCE_FIRST]);
  endtask

  task automatic set_full_rate();
    unload_gap_pct = 0;
    unload_period = 0;
    nodata_pct = 0;
    early_end_pct = 0;
    crc_bad_pct = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 4;
    b_error_pct = 0;
    record_error_pct = 0;
    reject_pct = 0;
    end_delay_max = 0;
    consume_delay_max = 0;
  endtask

  task automatic set_random_rate();
    unload_gap_pct = 10;
    unload_period = 0;
    nodata_pct = 10;
    early_end_pct = 20;
    crc_bad_pct = 20;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    b_delay_max = 30;
    b_error_pct = 3;
    record_error_pct = 5;
    reject_pct = 3;
    end_delay_max = 6;
    consume_delay_max = 40;
  endtask

  // Jobs of other sources taken while a staged job waits, most seen. Round
  // robin lets at most one job of each other source go first.
  int max_passed = 0;
  int passed[NUM_SOURCES];

  always @(negedge clk) begin
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (!rst_n || !u_dut.stage_output_job_valid[e] || u_dut.output_stage_job_take[e]) begin
        passed[e] = 0;
      end else begin
        for (int o = 0; o < NUM_SOURCES; o++) begin
          if (o != e && u_dut.output_stage_job_take[o]) passed[e]++;
        end
        if (passed[e] > max_passed) max_passed = passed[e];
      end
    end
  end

  // Reset lands at a falling edge in mid traffic. Every ready and valid must
  // be low while it is held, and a beat offered in the first cycle after it
  // must be taken.
  task automatic reset_in_traffic(input int after);
    jobs_to_start = MAX_JOBS;
    run_jobs = 1'b1;
    repeat (after) @(negedge clk);
    rst_n = 1'b0;
    run_jobs = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (output_engine_unload_ready[0] || output_engine_unload_ready[1] ||
          output_bf_unload_ready || m_axi_awvalid ||
          m_axi_wvalid || m_axi_bready || retry_output_end_ready || intake_output_reject_ready ||
          output_retry_verdict_valid || output_intake_ring_advance || output_regs_busy) begin
        fail("handshake signal high in reset");
      end
    end
    clear_model();
    rst_n = 1'b1;
    @(negedge clk);
    if (!output_engine_unload_ready[0] || !output_engine_unload_ready[1] ||
        !output_bf_unload_ready || !m_axi_bready) begin
      fail("not ready in the first cycle after reset");
    end
  endtask

  initial begin
    int seed;
    int utilization;
    // a falling edge at time zero, so the asynchronous reset acts in every simulator
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int e = 0; e < NUM_SOURCES; e++) begin
      src_valid[e]       = 1'b0;
      src_data[e]        = '0;
      src_last[e]        = 1'b0;
      src_hdr[e]         = '0;
      src_discard[e]     = 1'b0;
      source_unloads[e]  = 0;
      source_discards[e] = 0;
    end
    source_on[SOURCE_FIRST] = 1'b0;
    retry_output_end_valid = 1'b0;
    retry_output_end = '0;
    intake_output_reject_valid = 1'b0;
    intake_output_reject = '0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // random traffic with backpressure and error responses
    run_phase("random", 300);

    // both engines unloading every THROUGHPUT_PERIOD cycles into a fast DRAM
    clear_model();
    unload_gap_pct = 0;
    unload_period = THROUGHPUT_PERIOD;
    nodata_pct = 0;
    early_end_pct = 0;
    crc_bad_pct = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 4;
    b_error_pct = 0;
    record_error_pct = 0;
    reject_pct = 0;
    end_delay_max = 0;
    consume_delay_max = 0;
    run_phase("throughput", 200);
    utilization = 0;
    if (unload_stalls != 0) fail($sformatf("%0d unload stall cycles at full rate", unload_stalls));
    $display("throughput: no unload stalls, %0d data beats written", w_beats);

    // reset in mid traffic, then random traffic again
    unload_gap_pct = 10;
    unload_period = 0;
    nodata_pct = 10;
    early_end_pct = 20;
    crc_bad_pct = 20;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    b_delay_max = 30;
    b_error_pct = 3;
    record_error_pct = 5;
    reject_pct = 3;
    end_delay_max = 6;
    consume_delay_max = 40;
    reset_in_traffic(1500 + $urandom % 500);
    run_phase("after reset", 300);
    clear_model();

    // Upsets of the writer, record and staging FSMs in mid traffic. They are
    // raised on the state checkers because an enum state cannot be forced to
    // an illegal value in every simulator. Each FSM resumes the job or record
    // in hand, so every check above still holds.
    fork
      run_phase("upset", 200);
      begin
        seed_stream(STREAM_UPSETS);
        repeat (3000) @(negedge clk);
        force u_dut.u_writer.u_issue_check.illegal = 1'b1;
        @(negedge clk);
        release u_dut.u_writer.u_issue_check.illegal;
        repeat (3000) @(negedge clk);
        force u_dut.u_records.u_fsm_check.illegal = 1'b1;
        @(negedge clk);
        release u_dut.u_records.u_fsm_check.illegal;
        repeat (2000) @(negedge clk);
        force u_dut.u_writer.u_issue_check.illegal = 1'b1;
        @(negedge clk);
        release u_dut.u_writer.u_issue_check.illegal;
        for (int n = 0; n < STAGE_UPSETS; n++) begin
          repeat (200 + $urandom % 400) @(negedge clk);
          case (n % 4)
            0: force u_dut.g_stage[0].u_stage.g_buf[0].u_fsm_check.illegal = 1'b1;
            1: force u_dut.g_stage[0].u_stage.g_buf[1].u_fsm_check.illegal = 1'b1;
            2: force u_dut.g_stage[1].u_stage.g_buf[0].u_fsm_check.illegal = 1'b1;
            default: force u_dut.g_stage[1].u_stage.g_buf[1].u_fsm_check.illegal = 1'b1;
          endcase
          @(negedge clk);
          release u_dut.g_stage[0].u_stage.g_buf[0].u_fsm_check.illegal;
          release u_dut.g_stage[0].u_stage.g_buf[1].u_fsm_check.illegal;
          release u_dut.g_stage[1].u_stage.g_buf[0].u_fsm_check.illegal;
          release u_dut.g_stage[1].u_stage.g_buf[1].u_fsm_check.illegal;
        end
      end
    join
    if (fsm_events != 3 + STAGE_UPSETS) begin
      fail($sformatf("%0d FSM_ILLEGAL events for %0d upsets", fsm_events, 3 + STAGE_UPSETS));
    end

    // Every state of the record, writer and staging FSMs in turn, each upset
    // in the cycle it holds that state.
    clear_model();
    fsm_events   = 0;
    state_upsets = 0;
    fork
      run_phase("state upsets", 300);
      begin
        for (int k = 0; k < 4; k++) begin
          wait_record_state(4'(1 << k));
          force u_dut.u_records.u_fsm_check.illegal = 1'b1;
          @(negedge clk);
          release u_dut.u_records.u_fsm_check.illegal;
          state_upsets++;
        end
        for (int k = 0; k < 2; k++) begin
          wait_writer_state(2'(1 << k));
          force u_dut.u_writer.u_issue_check.illegal = 1'b1;
          @(negedge clk);
          release u_dut.u_writer.u_issue_check.illegal;
          state_upsets++;
        end
        for (int k = 0; k < 5; k++) begin
          wait_buffer_state(5'(1 << k));
          force u_dut.g_stage[0].u_stage.g_buf[0].u_fsm_check.illegal = 1'b1;
          @(negedge clk);
          release u_dut.g_stage[0].u_stage.g_buf[0].u_fsm_check.illegal;
          state_upsets++;
        end
      end
    join
    if (state_upsets != 11 || fsm_events != state_upsets) begin
      fail($sformatf("%0d FSM_ILLEGAL events for %0d state upsets of 11", fsm_events, state_upsets
           ));
    end

    // first-pass source alone, then all three sources at once
    clear_model();
    for (int e = 0; e < NUM_SOURCES; e++) source_on[e] = (e == SOURCE_FIRST);
    run_phase("first pass alone", 150);
    if (source_unloads[SOURCE_FIRST] == 0) fail("no unload from the first-pass source");
    for (int e = 0; e < NUM_SOURCES; e++) begin
      source_on[e] = 1'b1;
      source_unloads[e] = 0;
    end
    clear_model();
    run_phase("three sources", 300);
    check_shares("three sources");

    // all three at full rate into a slow DRAM, so that staged jobs queue for
    // the writer and the round robin decides their order
    clear_model();
    for (int e = 0; e < NUM_SOURCES; e++) source_unloads[e] = 0;
    set_full_rate();
    w_ready_pct = 30;
    max_passed  = 0;
    run_phase("three sources into a slow DRAM", 300);
    check_shares("three sources into a slow DRAM");
    if (max_passed > NUM_SOURCES - 1) begin
      fail($sformatf("%0d jobs of other sources went ahead of a staged job", max_passed));
    end
    $display("three sources into a slow DRAM: at most %0d jobs went ahead of a staged job",
             max_passed);

    // a discard in mid unload on every source, each followed by the whole unload
    set_random_rate();
    clear_model();
    for (int e = 0; e < NUM_SOURCES; e++) begin
      source_unloads[e]  = 0;
      source_discards[e] = 0;
    end
    discard_pct = 40;
    run_phase("discards", 300);
    discard_pct = 0;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (source_discards[e] == 0) fail($sformatf("no discard from source %0d", e));
    end
    $display("discards: %0d, %0d and %0d by source", source_discards[0], source_discards[1],
             source_discards[SOURCE_FIRST]);

    if (records_fp_failed == 0 || records_fp_decoded == 0) begin
      fail("no record with a failed or a decoded first pass was checked");
    end
    $display("records with a failed first pass: %0d, decoded: %0d", records_fp_failed,
             records_fp_decoded);
    if (records_stalled == 0) fail("no record with stalled decodes was checked");
    $display("records with stalled decodes: %0d", records_stalled);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_retry_hcache.sv : history cache and lost-read testbench
// =============================================================================

module tb_retry_hcache;

  import lsh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ENGINES = 2;
  localparam int MAX_JOBS = 4096;
  localparam int NUM_KEYS = 12;
  localparam int MAX_INFLIGHT = 6;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int LOST_CYCLES = 1 << 20;

  // decode outcomes
  localparam int OUT_FAIL = 0;
  localparam int OUT_CRC = 1;
  localparam int OUT_OK = 2;
  localparam int OUT_DMA = 3;

  // histogram shapes around the hard-read level
  localparam int SHAPE_RAISE = 0;
  localparam int SHAPE_LOWER = 1;
  localparam int SHAPE_EQUAL = 2;

  int unsigned seed;
  int          num_jobs;
  int          neighbor;
  int          errors = 0;
  int          cycle = 0;

  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    $fatal(1, "tb_retry_hcache: %s", message);
  endtask

  // ===========================================================================
  // Stimulus seeds
  // ===========================================================================

  // Each always block that draws seeds itself from +seed at its first run,
  // with a stream number of its own, because a simulator may seed static
  // processes from its own seed and not from $urandom(seed) of the sequence.
  localparam int STREAM_CHANNEL = 0;
  localparam int STREAM_PACKET = 1;
  localparam int STREAM_ENGINE = 2;
  localparam int STREAM_RECORD = 3;
  localparam int STREAMS = 4;

  int unsigned stimulus_digest[STREAMS];
  bit          stream_seeded  [STREAMS];

  function automatic int unsigned stream_seed(input int stream);
    int unsigned base;
    if (!$value$plusargs("seed=%d", base)) base = 1;
    return base * 32'd1_000_003 + 32'(stream);
  endfunction

  task automatic seed_stream(input int stream);
    if (!stream_seeded[stream]) begin
      process::self().srandom(stream_seed(stream));
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // every draw of a stream is folded into its digest
  function automatic int unsigned draw(input int stream, input int unsigned low,
                                       input int unsigned high);
    int unsigned value;
    value = $urandom_range(high, low);
    stimulus_digest[stream] = stimulus_digest[stream] * 32'd31 + value;
    return value;
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                             regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                      regs_all_tbl_wr;
  logic            [          31:0] regs_retry_watchdog;
  logic                             regs_retry_commit;
  logic            [SLOT_CNT_W-1:0] retry_regs_bank_use          [      2];
  logic                             retry_regs_event_valid;
  lsh_event_t                       retry_regs_event;
  logic                             sched_retry_admit_valid;
  lsh_admit_t                       sched_retry_admit;
  logic                             sched_retry_admit_abort;
  logic            [NUM_QUEUES-1:0] sched_retry_abort;
  logic                             retry_sched_ready_valid;
  lsh_job_ctx_t                     retry_sched_ready;
  logic                             retry_sched_release_valid;
  logic            [    SLOT_W-1:0] retry_sched_release_slot;
  logic                             retry_sched_stop_valid;
  logic            [    SLOT_W-1:0] retry_sched_stop_slot;
  logic                             sched_retry_drop_valid;
  logic            [    SLOT_W-1:0] sched_retry_drop_slot;
  logic            [    RCMD_W-1:0] m_axis_rcmd_tdata;
  logic            [     TID_W-1:0] m_axis_rcmd_tid;
  logic                             m_axis_rcmd_tvalid;
  logic                             m_axis_rcmd_tready;
  logic                             retry_assembler_expect_valid;
  lsh_expect_t                      retry_assembler_expect;
  logic                             assembler_retry_pkt_valid;
  lsh_pkt_report_t                  assembler_retry_pkt;
  logic                             assembler_retry_done_valid;
  lsh_sense_done_t                  assembler_retry_done;
  logic                             engine_retry_result_valid    [ENGINES];
  logic                             retry_engine_result_ready    [ENGINES];
  lsh_dec_result_t                  engine_retry_result          [ENGINES];
  logic                             retry_engine_stop_valid;
  lsh_jid_t                         retry_engine_stop_jid;
  logic                             output_retry_verdict_valid;
  lsh_verdict_t                     output_retry_verdict;
  logic                             retry_output_end_valid;
  logic                             retry_output_end_ready;
  lsh_job_end_t                     retry_output_end;
  logic                             output_retry_end_done_valid;
  logic            [    SLOT_W-1:0] output_retry_end_done_slot;

  lsh_retry #(
      .NUM_ENGINES(ENGINES)
  ) u_retry (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_all_tbl_wr_valid       (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr             (regs_all_tbl_wr),
      .regs_retry_watchdog         (regs_retry_watchdog),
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
      .bf_retry_result_valid       (1'b0),
      .retry_bf_result_ready       (),
      .bf_retry_result             ('0),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot)
  );

  assign sched_retry_admit_abort = 1'b0;
  assign sched_retry_abort       = '0;
  assign sched_retry_drop_valid  = 1'b0;
  assign sched_retry_drop_slot   = '0;

  // ===========================================================================
  // Reference tables and cache
  // ===========================================================================

  lsh_stage_t retry_table      [             2] [NUM_PAGE_TYPES] [MAX_STAGES];
  int         table_length     [             2] [NUM_PAGE_TYPES];

  bit         model_valid      [HCACHE_ENTRIES];
  int         model_tag        [HCACHE_ENTRIES];
  int         model_stage      [HCACHE_ENTRIES];
  int         model_offset     [HCACHE_ENTRIES];
  bit         commit_valid     [HCACHE_ENTRIES];
  int         commit_tag       [HCACHE_ENTRIES];

  lsh_desc_t  keys             [      NUM_KEYS];
  bit         index_busy       [HCACHE_ENTRIES];

  // coverage of the cases the cache must handle
  int         seen_hit;
  int         seen_miss;
  int         seen_tag_miss;
  int         seen_ptype_miss;
  int         seen_clamp;
  int         seen_wrap;
  int         seen_invalidate;
  int         seen_commit_miss;
  int         seen_raise;
  int         seen_lower;
  int         seen_keep;
  int         seen_saturate;
  int         seen_fold_turn;
  int         seen_neighbor_read;
  int         seen_neighbor_preset;

  // neighbor pairs of both banks
  logic signed [ PAGE_DELTA_W-1:0] neighbor_delta [2] [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];
  logic        [READ_OFFSET_W-1:0] neighbor_offset[2] [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];
  bit                              neighbor_nbit  [2] [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];

  function automatic int sat8(input int value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function automatic int cache_index(input lsh_desc_t desc);
    return int'(12'(desc.block[11:0] ^ {desc.channel, desc.die, 4'b0000}));
  endfunction

  function automatic int cache_tag(input lsh_desc_t desc);
    return int'({desc.channel, desc.die, desc.block[15:12], desc.page_type});
  endfunction

  function automatic int strobe_delta(input int strobe, input int step);
    int multiple;
    multiple = (strobe + 1) / 2;
    return (strobe % 2 == 1) ? -multiple * step : multiple * step;
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================

  lsh_desc_t                              job_desc       [ MAX_JOBS];
  int                                     job_bank       [ MAX_JOBS];
  int                                     job_start      [ MAX_JOBS];
  int                                     job_tracked    [ MAX_JOBS];
  int                                     job_outcome    [ MAX_JOBS] [MAX_STAGES];
  int                                     job_shape      [ MAX_JOBS] [MAX_STAGES];
  int                                     job_iters      [ MAX_JOBS] [MAX_STAGES];
  int                                     job_run        [ MAX_JOBS];
  int                                     job_records    [ MAX_JOBS];
  lsh_status_e                            exp_status     [ MAX_JOBS];
  int                                     exp_decodes    [ MAX_JOBS];
  int                                     exp_stage      [ MAX_JOBS];
  int                                     exp_iters      [ MAX_JOBS];
  logic        [NUM_BINS-1:0][HIST_W-1:0] exp_histogram  [ MAX_JOBS];
  int                                     slot_job       [NUM_SLOTS];
  bit                                     slot_busy      [NUM_SLOTS];
  int                                     inflight;
  int                                     records_seen;
  int                                     forced_outcome;
  int                                     forced_shape;

  function automatic int draw_outcome();
    int roll;
    if (forced_outcome >= 0) return forced_outcome;
    roll = int'($urandom_range(99));
    if (roll < 50) return OUT_FAIL;
    if (roll < 65) return OUT_CRC;
    if (roll < 95) return OUT_OK;
    return OUT_DMA;
  endfunction

  // histogram of a converged decode with the chosen shape at its hard level
  function automatic logic [NUM_BINS-1:0][HIST_W-1:0] make_histogram(input int strobe_code,
                                                                     input int shape,
                                                                     input bit neighbor_stage);
    logic [NUM_BINS-1:0][HIST_W-1:0] histogram;
    int                              other;
    for (int b = 0; b < NUM_BINS; b++) histogram[b] = HIST_W'($urandom_range(0, 4000));
    // A neighbor stage sets the shape on the sums of both neighbor bits,
    // with the bin of neighbor bit 0 drawn freely so that it often points
    // the other way.
    if (neighbor_stage) begin
      case (shape)
        SHAPE_RAISE: begin
          other = int'(histogram[strobe_code]) + int'(histogram[strobe_code+4]);
          histogram[strobe_code+1] = HIST_W'($urandom_range(0, other));
          histogram[strobe_code+5] = HIST_W'(other - int'(histogram[strobe_code+1])
                                             + int'($urandom_range(1, 50)));
        end
        SHAPE_LOWER: begin
          other = int'(histogram[strobe_code+1]) + int'(histogram[strobe_code+5]);
          histogram[strobe_code] = HIST_W'($urandom_range(0, other));
          histogram[strobe_code+4] = HIST_W'(other - int'(histogram[strobe_code])
                                             + int'($urandom_range(1, 50)));
        end
        default: begin
          other = int'(histogram[strobe_code]) + int'(histogram[strobe_code+4]);
          histogram[strobe_code+1] = HIST_W'($urandom_range(0, other));
          histogram[strobe_code+5] = HIST_W'(other - int'(histogram[strobe_code+1]));
        end
      endcase
      return histogram;
    end
    case (shape)
      SHAPE_RAISE:
      histogram[strobe_code+1] = histogram[strobe_code] + HIST_W'($urandom_range(1, 50));
      SHAPE_LOWER:
      histogram[strobe_code] = histogram[strobe_code+1] + HIST_W'($urandom_range(1, 50));
      default: histogram[strobe_code+1] = histogram[strobe_code];
    endcase
    return histogram;
  endfunction

  // Expected record and cache answer of a job admitted now.
  task automatic plan_job(input int tag, input int key, input int bank);
    lsh_desc_t  desc;
    int         index;
    int         length;
    int         run;
    int         stage;
    bit         done;
    lsh_stage_t entry;

    desc           = keys[key];
    desc.tag       = TAG_W'(tag);
    desc.page      = 12'($urandom);
    desc.codeword  = 4'($urandom);
    desc.queue     = QUEUE_W'($urandom_range(3));
    desc.profile   = PROFILE_W'($urandom);
    desc.dest_addr = {35'($urandom), 5'b0};
    if (neighbor != 0) desc.no_aggressor = $urandom_range(3) == 0;
    job_desc[tag]  = desc;
    job_bank[tag]  = bank;
    index          = cache_index(desc);
    length         = table_length[bank][desc.page_type];

    // lookup
    if (model_valid[index] && model_tag[index] == cache_tag(desc)) begin
      seen_hit++;
      if (model_stage[index] >= length) seen_clamp++;
      job_start[tag]   = model_stage[index] >= length ? length - 1 : model_stage[index];
      job_tracked[tag] = model_offset[index];
    end else begin
      seen_miss++;
      if (model_valid[index]) begin
        seen_tag_miss++;
        if ((model_tag[index] >> PTYPE_W) == (cache_tag(desc) >> PTYPE_W)) seen_ptype_miss++;
      end else if (commit_valid[index] && commit_tag[index] == cache_tag(desc)) begin
        seen_commit_miss++;
      end
      job_start[tag]   = 0;
      job_tracked[tag] = 0;
    end

    // walk
    done = 1'b0;
    for (run = 0; run < length && !done; run++) begin
      stage                 = (job_start[tag] + run) % length;
      entry                 = retry_table[bank][desc.page_type][stage];
      job_outcome[tag][run] = draw_outcome();
      job_shape[tag][run]   = forced_shape >= 0 ? forced_shape : int'($urandom_range(2));
      job_iters[tag][run]   = int'($urandom_range(1, 32));
      exp_decodes[tag]      = run + 1;
      exp_stage[tag]        = stage;
      exp_iters[tag]        = job_iters[tag][run];
      if (job_outcome[tag][run] != OUT_FAIL) begin
        exp_histogram[tag] = make_histogram(int'(entry.strobe_code), job_shape[tag][run],
                                            entry.neighbor);
      end
      case (job_outcome[tag][run])
        OUT_OK: begin
          exp_status[tag] = ST_OK;
          done = 1'b1;
        end
        OUT_DMA: begin
          exp_status[tag] = ST_DMA_ERROR;
          done = 1'b1;
        end
        OUT_CRC: exp_status[tag] = ST_CRC_MISMATCH;
        default: exp_status[tag] = ST_UNCORRECTABLE;
      endcase
    end
    if (job_start[tag] != 0 && exp_decodes[tag] > length - job_start[tag]) seen_wrap++;
    job_run[tag]     = -1;
    job_records[tag] = 0;
  endtask

  // cache update of the reference when the job's record goes out
  task automatic retire_job(input int tag);
    lsh_desc_t  desc;
    lsh_stage_t entry;
    int         index;
    int         strobes;
    int         low;
    int         high;
    int         offset;
    desc  = job_desc[tag];
    index = cache_index(desc);
    entry = retry_table[job_bank[tag]][desc.page_type][exp_stage[tag]];
    if (exp_status[tag] == ST_OK) begin
      strobes = 2 * int'(entry.strobe_code);
      offset  = job_tracked[tag];
      if (strobes != 0) begin
        low  = int'(exp_histogram[tag][strobes/2+1]);
        high = int'(exp_histogram[tag][strobes/2]);
        if (entry.neighbor) begin
          int low_folded;
          int high_folded;
          low_folded  = low + int'(exp_histogram[tag][strobes/2+5]);
          high_folded = high + int'(exp_histogram[tag][strobes/2+4]);
          if ((low > high) != (low_folded > high_folded)
              || (high > low) != (high_folded > low_folded)) begin
            seen_fold_turn++;
          end
          low  = low_folded;
          high = high_folded;
        end
        if (low > high) begin
          offset = sat8(offset + int'(entry.step));
          seen_raise++;
        end else if (high > low) begin
          offset = sat8(offset - int'(entry.step));
          seen_lower++;
        end else begin
          seen_keep++;
        end
        if (low != high && (offset == 127 || offset == -128)
            && offset != job_tracked[tag] + (low > high ? 1 : -1) * int'(entry.step)) begin
          seen_saturate++;
        end
      end else begin
        seen_keep++;
      end
      model_valid[index]  = 1'b1;
      model_tag[index]    = cache_tag(desc);
      model_stage[index]  = exp_stage[tag];
      model_offset[index] = offset;
    end else if (exp_status[tag] == ST_UNCORRECTABLE || exp_status[tag] == ST_CRC_MISMATCH) begin
      if (model_valid[index] && model_tag[index] == cache_tag(desc)) seen_invalidate++;
      model_valid[index] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Read commands and sense packets
  // ===========================================================================

  typedef struct {
    int       due;
    lsh_sense_id_t jid;
    int       strobe;
  } packet_t;

  packet_t                 packets      [        $];
  logic    [SENSE_EPOCH_W-1:0] exp_epoch    [NUM_SLOTS];
  logic    [NUM_READ_KINDS-1:0] exp_mask     [NUM_SLOTS];
  bit                      exp_valid    [NUM_SLOTS];
  int                      exp_returns  [NUM_SLOTS];
  int                      next_strobe  [NUM_SLOTS];
  int                      hold_strobe;
  int                      hold_cycles;
  int                      held_packets;

  // aggressor page of a job's stage, and whether its neighbor read is due
  function automatic int aggressor_page(input int tag, input lsh_stage_t entry);
    return int'(job_desc[tag].page)
        + int'(neighbor_delta[job_bank[tag]][job_desc[tag].page_type][entry.neighbor_page_type]);
  endfunction

  function automatic bit neighbor_read_due(input int tag, input lsh_stage_t entry);
    return entry.neighbor && !job_desc[tag].no_aggressor && aggressor_page(tag, entry) >= 0
        && aggressor_page(tag, entry) <= 4095;
  endfunction

  task automatic check_command(input lsh_rcmd_t command, input lsh_sense_id_t tid);
    int         slot;
    int         tag;
    int         stage;
    lsh_stage_t entry;
    int         expected;
    slot = int'(tid.slot);
    tag  = slot_job[slot];
    if (!slot_busy[slot]) fail("read command for a free slot");
    stage = (job_start[tag] + job_run[tag]) % table_length[job_bank[tag]][job_desc[tag].page_type];
    entry = retry_table[job_bank[tag]][job_desc[tag].page_type][stage];
    if (command.strobe == NEIGHBOR_STROBE) begin
      if (!neighbor_read_due(tag, entry) || next_strobe[slot] != 2 * int'(entry.strobe_code) + 1
          || tid.epoch != exp_epoch[slot]) begin
        fail($sformatf("neighbor read order of job %0d", tag));
      end
      if (command.block != job_desc[tag].block || command.channel != job_desc[tag].channel
          || command.die != job_desc[tag].die || command.page_type != entry.neighbor_page_type
          || int'(command.page) != aggressor_page(tag, entry)
          || command.offset != neighbor_offset[job_bank[tag]][job_desc[tag].page_type][
                entry.neighbor_page_type]) begin
        fail($sformatf("neighbor read of job %0d", tag));
      end
      seen_neighbor_read++;
      next_strobe[slot] = NEIGHBOR_STROBE + 1;
      return;
    end
    expected = sat8(
        int'($signed(
            entry.offset
        )) + job_tracked[tag] + strobe_delta(
            int'(command.strobe), int'(entry.step))
    );
    if (command.block != job_desc[tag].block || command.channel != job_desc[tag].channel
        || command.die != job_desc[tag].die || command.page_type != job_desc[tag].page_type) begin
      fail($sformatf("read command address of job %0d", tag));
    end
    if (int'(command.strobe) != next_strobe[slot] || tid.epoch != exp_epoch[slot]) begin
      fail($sformatf("read command order of job %0d", tag));
    end
    if (int'($signed(command.offset)) != expected) begin
      fail($sformatf(
           "job %0d run %0d stage %0d strobe %0d offset %0d, expected %0d (t %0d)",
           tag,
           job_run[tag],
           stage,
           command.strobe,
           $signed(
               command.offset
           ),
           expected,
           job_tracked[tag]
           ));
    end
    next_strobe[slot]++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_CHANNEL);
    if (!rst_n) m_axis_rcmd_tready <= 1'b0;
    else m_axis_rcmd_tready <= draw(STREAM_CHANNEL, 0, 99) < 75;
  end

  always @(posedge clk) begin
    seed_stream(STREAM_PACKET);
    if (rst_n && retry_assembler_expect_valid) begin
      int slot;
      int tag;
      int stage;
      slot = int'(retry_assembler_expect.jid.slot);
      tag  = slot_job[slot];
      if (retry_assembler_expect.strobe_mask == '0) begin
        exp_valid[slot] = 1'b0;
      end else begin
        job_run[tag]++;
        stage = (job_start[tag] + job_run[tag]) % table_length[job_bank[tag]][job_desc[tag].page_type];
        if (job_run[tag] >= exp_decodes[tag] && exp_status[tag] != ST_TIMEOUT)
          fail($sformatf("job %0d ran an extra stage", tag));
        begin
          lsh_stage_t                entry;
          logic [NUM_READ_KINDS-1:0] mask;
          bit                        preset;
          entry = retry_table[job_bank[tag]][job_desc[tag].page_type][stage];
          mask = NUM_READ_KINDS'((1 << (2 * int'(entry.strobe_code) + 1)) - 1);
          mask[NEIGHBOR_STROBE] = neighbor_read_due(tag, entry);
          preset = entry.neighbor && !neighbor_read_due(tag, entry)
              && neighbor_nbit[job_bank[tag]][job_desc[tag].page_type][entry.neighbor_page_type];
          if (preset) seen_neighbor_preset++;
          if (retry_assembler_expect.strobe_mask != mask
              || retry_assembler_expect.neighbor_preset != preset) begin
            fail($sformatf("strobe mask of job %0d run %0d", tag, job_run[tag]));
          end
        end
        exp_valid[slot]   = 1'b1;
        exp_epoch[slot]   = retry_assembler_expect.jid.epoch;
        exp_mask[slot]    = retry_assembler_expect.strobe_mask;
        exp_returns[slot] = 0;
        next_strobe[slot] = 0;
      end
    end
    if (rst_n && m_axis_rcmd_tvalid && m_axis_rcmd_tready) begin
      lsh_rcmd_t     command;
      lsh_sense_id_t command_tid;
      packet_t       packet;
      command     = lsh_rcmd_t'(m_axis_rcmd_tdata);
      command_tid = lsh_sense_id_t'(m_axis_rcmd_tid);
      check_command(command, command_tid);
      packet.jid    = command_tid;
      packet.strobe = int'(command.strobe);
      packet.due    = cycle + int'(draw(STREAM_PACKET, 4, 60));
      if (hold_strobe >= 0 && int'(command.strobe) == hold_strobe) begin
        // a read held by the channel, or never returned
        packet.due  = hold_cycles < 0 ? -1 : cycle + hold_cycles;
        hold_strobe = -1;
        held_packets++;
      end
      packets.push_back(packet);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembler_retry_pkt_valid  <= 1'b0;
      assembler_retry_done_valid <= 1'b0;
      assembler_retry_pkt        <= '0;
      assembler_retry_done       <= '0;
    end else begin
      int best;
      assembler_retry_pkt_valid  <= 1'b0;
      assembler_retry_done_valid <= 1'b0;
      best = -1;
      foreach (packets[i]) begin
        if (packets[i].due >= 0 && packets[i].due <= cycle
            && (best < 0 || packets[i].due < packets[best].due)) begin
          best = i;
        end
      end
      if (best >= 0) begin
        packet_t packet;
        int      slot;
        packet = packets[best];
        packets.delete(best);
        slot = int'(packet.jid.slot);
        assembler_retry_pkt_valid  <= 1'b1;
        assembler_retry_pkt.jid    <= packet.jid;
        assembler_retry_pkt.strobe <= STROBE_W'(packet.strobe);
        assembler_retry_pkt.kind   <= PKT_MERGED;
        if (!exp_valid[slot] || exp_epoch[slot] != packet.jid.epoch) begin
          assembler_retry_pkt.kind <= PKT_STALE;
        end else begin
          exp_returns[slot]++;
          if (exp_returns[slot] == $countones(exp_mask[slot])) begin
            assembler_retry_done_valid <= 1'b1;
            assembler_retry_done.jid   <= packet.jid;
            assembler_retry_done.error <= 1'b0;
            assembler_retry_done.fault <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Engine, verdicts and records
  // ===========================================================================

  lsh_job_ctx_t ready_list  [$];
  int           engine_due;
  bit           engine_busy;
  int           engine_tag;

  typedef struct {
    int       due;
    lsh_jid_t jid;
    int       outcome;
  } verdict_t;

  verdict_t verdicts[$];

  assign engine_retry_result_valid[1] = 1'b0;
  assign engine_retry_result[1]       = '0;

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_ENGINE);
    if (!rst_n) begin
      engine_retry_result_valid[0] <= 1'b0;
      engine_retry_result[0]       <= '0;
      engine_busy                  <= 1'b0;
    end else begin
      if (retry_sched_ready_valid) ready_list.push_back(retry_sched_ready);
      if (retry_engine_stop_valid) fail("stop pulse without a stop");
      if (engine_retry_result_valid[0] && retry_engine_result_ready[0]) begin
        engine_retry_result_valid[0] <= 1'b0;
        engine_busy                  <= 1'b0;
      end else if (!engine_busy && ready_list.size() != 0) begin
        lsh_job_ctx_t ctx;
        ctx = ready_list.pop_front();
        engine_busy                <= 1'b1;
        engine_due                 <= cycle + int'(draw(STREAM_ENGINE, 3, 40));
        engine_tag                 <= slot_job[ctx.jid.slot];
        engine_retry_result[0]     <= '0;
        engine_retry_result[0].jid <= ctx.jid;
      end else if (engine_busy && !engine_retry_result_valid[0] && cycle >= engine_due) begin
        int run;
        int outcome;
        run     = job_run[engine_tag];
        outcome = job_outcome[engine_tag][run];
        engine_retry_result_valid[0] <= 1'b1;
        engine_retry_result[0].converged <= outcome != OUT_FAIL;
        engine_retry_result[0].iterations <= ITER_W'(job_iters[engine_tag][run]);
        engine_retry_result[0].histogram        <= outcome != OUT_FAIL
            ? exp_histogram[engine_tag]
            : {draw(STREAM_ENGINE, 0, '1), draw(STREAM_ENGINE, 0, '1),
               draw(STREAM_ENGINE, 0, '1), draw(STREAM_ENGINE, 0, '1)};
        if (outcome != OUT_FAIL) begin
          verdict_t verdict;
          verdict.due     = cycle + int'(draw(STREAM_ENGINE, 4, 30));
          verdict.jid     = engine_retry_result[0].jid;
          verdict.outcome = outcome;
          verdicts.push_back(verdict);
        end
      end
    end
  end

  logic record_pending;
  int   record_due;
  int   record_slot;

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_RECORD);
    if (!rst_n) begin
      output_retry_verdict_valid  <= 1'b0;
      output_retry_verdict        <= '0;
      output_retry_end_done_valid <= 1'b0;
      output_retry_end_done_slot  <= '0;
      retry_output_end_ready      <= 1'b0;
      record_pending              <= 1'b0;
    end else begin
      output_retry_verdict_valid  <= 1'b0;
      output_retry_end_done_valid <= 1'b0;
      if (verdicts.size() != 0 && verdicts[0].due <= cycle) begin
        verdict_t verdict;
        verdict = verdicts.pop_front();
        output_retry_verdict_valid <= 1'b1;
        output_retry_verdict.jid   <= verdict.jid;
        case (verdict.outcome)
          OUT_OK:  output_retry_verdict.verdict <= VERDICT_OK;
          OUT_DMA: output_retry_verdict.verdict <= VERDICT_DMA;
          default: output_retry_verdict.verdict <= VERDICT_CRC;
        endcase
      end
      if (retry_output_end_valid && retry_output_end_ready) begin
        check_record(retry_output_end);
        record_pending <= 1'b1;
        record_due     <= cycle + int'(draw(STREAM_RECORD, 2, 10));
        record_slot    <= int'(retry_output_end.jid.slot);
      end
      retry_output_end_ready <= !record_pending
          && !(retry_output_end_valid && retry_output_end_ready)
          && draw(STREAM_RECORD, 0, 99) < 60;
      if (record_pending && cycle >= record_due) begin
        record_pending              <= 1'b0;
        output_retry_end_done_valid <= 1'b1;
        output_retry_end_done_slot  <= SLOT_W'(record_slot);
      end
    end
  end

  task automatic check_record(input lsh_job_end_t record);
    int tag;
    tag = int'(record.tag);
    if (slot_job[record.jid.slot] != tag) fail("record tag does not match its slot");
    job_records[tag]++;
    records_seen++;
    if (job_records[tag] != 1) fail($sformatf("second record of job %0d", tag));
    if (record.status != exp_status[tag] || int'(record.decodes) != exp_decodes[tag]
        || int'(record.stage) != exp_stage[tag] || int'(record.iterations) != exp_iters[tag]) begin
      fail($sformatf(
           "job %0d record status %0d decodes %0d stage %0d iters %0d, expected %0d %0d %0d %0d",
           tag,
           record.status,
           record.decodes,
           record.stage,
           record.iterations,
           exp_status[tag],
           exp_decodes[tag],
           exp_stage[tag],
           exp_iters[tag]
           ));
    end
    retire_job(tag);
  endtask

  // slot releases and events
  int lost_events;
  int lost_slot;
  int watchdog_events;
  int released_after_hold;

  always @(posedge clk) begin
    if (rst_n && retry_sched_release_valid) begin
      int slot;
      slot = int'(retry_sched_release_slot);
      if (!slot_busy[slot]) fail("release of a free slot");
      if (job_records[slot_job[slot]] != 1) fail("release before the record");
      if (slot == lost_slot) fail("release of a quarantined slot");
      slot_busy[slot] = 1'b0;
      index_busy[cache_index(job_desc[slot_job[slot]])] = 1'b0;
      inflight--;
      released_after_hold++;
    end
    if (rst_n && retry_regs_event_valid) begin
      if (retry_regs_event.unit != UNIT_RETRY) fail("event unit");
      case (retry_regs_event.code)
        EV_READ_LOST: begin
          lost_events++;
          lost_slot = int'(retry_regs_event.slot);
        end
        EV_WATCHDOG: watchdog_events++;
        default: fail($sformatf("unexpected event %0d", retry_regs_event.code));
      endcase
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic table_write(input lsh_table_e table_id, input int bank, input int index,
                             input int data);
    @(posedge clk);
    regs_all_tbl_wr_valid    <= 1'b1;
    regs_all_tbl_wr.table_id <= table_id;
    regs_all_tbl_wr.bank     <= bank[0];
    regs_all_tbl_wr.index    <= 10'(index);
    regs_all_tbl_wr.data     <= 32'(data);
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;
  endtask

  task automatic admit(input int tag, input int key, input int bank);
    int slot;
    slot = -1;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) if (!slot_busy[s]) slot = s;
    if (slot < 0) fail("no free slot");
    plan_job(tag, key, bank);
    slot_busy[slot] = 1'b1;
    slot_job[slot] = tag;
    index_busy[cache_index(keys[key])] = 1'b1;
    inflight++;
    @(posedge clk);
    sched_retry_admit_valid <= 1'b1;
    sched_retry_admit.slot  <= SLOT_W'(slot);
    sched_retry_admit.bank  <= bank[0];
    sched_retry_admit.desc  <= job_desc[tag];
    @(posedge clk);
    sched_retry_admit_valid <= 1'b0;
  endtask

  task automatic expect_timeout(input int tag);
    exp_status[tag]  = ST_TIMEOUT;
    exp_decodes[tag] = 0;
    exp_stage[tag]   = 0;
    exp_iters[tag]   = 0;
  endtask

  task automatic drain();
    while (inflight != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic commit();
    for (int i = 0; i < HCACHE_ENTRIES; i++) begin
      commit_valid[i] = model_valid[i];
      commit_tag[i]   = model_tag[i];
      model_valid[i]  = 1'b0;
    end
    @(posedge clk);
    regs_retry_commit <= 1'b1;
    @(posedge clk);
    regs_retry_commit <= 1'b0;
  endtask

  // Keys: four base blocks, page-type and block-high variants with the same
  // index, and one other channel and die folded onto the same index.
  task automatic make_keys();
    for (int k = 0; k < 4; k++) begin
      keys[k]           = '0;
      keys[k].opcode    = DESC_OP_RECOVER;
      keys[k].channel   = 4'($urandom);
      keys[k].die       = 4'($urandom);
      keys[k].block     = 16'($urandom);
      keys[k].page_type = PTYPE_W'(k == 0 ? 3 : $urandom_range(0, 3));
    end
    keys[4]            = keys[0];
    keys[4].page_type  = 2'd0;
    keys[5]            = keys[1];
    keys[5].page_type  = keys[1].page_type + 1'b1;
    keys[6]            = keys[2];
    keys[6].block      = keys[2].block ^ 16'h5000;
    keys[7]            = keys[3];
    keys[7].channel    = keys[3].channel ^ 4'h9;
    keys[7].die        = keys[3].die ^ 4'h6;
    keys[7].block      = keys[3].block ^ {4'h0, 4'h9, 4'h6, 4'h0};
    keys[8]            = keys[0];
    keys[8].page_type  = 2'd1;
    keys[9]            = keys[0];
    keys[9].page_type  = 2'd2;
    keys[10]           = keys[1];
    keys[10].page_type = 2'd3;
    keys[11]           = keys[2];
    keys[11].page_type = 2'd3;
  endtask

  initial begin
    int tag;
    int batch;
    int key;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 600;
    if (!$value$plusargs("neighbor=%d", neighbor)) neighbor = 0;
    seen_fold_turn       = 0;
    seen_neighbor_read   = 0;
    seen_neighbor_preset = 0;
    void'($urandom(seed));

    rst_n                   = 1'b0;
    regs_all_tbl_wr_valid   = 1'b0;
    regs_all_tbl_wr         = '0;
    regs_retry_watchdog     = '0;
    regs_retry_commit       = 1'b0;
    sched_retry_admit_valid = 1'b0;
    sched_retry_admit       = '0;
    forced_outcome          = -1;
    forced_shape            = -1;
    hold_strobe             = -1;
    hold_cycles             = 0;
    held_packets            = 0;
    inflight                = 0;
    records_seen            = 0;
    lost_events             = 0;
    lost_slot               = -1;
    watchdog_events         = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      exp_valid[s] = 1'b0;
    end
    for (int i = 0; i < HCACHE_ENTRIES; i++) begin
      model_valid[i]  = 1'b0;
      commit_valid[i] = 1'b0;
      index_busy[i]   = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Tables: page type 1 always strobes with a large step so that the
    // offset saturates, page type 3 is long in bank 0 and short in bank 1.
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
        case (p)
          0: table_length[b][p] = 5;
          1: table_length[b][p] = 4;
          2: table_length[b][p] = b == 0 ? 1 : 2;
          default: table_length[b][p] = b == 0 ? MAX_STAGES : 3;
        endcase
        table_write(TBL_RETRY_LEN, b, p, table_length[b][p]);
        for (int s = 0; s < MAX_STAGES; s++) begin
          retry_table[b][p][s] = lsh_stage_t'($urandom & 32'h0000_FFFF);
          if (p == 1) begin
            retry_table[b][p][s].strobe_code = 2'($urandom_range(1, 3));
            retry_table[b][p][s].step        = 4'($urandom_range(12, 15));
            retry_table[b][p][s].offset      = 8'($urandom_range(0, 20));
          end
          if (neighbor != 0 && $urandom_range(1) == 1) begin
            retry_table[b][p][s].neighbor           = 1'b1;
            retry_table[b][p][s].neighbor_page_type = PTYPE_W'($urandom);
            retry_table[b][p][s].strobe_code[1]     = 1'b0;
            if (p == 1) retry_table[b][p][s].strobe_code = 2'd1;
          end
          table_write(TBL_RETRY, b, 16 * p + s, int'(retry_table[b][p][s]));
        end
      end
    end
    // neighbor pairs a few pages away, so that most jobs have an aggressor
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
        for (int n = 0; n < NUM_PAGE_TYPES; n++) begin
          neighbor_delta[b][p][n]  = '0;
          neighbor_offset[b][p][n] = '0;
          neighbor_nbit[b][p][n]   = 1'b0;
          if (neighbor != 0) begin
            neighbor_delta[b][p][n]  = PAGE_DELTA_W'($signed($urandom_range(0, 6)) - 3);
            neighbor_offset[b][p][n] = READ_OFFSET_W'($urandom);
            neighbor_nbit[b][p][n]   = $urandom_range(1) == 1;
            table_write(TBL_NEIGHBOR, b, 4 * p + n,
                        {7'd0, neighbor_nbit[b][p][n], neighbor_offset[b][p][n], 3'd0,
                         neighbor_delta[b][p][n]});
          end
        end
      end
    end
    make_keys();

    // random batches over the key pool, a commit between some of them
    tag   = 0;
    batch = 0;
    while (tag < num_jobs) begin
      repeat (int'($urandom_range(
          20, 60
      ))) begin
        if (tag >= num_jobs) break;
        while (inflight >= MAX_INFLIGHT) @(posedge clk);
        // jobs that share a cache entry run one after the other
        key = int'($urandom_range(NUM_KEYS - 1));
        while (index_busy[cache_index(keys[key])]) @(posedge clk);
        admit(tag, key, keys[key].page_type == 3 ? int'($urandom_range(1)) : 0);
        tag++;
        repeat (int'($urandom_range(0, 8))) @(posedge clk);
      end
      drain();
      batch++;
      if (batch % 3 == 0) commit();
    end

    // offset walks to both limits on one key
    forced_outcome = OUT_OK;
    forced_shape   = SHAPE_RAISE;
    repeat (14) begin
      admit(tag, 8, 0);
      tag++;
      drain();
    end
    forced_shape = SHAPE_LOWER;
    repeat (26) begin
      admit(tag, 8, 0);
      tag++;
      drain();
    end
    forced_shape = SHAPE_EQUAL;
    admit(tag, 8, 0);
    tag++;
    drain();
    forced_outcome = -1;
    forced_shape   = -1;

    // a held read delays the release of a timed-out job, a lost one quarantines it
    regs_retry_watchdog <= 32'd300;
    hold_strobe = 0;
    hold_cycles = 4000;
    released_after_hold = 0;
    admit(tag, 9, 0);
    expect_timeout(tag);
    tag++;
    while (released_after_hold == 0) @(posedge clk);
    if (lost_events != 0) fail("READ_LOST for a read that came back");
    hold_strobe = 0;
    hold_cycles = -1;
    admit(tag, 10, 0);
    expect_timeout(tag);
    tag++;
    repeat (LOST_CYCLES - 2000) @(posedge clk);
    if (lost_events != 0) fail("READ_LOST before its bound");
    repeat (4000) @(posedge clk);
    if (lost_events != 1) fail($sformatf("%0d READ_LOST events", lost_events));
    if (retry_regs_bank_use[0] != '0 || retry_regs_bank_use[1] != '0) begin
      fail("a quarantined slot still counts as using its bank");
    end
    repeat (20000) @(posedge clk);
    if (lost_events != 1) fail("READ_LOST raised twice");
    if (watchdog_events != 2) fail($sformatf("%0d WATCHDOG events", watchdog_events));

    // the other slots still work
    regs_retry_watchdog <= '0;
    hold_strobe = -1;
    inflight--;
    for (int k = 0; k < 20; k++) begin
      admit(tag, k % NUM_KEYS, 0);
      tag++;
      drain();
    end
    if (!slot_busy[lost_slot]) fail("quarantined slot was freed");

    $display("jobs %0d, records %0d, cycles %0d", tag, records_seen, cycle);
    $display("hits %0d misses %0d tag %0d ptype %0d commit %0d clamp %0d wrap %0d invalidate %0d",
             seen_hit, seen_miss, seen_tag_miss, seen_ptype_miss, seen_commit_miss, seen_clamp,
             seen_wrap, seen_invalidate);
    $display("offset raise %0d lower %0d keep %0d saturate %0d", seen_raise, seen_lower, seen_keep,
             seen_saturate);
    $display("stimulus digest: channel %08x, packet %08x, engine %08x, record %08x",
             stimulus_digest[STREAM_CHANNEL], stimulus_digest[STREAM_PACKET],
             stimulus_digest[STREAM_ENGINE], stimulus_digest[STREAM_RECORD]);
    if (seen_hit == 0 || seen_tag_miss == 0 || seen_ptype_miss == 0 || seen_commit_miss == 0
        || seen_clamp == 0 || seen_wrap == 0 || seen_invalidate == 0 || seen_raise == 0
        || seen_lower == 0 || seen_keep == 0 || seen_saturate < 2) begin
      fail("a cache case was not reached");
    end
    if (neighbor != 0) begin
      $display("neighbor reads %0d, presets %0d, folds that turned the offset %0d",
               seen_neighbor_read, seen_neighbor_preset, seen_fold_turn);
      if (seen_neighbor_read == 0 || seen_neighbor_preset == 0 || seen_fold_turn == 0) begin
        fail("a neighbor case was not reached");
      end
    end
    if (records_seen != tag) fail($sformatf("%0d records for %0d jobs", records_seen, tag));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("cycle limit: %0d records", records_seen);
      $fatal(1, "tb_retry_hcache: hang");
    end
  end

endmodule

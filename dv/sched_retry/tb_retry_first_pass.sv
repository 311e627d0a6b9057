// =============================================================================
// tb_retry_first_pass.sv : retry sequencer first-pass testbench
// =============================================================================

module tb_retry_first_pass;

  import lsh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ENGINES = 2;
  localparam int MAX_JOBS = 4096;
  localparam int MAX_HANDOUTS = 40;
  localparam int NUM_KEYS = 16;
  localparam int MAX_INFLIGHT = 8;
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int WATCHDOG_CYCLES = 300;
  localparam int HOLD_CYCLES = 2000;

  // outcome of one hand-out, to either engine kind
  localparam int OUT_FAIL = 0;
  localparam int OUT_OK = 1;
  localparam int OUT_CRC = 2;
  localparam int OUT_DMA = 3;
  localparam int OUT_PARITY = 4;
  localparam int OUT_FAULT = 5;
  localparam int OUT_UNUSABLE = 6;
  localparam int OUT_HOLD = 7;
  localparam int NUM_OUTCOMES = 8;

  // reference steps of a job
  localparam int EXP_ISSUE = 0;
  localparam int EXP_READY = 1;
  localparam int EXP_HELD = 2;
  localparam int EXP_VERDICT = 3;
  localparam int EXP_END = 4;

  // first-pass outcomes that must be seen
  localparam int SEEN_OK = 0;
  localparam int SEEN_DMA = 1;
  localparam int SEEN_CAP = 2;
  localparam int SEEN_UNUSABLE = 3;
  localparam int SEEN_CRC = 4;
  localparam int SEEN_PARITY_ONCE = 5;
  localparam int SEEN_PARITY_TWICE = 6;
  localparam int SEEN_FAULT_ONCE = 7;
  localparam int SEEN_FAULT_TWICE = 8;
  localparam int SEEN_ABORT_SENSE = 9;
  localparam int SEEN_ABORT_DECODE = 10;
  localparam int SEEN_TIMEOUT_SENSE = 11;
  localparam int SEEN_TIMEOUT_DECODE = 12;
  localparam int SEEN_CACHE_HIT = 13;
  localparam int SEEN_SATURATE = 14;
  localparam int SEEN_UPSET_SENSE = 15;
  localparam int SEEN_UPSET_LISTED = 16;
  localparam int SEEN_UPSET_DECODING = 17;
  localparam int SEEN_UPSET_VERDICT = 18;
  localparam int SEEN_UPSET_TWICE = 19;
  localparam int SEEN_SENSE_ERROR = 20;
  localparam int SEEN_THREE_HANDOUTS = 21;
  localparam int NUM_SEEN = 22;

  int unsigned seed;
  int          neighbor;
  int          fp_neighbor_starts;
  int          neighbor_reads;
  int          num_jobs;
  int          errors = 0;
  int          cycle = 0;
  int          seen       [NUM_SEEN];

  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    $fatal(1, "tb_retry_first_pass: %s", message);
  endtask

  // ===========================================================================
  // Stimulus seeds
  // ===========================================================================

  // Each always block seeds itself from +seed at its first run, with a
  // stream number of its own.
  localparam int STREAM_CHANNEL = 0;
  localparam int STREAM_PACKET = 1;
  localparam int STREAM_ENGINE = 2;
  localparam int STREAM_RECORD = 3;
  localparam int STREAMS = 4;

  bit stream_seeded[STREAMS];

  task automatic seed_stream(input int stream);
    int unsigned base;
    if (!stream_seeded[stream]) begin
      if (!$value$plusargs("seed=%d", base)) base = 1;
      process::self().srandom(base * 32'd1_000_003 + 32'(stream));
      stream_seeded[stream] = 1'b1;
    end
  endtask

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
  logic                             bf_retry_result_valid;
  logic                             retry_bf_result_ready;
  lsh_dec_result_t                  bf_retry_result;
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
      .bf_retry_result_valid       (bf_retry_result_valid),
      .retry_bf_result_ready       (retry_bf_result_ready),
      .bf_retry_result             (bf_retry_result),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot)
  );

  assign sched_retry_admit_abort = 1'b0;

  // ===========================================================================
  // Tables, keys and the reference history cache
  // ===========================================================================

  lsh_stage_t retry_table [       2] [NUM_PAGE_TYPES] [MAX_STAGES];
  int         table_length[       2] [NUM_PAGE_TYPES];
  lsh_desc_t  keys        [NUM_KEYS];
  bit         key_busy    [NUM_KEYS];
  bit         cache_valid [NUM_KEYS];
  int         cache_stage [NUM_KEYS];
  int         cache_offset[NUM_KEYS];

  function automatic int sat8(input int value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function automatic int cache_index(input lsh_desc_t desc);
    return int'(12'(desc.block[11:0] ^ {desc.channel, desc.die, 4'b0000}));
  endfunction

  function automatic int strobe_delta(input int strobe, input int step);
    int multiple;
    multiple = (strobe + 1) / 2;
    return (strobe % 2 == 1) ? -multiple * step : multiple * step;
  endfunction

  function automatic lsh_stage_t stage_entry(input int bank, input int page_type, input int stage);
    return retry_table[bank][page_type][stage];
  endfunction

  // Keys have distinct cache entries, so each key is an entry of its own.
  task automatic make_keys();
    bit used[HCACHE_ENTRIES];
    for (int i = 0; i < HCACHE_ENTRIES; i++) used[i] = 1'b0;
    for (int k = 0; k < NUM_KEYS; k++) begin
      do begin
        keys[k]           = '0;
        keys[k].channel   = 4'($urandom);
        keys[k].die       = 4'($urandom);
        keys[k].block     = 16'($urandom);
        keys[k].page_type = PTYPE_W'(k % NUM_PAGE_TYPES);
      end while (used[cache_index(
          keys[k]
      )]);
      used[cache_index(keys[k])] = 1'b1;
      key_busy[k]                = 1'b0;
      cache_valid[k]             = 1'b0;
    end
  endtask

  // ===========================================================================
  // Jobs and their reference
  // ===========================================================================

  // The reference follows each job from the rules of the first pass and the
  // walk, one step at a time, and names the step it expects next.
  lsh_desc_t   job_desc         [ MAX_JOBS];
  int          job_key          [ MAX_JOBS];
  int          job_bank         [ MAX_JOBS];
  int          job_slot         [ MAX_JOBS];
  int          job_script       [ MAX_JOBS] [MAX_HANDOUTS];
  int          job_script_len   [ MAX_JOBS];
  int          job_handouts     [ MAX_JOBS];
  int          job_fp_handouts  [ MAX_JOBS];
  int          job_fp_starts    [ MAX_JOBS];
  int          job_hold_read    [ MAX_JOBS];
  bit          job_sense_error  [ MAX_JOBS];
  bit          job_hold_verdict [ MAX_JOBS];
  int          job_records      [ MAX_JOBS];
  int          ref_expect       [ MAX_JOBS];
  bit          ref_first        [ MAX_JOBS];
  int          ref_s0           [ MAX_JOBS];
  int          ref_t            [ MAX_JOBS];
  int          ref_length       [ MAX_JOBS];
  int          ref_stage        [ MAX_JOBS];
  int          ref_decodes      [ MAX_JOBS];
  bit          ref_parity       [ MAX_JOBS];
  bit          ref_fault        [ MAX_JOBS];
  bit          ref_recover      [ MAX_JOBS];
  bit          ref_requeue      [ MAX_JOBS];
  bit          ref_fp_ran       [ MAX_JOBS];
  bit          ref_fp_decoded   [ MAX_JOBS];
  int          ref_iters        [ MAX_JOBS];
  int          ref_last_stage   [ MAX_JOBS];
  lsh_status_e ref_status       [ MAX_JOBS];
  bit          ref_stopped      [ MAX_JOBS];
  lsh_status_e ref_stop_status  [ MAX_JOBS];
  int          ref_pending      [ MAX_JOBS];
  int          ref_pending_iters[ MAX_JOBS];
  int          ref_raise        [ MAX_JOBS];
  int          slot_job         [NUM_SLOTS];
  bit          slot_busy        [NUM_SLOTS];
  int          inflight;
  int          records_seen;
  int          fsm_events;
  int          watchdog_events;
  int          upsets;

  function automatic string tag_text(input int tag);
    return $sformatf(
        "job %0d (slot %0d, first %0d, stage %0d, expect %0d)",
        tag,
        job_slot[tag],
        ref_first[tag],
        ref_stage[tag],
        ref_expect[tag]
    );
  endfunction

  function automatic void ref_end(input int tag, input lsh_status_e status);
    ref_status[tag] = ref_stopped[tag] ? ref_stop_status[tag] : status;
    ref_expect[tag] = EXP_END;
  endfunction

  // next stage of the walk, or the end after the last counted decode
  function automatic void ref_next_stage(input int tag, input lsh_status_e status);
    if (ref_stopped[tag]) begin
      ref_end(tag, ref_stop_status[tag]);
    end else if (ref_decodes[tag] >= ref_length[tag]) begin
      ref_end(tag, status);
    end else begin
      ref_stage[tag]  = ref_stage[tag] + 1 >= ref_length[tag] ? 0 : ref_stage[tag] + 1;
      ref_expect[tag] = EXP_ISSUE;
    end
  endfunction

  // A failed first pass walks from the start stage with all its reads.
  function automatic void ref_walk(input int tag);
    ref_first[tag] = 1'b0;
    ref_iters[tag] = 0;
    ref_stage[tag] = ref_s0[tag];
    if (ref_stopped[tag]) ref_end(tag, ref_stop_status[tag]);
    else ref_expect[tag] = EXP_ISSUE;
  endfunction

  task automatic ref_admit(input int tag);
    int key;
    int length;
    key             = job_key[tag];
    length          = table_length[job_bank[tag]][job_desc[tag].page_type];
    ref_length[tag] = length;
    if (cache_valid[key]) begin
      ref_s0[tag] = cache_stage[key] >= length ? length - 1 : cache_stage[key];
      ref_t[tag]  = cache_offset[key];
      if (job_desc[tag].opcode == DESC_OP_FIRST_PASS) seen[SEEN_CACHE_HIT]++;
    end else begin
      ref_s0[tag] = 0;
      ref_t[tag]  = 0;
    end
    ref_first[tag]       = job_desc[tag].opcode == DESC_OP_FIRST_PASS;
    ref_stage[tag]       = ref_s0[tag];
    ref_expect[tag]      = EXP_ISSUE;
    ref_decodes[tag]     = 0;
    ref_parity[tag]      = 1'b0;
    ref_fault[tag]       = 1'b0;
    ref_recover[tag]     = 1'b0;
    ref_requeue[tag]     = 1'b0;
    ref_fp_ran[tag]      = 1'b0;
    ref_fp_decoded[tag]  = 1'b0;
    ref_iters[tag]       = 0;
    ref_last_stage[tag]  = 0;
    ref_stopped[tag]     = 1'b0;
    ref_raise[tag]       = 0;
    job_handouts[tag]    = 0;
    job_fp_handouts[tag] = 0;
    job_fp_starts[tag]   = 0;
    job_records[tag]     = 0;
  endtask

  // Result of a hand-out, as the engine gives it back
  task automatic ref_result(input int tag, input int outcome, input int iterations);
    if (ref_expect[tag] != EXP_HELD) fail($sformatf("result of %s not held", tag_text(tag)));
    if (outcome == OUT_HOLD) begin
      // stopped: called back after an upset, or ended
      if (ref_recover[tag]) begin
        ref_recover[tag] = 1'b0;
        if (ref_stopped[tag]) ref_end(tag, ref_stop_status[tag]);
        else ref_expect[tag] = EXP_ISSUE;
      end else begin
        ref_end(tag, ref_stop_status[tag]);
      end
    end else if (outcome == OUT_FAULT) begin
      // a result that beat the stop of a recovery counts as it is
      ref_recover[tag] = 1'b0;
      if (ref_first[tag] && ref_fault[tag]) seen[SEEN_FAULT_TWICE]++;
      else if (ref_first[tag]) seen[SEEN_FAULT_ONCE]++;
      if (ref_fault[tag] || ref_stopped[tag]) begin
        ref_end(tag, ST_CTRL_FAULT);
      end else begin
        ref_fault[tag]   = 1'b1;
        ref_requeue[tag] = 1'b1;
        ref_expect[tag]  = EXP_READY;
      end
    end else if (outcome == OUT_PARITY) begin
      ref_recover[tag] = 1'b0;
      if (ref_first[tag] && ref_parity[tag]) seen[SEEN_PARITY_TWICE]++;
      else if (ref_first[tag]) seen[SEEN_PARITY_ONCE]++;
      if (ref_stopped[tag]) begin
        ref_end(tag, ref_stop_status[tag]);
      end else if (ref_parity[tag]) begin
        ref_end(tag, ST_BUF_PARITY);
      end else begin
        ref_parity[tag] = 1'b1;
        ref_expect[tag] = EXP_ISSUE;
      end
    end else if (ref_first[tag]) begin
      ref_recover[tag] = 1'b0;
      ref_fp_ran[tag]  = 1'b1;
      if (outcome == OUT_FAIL || outcome == OUT_UNUSABLE) begin
        seen[outcome==OUT_FAIL?SEEN_CAP : SEEN_UNUSABLE]++;
        ref_walk(tag);
      end else begin
        ref_pending[tag]       = outcome;
        ref_pending_iters[tag] = iterations;
        ref_expect[tag]        = EXP_VERDICT;
      end
    end else begin
      ref_recover[tag] = 1'b0;
      ref_decodes[tag]++;
      ref_last_stage[tag] = ref_stage[tag];
      ref_iters[tag]      = iterations;
      if (outcome == OUT_FAIL || outcome == OUT_UNUSABLE) begin
        ref_next_stage(tag, ST_UNCORRECTABLE);
      end else begin
        ref_pending[tag] = outcome;
        ref_expect[tag]  = EXP_VERDICT;
      end
    end
  endtask

  task automatic ref_verdict(input int tag);
    lsh_stage_t entry;
    if (ref_expect[tag] != EXP_VERDICT) fail($sformatf("verdict of %s", tag_text(tag)));
    if (ref_first[tag]) begin
      case (ref_pending[tag])
        OUT_OK, OUT_DMA: begin
          // a matching CRC ends the job, stopped or not
          ref_fp_decoded[tag] = 1'b1;
          ref_iters[tag]      = ref_pending_iters[tag];
          ref_status[tag]     = ref_pending[tag] == OUT_OK ? ST_OK : ST_DMA_ERROR;
          ref_expect[tag]     = EXP_END;
          if (!ref_stopped[tag]) seen[ref_pending[tag]==OUT_OK?SEEN_OK : SEEN_DMA]++;
        end
        default: begin
          seen[SEEN_CRC]++;
          ref_walk(tag);
        end
      endcase
    end else begin
      case (ref_pending[tag])
        OUT_OK: begin
          // the engine model's histogram always leans to the upper bin
          entry = stage_entry(job_bank[tag], int'(job_desc[tag].page_type), ref_stage[tag]);
          ref_raise[tag] = entry.strobe_code != 0 ? int'(entry.step) : 0;
          ref_status[tag] = ST_OK;
          ref_expect[tag] = EXP_END;
        end
        OUT_DMA: begin
          ref_status[tag] = ST_DMA_ERROR;
          ref_expect[tag] = EXP_END;
        end
        default: ref_next_stage(tag, ST_CRC_MISMATCH);
      endcase
    end
  endtask

  // A dead phase calls a held job back once, and stops it the second time.
  task automatic ref_upset(input int tag, input bit held, input bit at_output);
    upsets++;
    if (at_output) begin
      if (ref_fault[tag]) begin
        ref_stopped[tag]     = 1'b1;
        ref_stop_status[tag] = ST_CTRL_FAULT;
      end
      ref_fault[tag] = 1'b1;
    end else if (held) begin
      if (ref_fault[tag]) begin
        ref_stopped[tag]     = 1'b1;
        ref_stop_status[tag] = ST_CTRL_FAULT;
      end else begin
        ref_fault[tag]   = 1'b1;
        ref_recover[tag] = 1'b1;
      end
    end else if (ref_fault[tag]) begin
      ref_end(tag, ST_CTRL_FAULT);
    end else begin
      ref_fault[tag]  = 1'b1;
      ref_expect[tag] = EXP_ISSUE;
    end
  endtask

  task automatic ref_stop(input int tag, input lsh_status_e status);
    if (ref_expect[tag] == EXP_END || ref_stopped[tag]) return;
    ref_stopped[tag]     = 1'b1;
    ref_stop_status[tag] = status;
    if (ref_expect[tag] == EXP_ISSUE || ref_expect[tag] == EXP_READY) ref_end(tag, status);
  endtask

  // reference cache update when the record goes out
  task automatic retire_job(input int tag);
    int key;
    key = job_key[tag];
    if (ref_status[tag] == ST_OK && !ref_fp_decoded[tag]) begin
      cache_valid[key]  = 1'b1;
      cache_stage[key]  = ref_last_stage[tag];
      cache_offset[key] = sat8(ref_t[tag] + ref_raise[tag]);
    end else if (ref_status[tag] == ST_UNCORRECTABLE || ref_status[tag] == ST_CRC_MISMATCH) begin
      cache_valid[key] = 1'b0;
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

  packet_t                 packets    [        $];
  logic    [SENSE_EPOCH_W-1:0] slot_epoch [NUM_SLOTS];
  bit                      epoch_known[NUM_SLOTS];
  logic    [SENSE_EPOCH_W-1:0] exp_epoch  [NUM_SLOTS];
  logic    [NUM_READ_KINDS-1:0] exp_mask   [NUM_SLOTS];
  bit                      exp_valid  [NUM_SLOTS];
  int                      exp_returns[NUM_SLOTS];
  int                      next_strobe[NUM_SLOTS];

  task automatic check_expectation(input lsh_expect_t expectation);
    int                         slot;
    int                         tag;
    lsh_stage_t                 entry;
    logic       [NUM_READ_KINDS-1:0] mask;
    slot = int'(expectation.jid.slot);
    tag  = slot_job[slot];
    if (expectation.strobe_mask == '0) begin
      exp_valid[slot] = 1'b0;
      return;
    end
    if (!slot_busy[slot]) fail("stage start in a free slot");
    if (ref_expect[tag] != EXP_ISSUE)
      fail($sformatf("unexpected stage start of %s", tag_text(tag)));
    if (epoch_known[slot] && expectation.jid.epoch != slot_epoch[slot] + 1'b1) begin
      fail($sformatf("epoch of %s does not advance by one", tag_text(tag)));
    end
    entry = stage_entry(job_bank[tag], int'(job_desc[tag].page_type), ref_stage[tag]);
    mask  = ref_first[tag] ? NUM_READ_KINDS'(1)
                           : NUM_READ_KINDS'((1 << (2 * int'(entry.strobe_code) + 1)) - 1);
    // The neighbor table is left at zero, so every walk neighbor stage reads
    // its own page as the aggressor. Stage F never reads a neighbor.
    mask[NEIGHBOR_STROBE] = !ref_first[tag] && entry.neighbor;
    if (ref_first[tag] && entry.neighbor) fp_neighbor_starts++;
    if (expectation.strobe_mask != mask || expectation.neighbor_preset) begin
      fail($sformatf(
           "strobe mask %b of %s, expected %b", expectation.strobe_mask, tag_text(tag), mask));
    end
    if (ref_first[tag]) job_fp_starts[tag]++;
    slot_epoch[slot]  = expectation.jid.epoch;
    epoch_known[slot] = 1'b1;
    exp_valid[slot]   = 1'b1;
    exp_epoch[slot]   = expectation.jid.epoch;
    exp_mask[slot]    = expectation.strobe_mask;
    exp_returns[slot] = 0;
    next_strobe[slot] = 0;
    ref_expect[tag]   = EXP_READY;
  endtask

  task automatic check_command(input lsh_rcmd_t command, input lsh_sense_id_t tid);
    int         slot;
    int         tag;
    lsh_stage_t entry;
    int         expected;
    slot = int'(tid.slot);
    tag  = slot_job[slot];
    if (!slot_busy[slot]) fail("read command for a free slot");
    entry = stage_entry(job_bank[tag], int'(job_desc[tag].page_type), ref_stage[tag]);
    expected = sat8(
        int'($signed(
            entry.offset
        )) + ref_t[tag] + strobe_delta(
            int'(command.strobe), int'(entry.step))
    );
    if (command.strobe == NEIGHBOR_STROBE) begin
      if (ref_first[tag] || !entry.neighbor || next_strobe[slot] != 2 * int'(entry.strobe_code) + 1
          || tid.epoch != exp_epoch[slot]) begin
        fail($sformatf("neighbor read order of %s", tag_text(tag)));
      end
      if (command.block != job_desc[tag].block || command.channel != job_desc[tag].channel
          || command.die != job_desc[tag].die || command.page_type != entry.neighbor_page_type
          || command.page != job_desc[tag].page || command.codeword != job_desc[tag].codeword
          || command.offset != '0) begin
        fail($sformatf("neighbor read of %s", tag_text(tag)));
      end
      neighbor_reads++;
      next_strobe[slot] = NEIGHBOR_STROBE + 1;
      return;
    end
    if (ref_first[tag] && int'($signed(entry.offset)) + ref_t[tag] > 127) seen[SEEN_SATURATE]++;
    if (command.block != job_desc[tag].block || command.channel != job_desc[tag].channel
        || command.die != job_desc[tag].die || command.page_type != job_desc[tag].page_type
        || command.page != job_desc[tag].page || command.codeword != job_desc[tag].codeword) begin
      fail($sformatf("read command address of %s", tag_text(tag)));
    end
    if (int'(command.strobe) != next_strobe[slot] || tid.epoch != exp_epoch[slot]) begin
      fail($sformatf("read command order of %s", tag_text(tag)));
    end
    if (int'($signed(command.offset)) != expected) begin
      fail($sformatf(
           "%s strobe %0d offset %0d, expected %0d (t %0d)",
           tag_text(
               tag
           ),
           command.strobe,
           $signed(
               command.offset
           ),
           expected,
           ref_t[tag]
           ));
    end
    next_strobe[slot]++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_CHANNEL);
    if (!rst_n) m_axis_rcmd_tready <= 1'b0;
    else m_axis_rcmd_tready <= $urandom_range(99) < 75;
  end

  always @(posedge clk) begin
    seed_stream(STREAM_PACKET);
    if (rst_n && retry_assembler_expect_valid) check_expectation(retry_assembler_expect);
    if (rst_n && m_axis_rcmd_tvalid && m_axis_rcmd_tready) begin
      lsh_rcmd_t     command;
      lsh_sense_id_t command_tid;
      packet_t       packet;
      int            tag;
      command     = lsh_rcmd_t'(m_axis_rcmd_tdata);
      command_tid = lsh_sense_id_t'(m_axis_rcmd_tid);
      check_command(command, command_tid);
      tag           = slot_job[command_tid.slot];
      packet.jid    = command_tid;
      packet.strobe = int'(command.strobe);
      packet.due    = cycle + int'($urandom_range(4, 60));
      if (job_hold_read[tag] != 0) begin
        packet.due = cycle + job_hold_read[tag];
        job_hold_read[tag] = 0;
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
        if (packets[i].due <= cycle && (best < 0 || packets[i].due < packets[best].due)) best = i;
      end
      if (best >= 0) begin
        packet_t packet;
        int      slot;
        int      tag;
        packet = packets[best];
        packets.delete(best);
        slot = int'(packet.jid.slot);
        tag  = slot_job[slot];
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
            assembler_retry_done.error <= job_sense_error[tag];
            assembler_retry_done.fault <= 1'b0;
            if (job_sense_error[tag]) begin
              job_sense_error[tag] = 1'b0;
              ref_end(tag, ST_SENSE_ERROR);
              seen[SEEN_SENSE_ERROR]++;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scheduler, engines and first-pass engine
  // ===========================================================================

  // The scheduler keeps the min-sum and first-pass ready lists apart, and a
  // first-pass job sent again after a fault goes to the head of its list.
  typedef struct {
    bit           busy;
    bit           presented;
    bit           stopped;
    int           due;
    int           tag;
    int           outcome;
    int           iterations;
    lsh_job_ctx_t ctx;
  } decoder_t;

  lsh_job_ctx_t walk_list           [        $];
  lsh_job_ctx_t first_list          [        $];
  decoder_t     decoders            [ENGINES+1];
  bit           first_park;
  bit           drop_pending;
  int           drop_slot;
  int           bf_hold_verdict_tag;

  typedef struct {
    int       due;
    lsh_jid_t jid;
    int       tag;
    int       outcome;
  } verdict_t;

  verdict_t verdicts[$];

  function automatic int take_outcome(input int tag);
    int outcome;
    outcome = job_handouts[tag] < job_script_len[tag] ? job_script[tag][job_handouts[tag]] : OUT_OK;
    job_handouts[tag]++;
    return outcome;
  endfunction

  function automatic int iterations_of(input int outcome, input bit first);
    if (outcome == OUT_UNUSABLE) return 0;
    if (outcome == OUT_FAIL)
      return first ? int'($urandom_range(1, 32)) : int'($urandom_range(4, 32));
    return first ? int'($urandom_range(0, 32)) : int'($urandom_range(1, 32));
  endfunction

  function automatic lsh_dec_result_t make_result(input decoder_t decoder, input bit first);
    lsh_dec_result_t result;
    lsh_stage_t      entry;
    int              code;
    result            = '0;
    result.jid        = decoder.ctx.jid;
    result.iterations = ITER_W'(decoder.iterations);
    result.cycles     = CYCLE_W'($urandom_range(100, 5000));
    case (decoder.outcome)
      OUT_OK, OUT_CRC, OUT_DMA: result.converged = 1'b1;
      OUT_PARITY: result.parity_error = 1'b1;
      OUT_FAULT: result.fault = 1'b1;
      OUT_HOLD: result.aborted = 1'b1;
      default: result.converged = 1'b0;
    endcase
    if (decoder.stopped) begin
      result         = '0;
      result.jid     = decoder.ctx.jid;
      result.aborted = 1'b1;
    end
    if (!first && result.converged) begin
      // the upper bin of the hard-read level is the fuller one
      entry = stage_entry(job_bank[decoder.tag], int'(job_desc[decoder.tag].page_type),
                          ref_stage[decoder.tag]);
      code = int'(entry.strobe_code);
      for (int b = 0; b < NUM_BINS; b++) result.histogram[b] = HIST_W'($urandom_range(0, 3000));
      result.histogram[code+1] = result.histogram[code] + HIST_W'($urandom_range(1, 40));
      // and stays so when a neighbor stage folds in the bins of neighbor bit 1
      if (entry.neighbor) begin
        result.histogram[code+5] = result.histogram[code+4] + HIST_W'($urandom_range(0, 40));
      end
    end
    return result;
  endfunction

  function automatic bit on_list(input int slot);
    foreach (walk_list[i]) if (int'(walk_list[i].jid.slot) == slot) return 1'b1;
    foreach (first_list[i]) if (int'(first_list[i].jid.slot) == slot) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_ENGINE);
    if (!rst_n) begin
      for (int u = 0; u <= ENGINES; u++) decoders[u].busy = 1'b0;
      for (int e = 0; e < ENGINES; e++) begin
        engine_retry_result_valid[e] <= 1'b0;
        engine_retry_result[e]       <= '0;
      end
      bf_retry_result_valid  <= 1'b0;
      bf_retry_result        <= '0;
      sched_retry_drop_valid <= 1'b0;
      sched_retry_drop_slot  <= '0;
      drop_pending = 1'b0;
    end else begin
      // results taken
      for (int u = 0; u <= ENGINES; u++) begin
        bit taken;
        taken = u < ENGINES ? engine_retry_result_valid[u] && retry_engine_result_ready[u]
                            : bf_retry_result_valid && retry_bf_result_ready;
        if (taken) begin
          int tag;
          int outcome;
          tag     = decoders[u].tag;
          outcome = decoders[u].stopped ? OUT_HOLD : decoders[u].outcome;
          ref_result(tag, outcome, decoders[u].iterations);
          if (outcome == OUT_OK || outcome == OUT_CRC || outcome == OUT_DMA) begin
            verdict_t verdict;
            verdict.due = job_hold_verdict[tag] ? cycle + 200 : cycle + int'($urandom_range(4, 30));
            verdict.jid = decoders[u].ctx.jid;
            verdict.tag = tag;
            verdict.outcome = outcome;
            verdicts.push_back(verdict);
          end
          decoders[u].busy = 1'b0;
          if (u < ENGINES) engine_retry_result_valid[u] <= 1'b0;
          else bf_retry_result_valid <= 1'b0;
        end
      end

      // ready messages
      if (retry_sched_ready_valid) begin
        int tag;
        tag = slot_job[retry_sched_ready.jid.slot];
        if (ref_expect[tag] != EXP_READY) fail($sformatf("unexpected ready of %s", tag_text(tag)));
        if (retry_sched_ready.first_pass != ref_first[tag]) begin
          fail($sformatf(
               "ready of %s with first_pass %0d", tag_text(tag), retry_sched_ready.first_pass));
        end
        if (retry_sched_ready.queue != job_desc[tag].queue
            || retry_sched_ready.profile != job_desc[tag].profile
            || retry_sched_ready.bank != job_bank[tag][0]
            || retry_sched_ready.dest_addr != job_desc[tag].dest_addr) begin
          fail($sformatf("ready context of %s", tag_text(tag)));
        end
        ref_expect[tag] = EXP_HELD;
        if (retry_sched_ready.first_pass) begin
          job_fp_handouts[tag]++;
          if (ref_requeue[tag]) first_list.push_front(retry_sched_ready);
          else first_list.push_back(retry_sched_ready);
        end else begin
          walk_list.push_back(retry_sched_ready);
        end
        ref_requeue[tag] = 1'b0;
      end

      // stops: listed jobs are dropped, the engines stop their own
      sched_retry_drop_valid <= 1'b0;
      if (drop_pending) begin
        int tag;
        tag = slot_job[drop_slot];
        sched_retry_drop_valid <= 1'b1;
        sched_retry_drop_slot  <= SLOT_W'(drop_slot);
        ref_result(tag, OUT_HOLD, 0);
        drop_pending = 1'b0;
      end
      if (retry_sched_stop_valid && on_list(int'(retry_sched_stop_slot))) begin
        for (int i = walk_list.size() - 1; i >= 0; i--) begin
          if (walk_list[i].jid.slot == retry_sched_stop_slot) walk_list.delete(i);
        end
        for (int i = first_list.size() - 1; i >= 0; i--) begin
          if (first_list[i].jid.slot == retry_sched_stop_slot) first_list.delete(i);
        end
        drop_pending = 1'b1;
        drop_slot    = int'(retry_sched_stop_slot);
      end
      if (retry_engine_stop_valid) begin
        for (int u = 0; u <= ENGINES; u++) begin
          if (decoders[u].busy && !decoders[u].presented && decoders[u].ctx.jid == retry_engine_stop_jid) begin
            decoders[u].stopped = 1'b1;
            decoders[u].due     = cycle + 2;
          end
        end
      end

      // dispatch and results
      for (int u = 0; u <= ENGINES; u++) begin
        bit first;
        first = u == ENGINES;
        if (!decoders[u].busy && (first ? first_list.size() != 0 && !first_park
                                     : walk_list.size() != 0)) begin
          lsh_job_ctx_t ctx;
          ctx = first ? first_list.pop_front() : walk_list.pop_front();
          if (ctx.first_pass != first) fail("job on the wrong engine kind");
          decoders[u].busy = 1'b1;
          decoders[u].presented = 1'b0;
          decoders[u].stopped = 1'b0;
          decoders[u].ctx = ctx;
          decoders[u].tag = slot_job[ctx.jid.slot];
          decoders[u].outcome = take_outcome(decoders[u].tag);
          decoders[u].iterations = iterations_of(decoders[u].outcome, first);
          decoders[u].due        = decoders[u].outcome == OUT_HOLD ? cycle + 1_000_000
                                                             : cycle + int'($urandom_range(3, 40));
        end else if (decoders[u].busy && !decoders[u].presented && cycle >= decoders[u].due) begin
          decoders[u].presented = 1'b1;
          if (first) begin
            bf_retry_result_valid <= 1'b1;
            bf_retry_result       <= make_result(decoders[u], 1'b1);
          end else begin
            engine_retry_result_valid[u] <= 1'b1;
            engine_retry_result[u]       <= make_result(decoders[u], 1'b0);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output: verdicts and records
  // ===========================================================================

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
      int best;
      output_retry_verdict_valid  <= 1'b0;
      output_retry_end_done_valid <= 1'b0;
      best = -1;
      foreach (verdicts[i]) begin
        if (verdicts[i].due <= cycle && (best < 0 || verdicts[i].due < verdicts[best].due))
          best = i;
      end
      if (best >= 0) begin
        verdict_t verdict;
        verdict = verdicts[best];
        verdicts.delete(best);
        output_retry_verdict_valid <= 1'b1;
        output_retry_verdict.jid   <= verdict.jid;
        case (verdict.outcome)
          OUT_OK:  output_retry_verdict.verdict <= VERDICT_OK;
          OUT_DMA: output_retry_verdict.verdict <= VERDICT_DMA;
          default: output_retry_verdict.verdict <= VERDICT_CRC;
        endcase
        ref_verdict(verdict.tag);
      end
      if (retry_output_end_valid && retry_output_end_ready) begin
        check_record(retry_output_end);
        record_pending <= 1'b1;
        record_due     <= cycle + int'($urandom_range(2, 10));
        record_slot    <= int'(retry_output_end.jid.slot);
      end
      retry_output_end_ready <= !record_pending
          && !(retry_output_end_valid && retry_output_end_ready) && $urandom_range(
          99
      ) < 60;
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
    // A stopped job ends wherever the stop found it.
    if (ref_stopped[tag] && ref_expect[tag] != EXP_END) begin
      ref_status[tag] = ref_stop_status[tag];
      ref_expect[tag] = EXP_END;
    end
    if (ref_expect[tag] != EXP_END) fail($sformatf("early record of %s", tag_text(tag)));
    if (record.status != ref_status[tag] || int'(record.decodes) != ref_decodes[tag]
        || int'(record.stage) != ref_last_stage[tag] || int'(record.iterations) != ref_iters[tag]
        || record.stalls != '0 || record.fp_ran != ref_fp_ran[tag]
        || record.fp_decoded != ref_fp_decoded[tag] || record.queue != job_desc[tag].queue) begin
      fail($sformatf(
           "job %0d record status %0d decodes %0d stage %0d iters %0d fp %0d%0d, expected %0d %0d %0d %0d %0d%0d",
           tag,
           record.status,
           record.decodes,
           record.stage,
           record.iterations,
           record.fp_ran,
           record.fp_decoded,
           ref_status[tag],
           ref_decodes[tag],
           ref_last_stage[tag],
           ref_iters[tag],
           ref_fp_ran[tag],
           ref_fp_decoded[tag]
           ));
    end
    if (job_fp_handouts[tag] > 3 || job_fp_starts[tag] > 3) fail("first pass repeated too often");
    if (job_fp_handouts[tag] == 3) seen[SEEN_THREE_HANDOUTS]++;
    retire_job(tag);
  endtask

  // slot releases and events
  always @(posedge clk) begin
    if (rst_n && retry_sched_release_valid) begin
      int slot;
      slot = int'(retry_sched_release_slot);
      if (!slot_busy[slot]) fail("release of a free slot");
      if (job_records[slot_job[slot]] != 1) fail("release before the record");
      slot_busy[slot] = 1'b0;
      key_busy[job_key[slot_job[slot]]] = 1'b0;
      inflight--;
    end
    if (rst_n && retry_regs_event_valid) begin
      if (retry_regs_event.unit != UNIT_RETRY) fail("event unit");
      case (retry_regs_event.code)
        EV_FSM_ILLEGAL: fsm_events++;
        EV_WATCHDOG:    watchdog_events++;
        default:        fail($sformatf("unexpected event %0d", retry_regs_event.code));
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

  function automatic int draw_outcome(input bit first);
    int roll;
    roll = int'($urandom_range(99));
    if (first) begin
      if (roll < 30) return OUT_OK;
      if (roll < 35) return OUT_DMA;
      if (roll < 55) return OUT_FAIL;
      if (roll < 62) return OUT_UNUSABLE;
      if (roll < 75) return OUT_CRC;
      if (roll < 88) return OUT_PARITY;
      return OUT_FAULT;
    end
    if (roll < 40) return OUT_FAIL;
    if (roll < 55) return OUT_CRC;
    if (roll < 80) return OUT_OK;
    if (roll < 85) return OUT_DMA;
    if (roll < 93) return OUT_PARITY;
    return OUT_FAULT;
  endfunction

  // A job with its hand-out script, random past the scripted part
  task automatic admit(input int tag, input int key, input int opcode, input int script[$]);
    int slot;
    slot = -1;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) if (!slot_busy[s]) slot = s;
    if (slot < 0) fail("no free slot");
    job_desc[tag]           = keys[key];
    job_desc[tag].opcode    = 4'(opcode);
    job_desc[tag].tag       = TAG_W'(tag);
    job_desc[tag].page      = 12'($urandom);
    job_desc[tag].codeword  = 4'($urandom);
    job_desc[tag].queue     = QUEUE_W'($urandom_range(NUM_QUEUES - 1));
    job_desc[tag].profile   = PROFILE_W'($urandom);
    job_desc[tag].dest_addr = {35'($urandom), 5'b0};
    job_key[tag]            = key;
    job_bank[tag]           = keys[key].page_type == 3 ? int'($urandom_range(1)) : 0;
    job_slot[tag]           = slot;
    foreach (script[i]) job_script[tag][i] = script[i];
    job_script_len[tag] = script.size();
    for (int i = script.size(); i < MAX_HANDOUTS; i++) begin
      job_script[tag][i] = draw_outcome(i == 0 && opcode == int'(DESC_OP_FIRST_PASS));
    end
    job_script_len[tag] = MAX_HANDOUTS;
    ref_admit(tag);
    slot_busy[slot] = 1'b1;
    slot_job[slot]  = tag;
    key_busy[key]   = 1'b1;
    inflight++;
    @(posedge clk);
    sched_retry_admit_valid <= 1'b1;
    sched_retry_admit.slot  <= SLOT_W'(slot);
    sched_retry_admit.bank  <= job_bank[tag][0];
    sched_retry_admit.desc  <= job_desc[tag];
    @(posedge clk);
    sched_retry_admit_valid <= 1'b0;
  endtask

  task automatic drain();
    while (inflight != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic run_one(input int tag, input int key, input int opcode, input int script[$]);
    admit(tag, key, opcode, script);
    drain();
  endtask

  task automatic abort_queue(input int tag);
    @(negedge clk);
    ref_stop(tag, ST_ABORTED);
    sched_retry_abort = NUM_QUEUES'(1) << job_desc[tag].queue;
    @(negedge clk);
    sched_retry_abort = '0;
  endtask

  // Dead phase written between clock edges, as an upset would leave it
  task automatic upset_phase(input int tag);
    logic [lsh_retry_pkg::PHASE_W-1:0] phase;
    int slot;
    slot = job_slot[tag];
    phase = u_retry.slot_q[slot].phase;
    u_retry.slot_q[slot].phase = phase | {phase[lsh_retry_pkg::PHASE_W-2:0],
                                          phase[lsh_retry_pkg::PHASE_W-1]};
  endtask

  // One copy of the first-pass flag inverted, the flag itself for copy -1
  task automatic upset_first_pass(input int tag, input int copy);
    int slot;
    slot = job_slot[tag];
    if (copy < 0) begin
      u_retry.slot_q[slot].first_pass = !u_retry.slot_q[slot].first_pass;
    end else begin
      u_retry.slot_q[slot].first_pass_copy[copy] = !u_retry.slot_q[slot].first_pass_copy[copy];
    end
  endtask

  task automatic wait_phase(input int tag, input logic [lsh_retry_pkg::PHASE_W-1:0] phase);
    int limit;
    limit = cycle + 20000;
    do @(negedge clk); while (u_retry.slot_q[job_slot[tag]].phase != phase && cycle < limit);
    if (cycle >= limit) fail($sformatf("%s never reached phase %b", tag_text(tag), phase));
  endtask

  // unit holding a job on hold, if any
  function automatic bit unit_holds(input int tag);
    for (int u = 0; u <= ENGINES; u++) begin
      if (decoders[u].busy && decoders[u].tag == tag && decoders[u].outcome == OUT_HOLD
          && !decoders[u].stopped) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_held(input int tag, input int handouts);
    int limit;
    limit = cycle + 20000;
    do @(negedge clk); while (!(unit_holds(tag) && job_handouts[tag] >= handouts) && cycle < limit);
    if (cycle >= limit) fail($sformatf("%s never held", tag_text(tag)));
    repeat (5) @(negedge clk);
  endtask

  // ===========================================================================
  // Upsets under mixed traffic
  // ===========================================================================

  // With +upsets a slot phase is upset now and then, only where the
  // reference can tell the job's holder: a sensing stage with its reads
  // still out, a held decode far from its result, or a verdict far off.
  localparam int UPSET_GAP = 100;
  localparam int UPSET_MARGIN = 10;

  int random_upsets;
  int random_first_upsets[3];
  int upsets_wanted;
  bit upsets_on;
  bit flag_upsets;

  function automatic bit reads_far(input int slot);
    bit found;
    found = 1'b0;
    foreach (packets[i]) begin
      if (int'(packets[i].jid.slot) == slot && packets[i].jid.epoch == exp_epoch[slot]) begin
        if (packets[i].due < cycle + UPSET_MARGIN) return 1'b0;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic bit decode_far(input int tag);
    for (int u = 0; u <= ENGINES; u++) begin
      if (decoders[u].busy && decoders[u].tag == tag) begin
        return !decoders[u].presented && !decoders[u].stopped
            && decoders[u].due >= cycle + UPSET_MARGIN;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit verdict_far(input int tag);
    foreach (verdicts[i]) begin
      if (verdicts[i].tag == tag) return verdicts[i].due >= cycle + UPSET_MARGIN;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n && upsets_on && cycle % UPSET_GAP == 0) begin
      int slot;
      int tag;
      logic [lsh_retry_pkg::PHASE_W-1:0] phase;
      int busy[$];
      for (int b = 0; b < NUM_SLOTS; b++) if (slot_busy[b]) busy.push_back(b);
      slot  = busy.size() == 0 ? 0 : busy[$urandom_range(busy.size()-1)];
      tag   = slot_job[slot];
      phase = u_retry.slot_q[slot].phase;
      if (slot_busy[slot] && !ref_stopped[tag] && !ref_recover[tag]) begin
        if (ref_expect[tag] == EXP_READY && phase == lsh_retry_pkg::PH_SENSE && reads_far(
                slot
            )) begin
          upset_phase(tag);
          if (ref_first[tag]) random_first_upsets[0]++;
          ref_upset(tag, 1'b0, 1'b0);
          random_upsets++;
        end else if (ref_expect[tag] == EXP_HELD && phase == lsh_retry_pkg::PH_QUEUED && decode_far(
                tag
            )) begin
          upset_phase(tag);
          if (ref_first[tag]) random_first_upsets[1]++;
          ref_upset(tag, 1'b1, 1'b0);
          random_upsets++;
        end else if (ref_expect[tag] == EXP_VERDICT && phase == lsh_retry_pkg::PH_VERDICT
                     && verdict_far(
                tag
            )) begin
          upset_phase(tag);
          if (ref_first[tag]) random_first_upsets[2]++;
          ref_upset(tag, 1'b0, 1'b1);
          random_upsets++;
        end
      end
    end
  end

  localparam int FIRST = int'(DESC_OP_FIRST_PASS);
  localparam int WALK = int'(DESC_OP_RECOVER);

  initial begin
    int tag;
    int key;
    int events_expected;
    int script[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 300;
    if (!$value$plusargs("neighbor=%d", neighbor)) neighbor = 0;
    fp_neighbor_starts = 0;
    neighbor_reads     = 0;
    if (num_jobs > MAX_JOBS) fail($sformatf("at most %0d jobs", MAX_JOBS));
    if (!$value$plusargs("upsets=%d", upsets_wanted)) upsets_wanted = 0;
    flag_upsets = $test$plusargs("flag_upsets");
    upsets_on     = 1'b0;
    random_upsets = 0;
    for (int k = 0; k < 3; k++) random_first_upsets[k] = 0;
    void'($urandom(seed));

    rst_n                   = 1'b0;
    regs_all_tbl_wr_valid   = 1'b0;
    regs_all_tbl_wr         = '0;
    regs_retry_watchdog     = '0;
    regs_retry_commit       = 1'b0;
    sched_retry_admit_valid = 1'b0;
    sched_retry_admit       = '0;
    sched_retry_abort       = '0;
    first_park              = 1'b0;
    inflight                = 0;
    records_seen            = 0;
    fsm_events              = 0;
    watchdog_events         = 0;
    upsets                  = 0;
    for (int i = 0; i < NUM_SEEN; i++) seen[i] = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_busy[s]   = 1'b0;
      exp_valid[s]   = 1'b0;
      epoch_known[s] = 1'b0;
    end
    for (int t = 0; t < MAX_JOBS; t++) begin
      job_hold_read[t]    = 0;
      job_sense_error[t]  = 1'b0;
      job_hold_verdict[t] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Tables: page type 1 has large offsets and steps so that stage F's
    // offset saturates after a raise, page type 3 differs by bank.
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
        case (p)
          0: table_length[b][p] = 4;
          1: table_length[b][p] = 3;
          2: table_length[b][p] = 1;
          default: table_length[b][p] = b == 0 ? 6 : 2;
        endcase
        table_write(TBL_RETRY_LEN, b, p, table_length[b][p]);
        for (int s = 0; s < MAX_STAGES; s++) begin
          retry_table[b][p][s] = lsh_stage_t'($urandom & 32'h0000_FFFF);
          if (p == 1) begin
            retry_table[b][p][s].strobe_code = 2'($urandom_range(1, 3));
            retry_table[b][p][s].step        = 4'($urandom_range(12, 15));
            retry_table[b][p][s].offset      = 8'($urandom_range(118, 127));
          end
          if (neighbor != 0 && $urandom_range(1) == 1) begin
            retry_table[b][p][s].neighbor           = 1'b1;
            retry_table[b][p][s].neighbor_page_type = PTYPE_W'($urandom);
            retry_table[b][p][s].strobe_code[1]     = 1'b0;
            if (p == 1) retry_table[b][p][s].strobe_code = 2'd1;
          end
          table_write(TBL_RETRY, b, 16 * p + s, int'(retry_table[b][p][s]));
        end
        for (int n = 0; n < NUM_PAGE_TYPES && neighbor != 0; n++) begin
          table_write(TBL_NEIGHBOR, b, 4 * p + n, 0);
        end
      end
    end
    make_keys();
    tag = 0;

    // -------------------------------------------------------------------------
    // Outcomes of the first pass
    // -------------------------------------------------------------------------

    run_one(tag++, 0, FIRST, '{OUT_OK});
    run_one(tag++, 0, FIRST, '{OUT_DMA});
    run_one(tag++, 0, FIRST, '{OUT_FAIL, OUT_FAIL, OUT_OK});
    run_one(tag++, 2, FIRST, '{OUT_UNUSABLE, OUT_CRC});
    run_one(tag++, 4, FIRST, '{OUT_CRC, OUT_OK});
    run_one(tag++, 8, FIRST, '{OUT_CRC, OUT_FAIL, OUT_FAIL, OUT_FAIL, OUT_FAIL});

    // parity errors on the first-pass load, once and twice, and once in
    // each part of the job
    run_one(tag++, 0, FIRST, '{OUT_PARITY, OUT_OK});
    run_one(tag++, 0, FIRST, '{OUT_PARITY, OUT_PARITY});
    run_one(tag++, 4, FIRST, '{OUT_PARITY, OUT_FAIL, OUT_PARITY});

    // faults on a first-pass decode, once and twice, and a fault after a
    // parity error, which hands the first pass out a third time
    run_one(tag++, 0, FIRST, '{OUT_FAULT, OUT_OK});
    run_one(tag++, 0, FIRST, '{OUT_FAULT, OUT_FAULT});
    run_one(tag++, 4, FIRST, '{OUT_FAULT, OUT_FAIL, OUT_FAULT});
    run_one(tag++, 8, FIRST, '{OUT_PARITY, OUT_FAULT, OUT_CRC, OUT_OK});

    // a sense error on stage F's read
    job_sense_error[tag] = 1'b1;
    run_one(tag++, 0, FIRST, '{OUT_OK});

    // -------------------------------------------------------------------------
    // Abort and watchdog in stage F and during the first-pass decode
    // -------------------------------------------------------------------------

    job_hold_read[tag] = HOLD_CYCLES;
    admit(tag, 0, FIRST, '{OUT_OK});
    wait_phase(tag, lsh_retry_pkg::PH_SENSE);
    repeat (20) @(negedge clk);
    abort_queue(tag);
    tag++;
    drain();
    seen[SEEN_ABORT_SENSE]++;

    admit(tag, 0, FIRST, '{OUT_HOLD});
    wait_held(tag, 1);
    abort_queue(tag);
    tag++;
    drain();
    seen[SEEN_ABORT_DECODE]++;

    admit(tag, 4, FIRST, '{OUT_FAIL, OUT_HOLD});
    wait_held(tag, 1);
    abort_queue(tag);
    tag++;
    drain();

    events_expected = watchdog_events + 1;
    regs_retry_watchdog <= 32'(WATCHDOG_CYCLES);
    job_hold_read[tag] = HOLD_CYCLES;
    admit(tag, 0, FIRST, '{OUT_OK});
    regs_retry_watchdog <= '0;
    ref_stopped[tag]     = 1'b1;
    ref_stop_status[tag] = ST_TIMEOUT;
    tag++;
    drain();
    if (watchdog_events != events_expected) fail("no WATCHDOG event in stage F");
    seen[SEEN_TIMEOUT_SENSE]++;

    events_expected = watchdog_events + 1;
    regs_retry_watchdog <= 32'(WATCHDOG_CYCLES);
    admit(tag, 0, FIRST, '{OUT_HOLD});
    regs_retry_watchdog <= '0;
    ref_stopped[tag]     = 1'b1;
    ref_stop_status[tag] = ST_TIMEOUT;
    tag++;
    drain();
    if (watchdog_events != events_expected) fail("no WATCHDOG event in the first pass");
    seen[SEEN_TIMEOUT_DECODE]++;

    // -------------------------------------------------------------------------
    // History cache: a hit sets stage F's offset, a first-pass success
    // leaves the entry, a walk after a failed first pass writes it
    // -------------------------------------------------------------------------

    run_one(tag++, 5, WALK, '{OUT_FAIL, OUT_OK});
    if (!cache_valid[5] || cache_stage[5] != 1) fail("cache entry of the walk not set");
    run_one(tag++, 5, FIRST, '{OUT_OK});
    if (!cache_valid[5] || cache_stage[5] != 1) fail("first-pass success changed the cache");
    run_one(tag++, 5, FIRST, '{OUT_CRC, OUT_FAIL, OUT_OK});
    run_one(tag++, 5, WALK, '{OUT_OK});
    run_one(tag++, 5, FIRST, '{OUT_FAIL, OUT_FAIL, OUT_FAIL, OUT_FAIL});
    if (cache_valid[5]) fail("failed walk left the cache entry");
    run_one(tag++, 6, WALK, '{OUT_OK});
    run_one(tag++, 6, FIRST, '{OUT_OK});
    run_one(tag++, 7, WALK, '{OUT_FAIL, OUT_FAIL, OUT_FAIL, OUT_FAIL, OUT_OK});
    run_one(tag++, 7, FIRST, '{OUT_FAIL, OUT_OK});

    // -------------------------------------------------------------------------
    // Upsets of the slot phase in the first-pass phases
    // -------------------------------------------------------------------------

    // stage F sensing
    job_hold_read[tag] = 300;
    admit(tag, 0, FIRST, '{OUT_OK});
    wait_phase(tag, lsh_retry_pkg::PH_SENSE);
    repeat (10) @(negedge clk);
    upset_phase(tag);
    ref_upset(tag, 1'b0, 1'b0);
    tag++;
    drain();
    seen[SEEN_UPSET_SENSE]++;

    // listed with the scheduler
    first_park = 1'b1;
    admit(tag, 0, FIRST, '{OUT_OK});
    wait_phase(tag, lsh_retry_pkg::PH_QUEUED);
    repeat (10) @(negedge clk);
    if (!u_retry.slot_q[job_slot[tag]].engine_held) fail("listed job not held");
    upset_phase(tag);
    ref_upset(tag, 1'b1, 1'b0);
    repeat (20) @(negedge clk);
    first_park = 1'b0;
    tag++;
    drain();
    seen[SEEN_UPSET_LISTED]++;

    // decoding in the first-pass engine
    admit(tag, 0, FIRST, '{OUT_HOLD, OUT_OK});
    wait_held(tag, 1);
    upset_phase(tag);
    ref_upset(tag, 1'b1, 1'b0);
    tag++;
    drain();
    seen[SEEN_UPSET_DECODING]++;

    // waiting for the first pass's verdict
    job_hold_verdict[tag] = 1'b1;
    admit(tag, 0, FIRST, '{OUT_OK});
    wait_phase(tag, lsh_retry_pkg::PH_VERDICT);
    repeat (10) @(negedge clk);
    upset_phase(tag);
    ref_upset(tag, 1'b0, 1'b1);
    tag++;
    drain();
    seen[SEEN_UPSET_VERDICT]++;

    // twice in the first-pass engine
    admit(tag, 0, FIRST, '{OUT_HOLD, OUT_HOLD});
    wait_held(tag, 1);
    upset_phase(tag);
    ref_upset(tag, 1'b1, 1'b0);
    wait_held(tag, 2);
    upset_phase(tag);
    ref_upset(tag, 1'b1, 1'b0);
    tag++;
    drain();
    seen[SEEN_UPSET_TWICE]++;
    if (fsm_events != upsets)
      fail($sformatf("%0d FSM_ILLEGAL events for %0d upsets", fsm_events, upsets));

    // -------------------------------------------------------------------------
    // Upsets of the first-pass flag and its copies
    // -------------------------------------------------------------------------

    if (flag_upsets) begin
      // stage F sensing, flag cleared
      job_hold_read[tag] = 300;
      admit(tag, 0, FIRST, '{OUT_OK});
      wait_phase(tag, lsh_retry_pkg::PH_SENSE);
      repeat (10) @(negedge clk);
      upset_first_pass(tag, -1);
      ref_upset(tag, 1'b0, 1'b0);
      tag++;
      drain();

      // listed with the scheduler, one copy inverted
      first_park = 1'b1;
      admit(tag, 0, FIRST, '{OUT_OK});
      wait_phase(tag, lsh_retry_pkg::PH_QUEUED);
      repeat (10) @(negedge clk);
      if (!u_retry.slot_q[job_slot[tag]].engine_held) fail("listed job not held");
      upset_first_pass(tag, 0);
      ref_upset(tag, 1'b1, 1'b0);
      repeat (20) @(negedge clk);
      first_park = 1'b0;
      tag++;
      drain();

      // decoding in the first-pass engine, flag cleared
      admit(tag, 0, FIRST, '{OUT_HOLD, OUT_OK});
      wait_held(tag, 1);
      upset_first_pass(tag, -1);
      ref_upset(tag, 1'b1, 1'b0);
      tag++;
      drain();

      // waiting for the first pass's verdict, the other copy inverted
      job_hold_verdict[tag] = 1'b1;
      admit(tag, 0, FIRST, '{OUT_OK});
      wait_phase(tag, lsh_retry_pkg::PH_VERDICT);
      repeat (10) @(negedge clk);
      upset_first_pass(tag, 1);
      ref_upset(tag, 1'b0, 1'b1);
      tag++;
      drain();

      // walk decode in a min-sum engine, flag set
      admit(tag, 0, WALK, '{OUT_HOLD, OUT_OK});
      wait_held(tag, 1);
      upset_first_pass(tag, -1);
      ref_upset(tag, 1'b1, 1'b0);
      tag++;
      drain();

      if (fsm_events != upsets)
        fail($sformatf("%0d FSM_ILLEGAL events for %0d upsets", fsm_events, upsets));
    end

    // -------------------------------------------------------------------------
    // Mixed traffic of both opcodes
    // -------------------------------------------------------------------------

    upsets_on = upsets_wanted != 0;
    while (tag < num_jobs) begin
      int opcode;
      while (inflight >= MAX_INFLIGHT) @(posedge clk);
      key = int'($urandom_range(NUM_KEYS - 1));
      while (key_busy[key]) @(posedge clk);
      opcode = $urandom_range(99) < 60 ? FIRST : WALK;
      script.delete();
      admit(tag, key, opcode, script);
      tag++;
      repeat (int'($urandom_range(0, 12))) @(posedge clk);
    end
    drain();
    upsets_on = 1'b0;
    repeat (64) @(posedge clk);
    if (fsm_events != upsets) begin
      fail($sformatf("%0d FSM_ILLEGAL events for %0d upsets", fsm_events, upsets));
    end
    if (upsets_wanted != 0 && (random_first_upsets[0] == 0 || random_first_upsets[1] == 0
        || random_first_upsets[2] == 0)) begin
      fail("a first-pass phase took no upset under traffic");
    end

    $display("jobs %0d, records %0d, cycles %0d, upsets %0d (%0d under traffic)", tag,
             records_seen, cycle, upsets, random_upsets);
    $display("first-pass upsets under traffic: sensing %0d, decoding %0d, verdict %0d",
             random_first_upsets[0], random_first_upsets[1], random_first_upsets[2]);
    $display("first pass ok %0d dma %0d cap %0d unusable %0d crc %0d", seen[SEEN_OK],
             seen[SEEN_DMA], seen[SEEN_CAP], seen[SEEN_UNUSABLE], seen[SEEN_CRC]);
    $display("first pass parity %0d then %0d, fault %0d then %0d", seen[SEEN_PARITY_ONCE],
             seen[SEEN_PARITY_TWICE], seen[SEEN_FAULT_ONCE], seen[SEEN_FAULT_TWICE]);
    $display("cache hits %0d saturated %0d, three hand-outs %0d, sense errors %0d",
             seen[SEEN_CACHE_HIT], seen[SEEN_SATURATE], seen[SEEN_THREE_HANDOUTS],
             seen[SEEN_SENSE_ERROR]);
    for (int i = 0; i < NUM_SEEN; i++) begin
      if (seen[i] == 0) fail($sformatf("first-pass case %0d was not reached", i));
    end
    if (records_seen != tag) fail($sformatf("%0d records for %0d jobs", records_seen, tag));
    if (retry_regs_bank_use[0] != '0 || retry_regs_bank_use[1] != '0) fail("bank still in use");
    if (neighbor != 0) begin
      $display("first passes at a neighbor stage %0d, neighbor reads %0d", fp_neighbor_starts,
               neighbor_reads);
      if (fp_neighbor_starts == 0 || neighbor_reads == 0) fail("too few neighbor stages");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("cycle limit: %0d records", records_seen);
      $fatal(1, "tb_retry_first_pass: hang");
    end
  end

endmodule

// =============================================================================
// tb_sched_retry.sv : scheduler and retry sequencer testbench
// =============================================================================

module tb_sched_retry;

  import lsh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ENGINES = 2;
  localparam int MAX_JOBS = 2048;
  localparam int MAX_EVENTS = 24;
  localparam int TEST_QUEUES = 6;
  localparam int CYCLE_LIMIT = 1_000_000;
  localparam int SENSE_EPOCHS = 1 << SENSE_EPOCH_W;

  // stages after which a slot's epoch carries out of its low six bits
  localparam int CARRY_STAGES = 64;

  // fairness run: capped decodes on queue 0, short ones on queue 1
  localparam int FAIR_CAP = 4;
  localparam int FAIR_HEAVY = FAIR_CAP * 512 + 256;
  localparam int FAIR_LIGHT = 400;
  localparam int FAIR_WINDOW = 256;

  // scripted engine outcomes per dispatch
  localparam int EV_FAIL = 0;
  localparam int EV_CONV_OK = 1;
  localparam int EV_CONV_CRC = 2;
  localparam int EV_CONV_DMA = 3;
  localparam int EV_PARITY = 4;
  localparam int EV_STALL = 5;

  // One job in this many stalls at stages 0 and 1 and converges at stage 2,
  // and with +faults its first stalled decode is lost to an engine fault.
  localparam int STALL_JOB_SPACING = 25;
  localparam int STALL_JOB_FIRST = 3;

  int unsigned seed;
  int          num_jobs;
  int          stress;
  int          fair;
  int          faults;
  int          neighbor;
  int          injected_retry;
  int          injected_sched;
  int          events_retry;
  int          events_sched;
  bit          job_faulted    [MAX_JOBS];
  bit          job_double     [MAX_JOBS];
  bit          draining;
  bit          job_sense_error[MAX_JOBS];
  int          errors;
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
    $fatal(1, "tb_sched_retry: %s", message);
  endtask

  // ===========================================================================
  // Random streams
  // ===========================================================================

  // Every process that draws random numbers seeds its own generator from
  // +seed at its first run, because a seed set in the initial block does not
  // reach the other processes in every simulator.
  localparam int NUM_STREAMS = 8;
  localparam int STREAM_TREADY = 0;
  localparam int STREAM_READS = 1;
  localparam int STREAM_PACKETS = 2;
  localparam int STREAM_OUTPUT = 3;
  localparam int STREAM_UPSETS = 4;
  localparam int STREAM_ENGINE = 5;

  bit stream_seeded[NUM_STREAMS];

  task automatic seed_stream(input int stream);
    int unsigned base;
    if (!stream_seeded[stream]) begin
      if (!$value$plusargs("seed=%d", base)) base = 1;
      process::self().srandom(base * NUM_STREAMS + stream);
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // ===========================================================================
  // DUT wiring
  // ===========================================================================

  logic                             regs_all_enable;
  logic                             regs_all_active_bank;
  logic            [NUM_QUEUES-1:0] regs_sched_queue_enable;
  lsh_qcfg_t                        regs_sched_qcfg              [NUM_QUEUES];
  logic            [          15:0] regs_sched_quantum;
  logic            [NUM_QUEUES-1:0] regs_sched_abort_set;
  logic            [NUM_QUEUES-1:0] sched_regs_abort_done;
  logic            [SLOT_CNT_W-1:0] sched_regs_slots_used;
  logic                             sched_regs_event_valid;
  lsh_event_t                       sched_regs_event;
  logic            [NUM_QUEUES-1:0] intake_sched_nonempty;
  logic                             sched_intake_peek_valid;
  logic            [   QUEUE_W-1:0] sched_intake_peek_queue;
  logic                             intake_sched_peek_ready;
  logic                             intake_sched_head_valid;
  lsh_desc_t                        intake_sched_head;
  logic                             sched_intake_pop;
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
  logic                             sched_engine_dispatch_valid  [   ENGINES];
  logic                             engine_sched_dispatch_ready  [   ENGINES];
  lsh_job_ctx_t                     sched_engine_dispatch        [   ENGINES];
  logic                             sched_engine_revoke_valid    [   ENGINES];
  logic                             engine_sched_revoke_ack_valid[   ENGINES];
  logic                             engine_sched_revoke_ack_hit  [   ENGINES];
  logic                             engine_sched_start_valid     [   ENGINES];
  logic                             engine_sched_end_valid       [   ENGINES];
  logic            [   CYCLE_W-1:0] engine_sched_end_cycles      [   ENGINES];

  // No first pass runs here. The scheduler's side of lsh_bf is tied off,
  // because an open input takes a random value in Verilator, and a checker
  // then sees a first-pass end that never happened.
  logic                             sched_bf_dispatch_valid;
  lsh_job_ctx_t                     sched_bf_dispatch;
  logic                             sched_bf_dispatch_stop;

  logic                             regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                      regs_all_tbl_wr;
  logic            [          31:0] regs_retry_watchdog;
  logic                             regs_retry_commit;
  logic            [SLOT_CNT_W-1:0] retry_regs_bank_use          [         2];
  logic                             retry_regs_event_valid;
  lsh_event_t                       retry_regs_event;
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
  logic                             engine_retry_result_valid    [   ENGINES];
  logic                             retry_engine_result_ready    [   ENGINES];
  lsh_dec_result_t                  engine_retry_result          [   ENGINES];
  logic                             retry_engine_stop_valid;
  lsh_jid_t                         retry_engine_stop_jid;
  logic                             output_retry_verdict_valid;
  lsh_verdict_t                     output_retry_verdict;
  logic                             retry_output_end_valid;
  logic                             retry_output_end_ready;
  lsh_job_end_t                     retry_output_end;
  logic                             output_retry_end_done_valid;
  logic            [    SLOT_W-1:0] output_retry_end_done_slot;

  lsh_sched #(
      .NUM_ENGINES(ENGINES)
  ) u_sched (
      .clk                          (clk),
      .rst_n                        (rst_n),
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
      .bf_sched_dispatch_ready      (1'b0),
      .sched_bf_dispatch            (sched_bf_dispatch),
      .sched_bf_dispatch_stop       (sched_bf_dispatch_stop),
      .bf_sched_start_valid         (1'b0),
      .bf_sched_end_valid           (1'b0),
      .bf_sched_end_cycles          ('0),
      .bf_sched_end_jid             ('0)
  );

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

  // ===========================================================================
  // Reference: tables, jobs and the expected record of each job
  // ===========================================================================

  lsh_stage_t  retry_table     [NUM_PAGE_TYPES] [MAX_STAGES];
  logic signed [PAGE_DELTA_W-1:0] neighbor_delta [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];
  logic [READ_OFFSET_W-1:0] neighbor_offset [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];
  bit          neighbor_nbit   [NUM_PAGE_TYPES] [NUM_PAGE_TYPES];
  int          table_length    [NUM_PAGE_TYPES];
  lsh_desc_t   job_desc        [      MAX_JOBS];
  int          job_event       [      MAX_JOBS] [MAX_EVENTS];
  int          job_iters       [      MAX_JOBS] [MAX_EVENTS];
  int          job_dispatches  [      MAX_JOBS];
  int          job_stage       [      MAX_JOBS];
  int          job_records     [      MAX_JOBS];
  lsh_status_e exp_status      [      MAX_JOBS];
  int          exp_decodes     [      MAX_JOBS];
  int          exp_stalls      [      MAX_JOBS];
  bit          stall_job       [      MAX_JOBS];
  int          exp_stage       [      MAX_JOBS];
  int          exp_iters       [      MAX_JOBS];
  bit          job_written     [      MAX_JOBS];
  int          slot_tag        [     NUM_SLOTS];
  bit          slot_live       [     NUM_SLOTS];
  int          queue_live      [    NUM_QUEUES];
  bit          queue_aborted   [    NUM_QUEUES];
  int          records_seen;
  int          status_count    [            16];
  int          drops_seen;
  int          stops_seen;
  int          abort_done_seen;
  bit          stall_faulted   [      MAX_JOBS];
  int          stall_results;
  int          stall_faults;
  int          stall_records;
  int          stall_jobs_ok;
  int          stall_faults_ok;

  function automatic int pick_event(input int parities);
    int roll;
    roll = int'($urandom_range(99));
    if (roll < 6 && parities < 2) return EV_PARITY;
    if (roll < 40) return EV_FAIL;
    if (roll < 55) return EV_STALL;
    if (roll < 72) return EV_CONV_CRC;
    if (roll < 97) return EV_CONV_OK;
    return EV_CONV_DMA;
  endfunction

  // expected record: walk the script through the retry table
  task automatic make_job(input int tag);
    int length;
    int stage;
    int decodes;
    int parities;
    int k;
    bit done;
    lsh_desc_t desc;

    desc        = '0;
    desc.opcode = DESC_OP_RECOVER;
    desc.queue  = QUEUE_W'($urandom_range(TEST_QUEUES - 1));
    if (fair != 0) desc.queue = QUEUE_W'(tag % 6 == 0 ? 0 : 1);
    desc.profile     = PROFILE_W'($urandom);
    desc.page_type   = PTYPE_W'($urandom);
    desc.tag         = TAG_W'(tag);
    desc.channel     = 4'($urandom);
    desc.die         = 4'($urandom);
    desc.block       = 16'($urandom);
    // one history-cache entry per job, so that every lookup misses
    desc.block[11:0] = 12'(tag) ^ {desc.channel, desc.die, 4'b0000};
    desc.page        = 12'($urandom);
    desc.codeword    = 4'($urandom);
    desc.dest_addr   = {35'($urandom), 5'b0};
    if (neighbor != 0) desc.no_aggressor = $urandom_range(3) == 0;
    job_desc[tag]    = desc;

    length           = table_length[desc.page_type];
    stage            = 0;
    decodes          = 0;
    parities         = 0;
    k                = 0;
    done             = 1'b0;
    exp_iters[tag]   = 0;
    exp_stage[tag]   = 0;
    exp_stalls[tag]  = 0;
    stall_job[tag]   = fair == 0 && tag % STALL_JOB_SPACING == STALL_JOB_FIRST;
    if (stall_job[tag]) begin
      desc.page_type = PTYPE_W'(3);
      job_desc[tag]  = desc;
      length         = table_length[3];
    end
    while (!done) begin
      job_event[tag][k] = fair != 0 ? EV_FAIL : pick_event(parities);
      if (stall_job[tag]) job_event[tag][k] = k < 2 ? EV_STALL : EV_CONV_OK;
      job_iters[tag][k] = int'($urandom_range(1, 32));
      if (job_event[tag][k] == EV_PARITY) begin
        parities++;
        if (parities == 2) begin
          exp_status[tag] = ST_BUF_PARITY;
          done = 1'b1;
        end
      end else begin
        decodes++;
        if (job_event[tag][k] == EV_STALL) exp_stalls[tag]++;
        exp_iters[tag] = job_iters[tag][k];
        exp_stage[tag] = stage;
        case (job_event[tag][k])
          EV_CONV_OK: begin
            exp_status[tag] = ST_OK;
            done = 1'b1;
          end
          EV_CONV_DMA: begin
            exp_status[tag] = ST_DMA_ERROR;
            done = 1'b1;
          end
          default: begin
            if (decodes == length) begin
              exp_status[tag] = job_event[tag][k] == EV_CONV_CRC ? ST_CRC_MISMATCH
                                                                 : ST_UNCORRECTABLE;
              done = 1'b1;
            end
            stage = (stage + 1) % length;
          end
        endcase
      end
      k++;
    end
    exp_decodes[tag]    = decodes;
    job_dispatches[tag] = 0;
    job_stage[tag]      = 0;
    job_records[tag]    = 0;
    job_written[tag]    = 1'b0;
  endtask

  // ===========================================================================
  // Intake model
  // ===========================================================================

  int   queue_fifo [NUM_QUEUES][$];
  logic peek_open;
  int   peek_delay;
  int   peek_queue;
  int   head_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_open               <= 1'b0;
      intake_sched_head_valid <= 1'b0;
      intake_sched_nonempty   <= '0;
      peek_delay              <= 0;
    end else begin
      intake_sched_head_valid <= 1'b0;
      // with +phases the flags show a pop one cycle late, as the intake's do
      if (phases != 0) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          intake_sched_nonempty[q] <= queue_fifo[q].size() != 0;
        end
      end
      if (sched_intake_pop) begin
        if (queue_fifo[head_queue].size() == 0) fail("pop of an empty queue");
        else void'(queue_fifo[head_queue].pop_front());
      end
      if (sched_intake_peek_valid && intake_sched_peek_ready) begin
        if (queue_fifo[sched_intake_peek_queue].size() == 0) fail("peek of an empty queue");
        peek_open  <= 1'b1;
        peek_queue <= int'(sched_intake_peek_queue);
        peek_delay <= 1;
      end else if (peek_open && peek_delay > 0) begin
        peek_delay <= peek_delay - 1;
      end else if (peek_open) begin
        peek_open               <= 1'b0;
        intake_sched_head_valid <= 1'b1;
        intake_sched_head       <= job_desc[queue_fifo[peek_queue][0]];
        head_queue              <= peek_queue;
      end
      if (phases == 0) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          intake_sched_nonempty[q] <= queue_fifo[q].size() != 0;
        end
      end
    end
  end

  assign intake_sched_peek_ready = !peek_open;

  // ===========================================================================
  // Admission monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && sched_retry_admit_valid) begin
      int tag;
      tag = int'(sched_retry_admit.desc.tag);
      if (slot_live[sched_retry_admit.slot]) fail("admission into a live slot");
      if (sched_retry_admit.bank != regs_all_active_bank) fail("admission bank");
      slot_live[sched_retry_admit.slot] = 1'b1;
      slot_tag[sched_retry_admit.slot]  = tag;
      queue_live[sched_retry_admit.desc.queue]++;
      if (!sched_retry_admit_abort
          && queue_live[sched_retry_admit.desc.queue]
             > int'(regs_sched_qcfg[sched_retry_admit.desc.queue].cap)) begin
        fail("queue above its cap");
      end
      if (!sched_retry_admit_abort) check_reservations(int'(sched_retry_admit.desc.queue));
      if (sched_retry_admit_abort && !queue_aborted[sched_retry_admit.desc.queue]) begin
        fail("drain admission of a queue not aborted");
      end
    end
    if (rst_n && retry_sched_release_valid) begin
      if (!slot_live[retry_sched_release_slot]) fail("release of a free slot");
      if (job_records[slot_tag[retry_sched_release_slot]] != 1) fail("release before the record");
      slot_live[retry_sched_release_slot] = 1'b0;
      queue_live[job_desc[slot_tag[retry_sched_release_slot]].queue]--;
    end
  end

  // The admitted queue held one slot less before this admission. A queue at
  // or above its reservation may only take a slot beyond the unused
  // reservations of the other enabled queues.
  task automatic check_reservations(input int queue);
    int held_before;
    int free_before;
    int others;
    held_before = queue_live[queue] - 1;
    free_before = NUM_SLOTS;
    others      = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      free_before -= queue_live[q];
      if (q != queue && regs_sched_queue_enable[q] && !queue_aborted[q]
          && int'(regs_sched_qcfg[q].reservation) > queue_live[q]) begin
        others += int'(regs_sched_qcfg[q].reservation) - queue_live[q];
      end
    end
    free_before++;
    if (held_before >= int'(regs_sched_qcfg[queue].reservation) && free_before <= others) begin
      fail($sformatf("queue %0d took a slot reserved for others", queue));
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
  logic                    exp_valid  [NUM_SLOTS];
  logic    [SENSE_EPOCH_W-1:0] exp_epoch  [NUM_SLOTS];
  logic    [NUM_READ_KINDS-1:0] exp_mask   [NUM_SLOTS];
  logic    [NUM_READ_KINDS-1:0] exp_got    [NUM_SLOTS];
  int                      neighbor_reads;
  int                      neighbor_skips;
  int                      exp_returns[NUM_SLOTS];
  int                      stage_epoch[NUM_SLOTS];
  int                      stage_starts[NUM_SLOTS];
  int                      epochs;
  int                      mislabels;
  int                      next_strobe[NUM_SLOTS];
  int                      slow_reads;

  function automatic logic [READ_OFFSET_W-1:0] sat8(input int value);
    if (value > 127) return 8'd127;
    if (value < -128) return 8'h80;
    return READ_OFFSET_W'(value);
  endfunction

  // Model of the stage reads: the aggressor page of a neighbor stage, and
  // whether its neighbor read is issued.
  function automatic int aggressor_page(input int tag);
    lsh_stage_t entry;
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    return int'(job_desc[tag].page)
        + int'(neighbor_delta[job_desc[tag].page_type][entry.neighbor_page_type]);
  endfunction

  function automatic bit neighbor_read_due(input int tag);
    lsh_stage_t entry;
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    return entry.neighbor && !job_desc[tag].no_aggressor && aggressor_page(tag) >= 0
        && aggressor_page(tag) <= 4095;
  endfunction

  function automatic logic [NUM_READ_KINDS-1:0] model_mask(input int tag);
    lsh_stage_t entry;
    logic [NUM_READ_KINDS-1:0] mask;
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    mask  = '0;
    for (int k = 0; k <= 2 * int'(entry.strobe_code); k++) mask[k] = 1'b1;
    mask[NEIGHBOR_STROBE] = neighbor_read_due(tag);
    return mask;
  endfunction

  function automatic bit model_preset(input int tag);
    lsh_stage_t entry;
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    return entry.neighbor && !neighbor_read_due(tag)
        && neighbor_nbit[job_desc[tag].page_type][entry.neighbor_page_type];
  endfunction

  function automatic logic [LLR_TABLE_W-1:0] model_llr_table(input int tag);
    lsh_stage_t entry;
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    if (entry.table_select) return entry.llr_table;
    return {job_desc[tag].page_type, entry.llr_class};
  endfunction

  task automatic check_command(input lsh_rcmd_t command, input lsh_sense_id_t tid);
    int         tag;
    int         slot;
    lsh_stage_t entry;
    int         delta;
    int         multiple;
    slot  = int'(tid.slot);
    tag   = slot_tag[slot];
    entry = retry_table[job_desc[tag].page_type][job_stage[tag]];
    if (!slot_live[slot]) fail("read command for a free slot");
    if (command.strobe == NEIGHBOR_STROBE) begin
      if (!neighbor_read_due(tag)) fail($sformatf("neighbor read of job %0d", tag));
      if (next_strobe[slot] != 2 * int'(entry.strobe_code) + 1) begin
        fail($sformatf("neighbor read of job %0d before its victim reads", tag));
      end
      if (command.channel != job_desc[tag].channel || command.die != job_desc[tag].die
          || command.block != job_desc[tag].block || int'(command.page) != aggressor_page(tag)
          || command.codeword != job_desc[tag].codeword
          || command.page_type != entry.neighbor_page_type
          || command.offset
             != neighbor_offset[job_desc[tag].page_type][entry.neighbor_page_type]) begin
        fail($sformatf("neighbor read fields of job %0d", tag));
      end
      if (exp_epoch[slot] != tid.epoch) fail("neighbor read before its expectation");
      next_strobe[slot] = NEIGHBOR_STROBE + 1;
      neighbor_reads++;
      return;
    end
    if (command.channel != job_desc[tag].channel || command.die != job_desc[tag].die
        || command.block != job_desc[tag].block || command.page != job_desc[tag].page
        || command.codeword != job_desc[tag].codeword
        || command.page_type != job_desc[tag].page_type) begin
      fail($sformatf("read command fields of job %0d", tag));
    end
    // a stopped stage may clear its expectation while its commands drain
    if (exp_epoch[slot] != tid.epoch || next_strobe[slot] < 0) begin
      fail("read command before its expectation");
    end
    if (int'(command.strobe) != next_strobe[slot]) begin
      fail($sformatf("strobe order of job %0d: %0d", tag, command.strobe));
    end
    if (int'(command.strobe) > 2 * int'(entry.strobe_code)) fail("strobe beyond the stage");
    multiple = (int'(command.strobe) + 1) / 2;
    delta = (command.strobe % 2 == 1) ? -multiple * int'(entry.step) : multiple * int'(entry.step);
    if (command.offset != sat8(int'($signed(entry.offset)) + delta)) begin
      fail($sformatf(
           "offset of job %0d strobe %0d: %0d", tag, command.strobe, $signed(command.offset)));
    end
    next_strobe[slot]++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_TREADY);
    if (!rst_n) begin
      m_axis_rcmd_tready <= 1'b0;
    end else begin
      m_axis_rcmd_tready <= $urandom_range(99) < 70;
    end
  end

  always @(posedge clk) begin
    seed_stream(STREAM_READS);
    if (rst_n && retry_assembler_expect_valid) begin
      int slot;
      slot = int'(retry_assembler_expect.jid.slot);
      if (retry_assembler_expect.strobe_mask == '0) begin
        exp_valid[slot] = 1'b0;
      end else begin
        if (exp_valid[slot] && exp_returns[slot] != $countones(exp_mask[slot])) begin
          fail("expectation replaced early");
        end
        if (retry_assembler_expect.strobe_mask != model_mask(slot_tag[slot])
            || retry_assembler_expect.neighbor_preset != model_preset(slot_tag[slot])) begin
          fail($sformatf("expectation of job %0d: mask %b preset %0d", slot_tag[slot],
                         retry_assembler_expect.strobe_mask,
                         retry_assembler_expect.neighbor_preset));
        end
        if (retry_table[job_desc[slot_tag[slot]].page_type][job_stage[slot_tag[slot]]].neighbor
            && !retry_assembler_expect.strobe_mask[NEIGHBOR_STROBE]) begin
          neighbor_skips++;
        end
        // every stage start advances the slot's sense epoch by one
        if (stage_starts[slot] > 0
            && int'(retry_assembler_expect.jid.epoch) != (stage_epoch[slot] + 1) % SENSE_EPOCHS) begin
          fail($sformatf("slot %0d stage %0d has sense epoch %0d after %0d", slot,
                         stage_starts[slot], retry_assembler_expect.jid.epoch,
                         stage_epoch[slot]));
        end
        stage_epoch[slot] = int'(retry_assembler_expect.jid.epoch);
        stage_starts[slot]++;
        exp_valid[slot]   = 1'b1;
        exp_epoch[slot]   = retry_assembler_expect.jid.epoch;
        exp_mask[slot]    = retry_assembler_expect.strobe_mask;
        exp_got[slot]     = '0;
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
      packet.due    = cycle + int'($urandom_range(4, 120));
      if (stress != 0 && $urandom_range(99) < 3) begin
        packet.due = cycle + int'($urandom_range(400, 2000));
        slow_reads++;
      end

      // a channel may return a read under the strobe index of another one
      if (stress != 0 && command.strobe != 0 && $urandom_range(99) < 2) begin
        packet.strobe = int'(command.strobe) - 1;
        mislabels++;
      end
      packets.push_back(packet);
    end
  end

  // one packet end per cycle, earliest due first, and done with the last one
  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_PACKETS);
    if (!rst_n) begin
      assembler_retry_pkt_valid  <= 1'b0;
      assembler_retry_done_valid <= 1'b0;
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
        packet = packets[best];
        packets.delete(best);
        slot = int'(packet.jid.slot);
        assembler_retry_pkt_valid  <= 1'b1;
        assembler_retry_pkt.jid    <= packet.jid;
        assembler_retry_pkt.strobe <= STROBE_W'(packet.strobe);
        // every packet of the present epoch is a return until all have come
        if (!exp_valid[slot] || exp_epoch[slot] != packet.jid.epoch
            || exp_returns[slot] == $countones(
                exp_mask[slot]
            )) begin
          assembler_retry_pkt.kind <= PKT_STALE;
        end else begin
          exp_returns[slot]++;
          if (!exp_mask[slot][packet.strobe]) begin
            assembler_retry_pkt.kind <= PKT_STALE;
          end else if (exp_got[slot][packet.strobe]) begin
            assembler_retry_pkt.kind <= PKT_DUPLICATE;
          end else begin
            assembler_retry_pkt.kind <= PKT_MERGED;
            exp_got[slot][packet.strobe] = 1'b1;
          end
          if (exp_returns[slot] == $countones(exp_mask[slot])) begin
            assembler_retry_done_valid <= 1'b1;
            assembler_retry_done.jid   <= packet.jid;
            assembler_retry_done.error <= 1'b0;
            assembler_retry_done.fault <= 1'b0;
            if (faults != 0 && upset_allowed(slot_tag[slot]) && $urandom_range(99) < 5) begin
              note_upset(slot_tag[slot]);
              assembler_retry_done.fault <= 1'b1;
            end else if (faults != 0 && !job_faulted[slot_tag[slot]] && $urandom_range(
                    99
                ) < 2) begin
              // a malformed packet somewhere in the stage
              job_sense_error[slot_tag[slot]] = 1'b1;
              assembler_retry_done.error <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Engine models
  // ===========================================================================

  // One job at a time each, or with +phases a loaded job behind the decoding
  // one, answering stops and revokes as the engine does. A stop that reaches
  // a decode in its last cycles is too late and the decode reports normally.
  localparam int LATE_STOP = 3;

  // Without +phases a job decodes from its dispatch, but the engine loads it
  // first, so a revoke in its first cycles still takes it back. Every decode
  // runs longer than this.
  localparam int LOAD_CYCLES = 8;

  logic         engine_busy        [ENGINES];
  lsh_job_ctx_t engine_job         [ENGINES];
  int           engine_due         [ENGINES];
  bit           engine_stop        [ENGINES];
  int           engine_event       [ENGINES];
  int           engine_start       [ENGINES];
  logic         loaded_busy        [ENGINES];
  lsh_job_ctx_t loaded_job         [ENGINES];
  int           loaded_ready       [ENGINES];
  bit           loaded_stop        [ENGINES];
  int           loaded_event       [ENGINES];
  bit           result_from_loaded [ENGINES];
  int           share_queue        [       $];
  int           share_cycles       [       $];
  int           phases;
  bit           sched_hold         [NUM_SLOTS];
  int           revokes_seen;

  typedef struct {
    int       due;
    lsh_jid_t jid;
    int       tag;
    int       event_code;
  } verdict_t;

  verdict_t verdicts[$];

  // script index of a dispatch, replayed when the decode is called back
  task automatic take_event(input int tag, output int event_code);
    if (job_dispatches[tag] >= MAX_EVENTS) fail($sformatf("job %0d dispatched too often", tag));
    event_code = job_event[tag][job_dispatches[tag]];
    job_dispatches[tag]++;
  endtask

  task automatic check_dispatch(input int e, input lsh_job_ctx_t job);
    int tag;
    tag = slot_tag[job.jid.slot];
    if (!slot_live[job.jid.slot]) fail("dispatch of a free slot");
    if (job.queue != job_desc[tag].queue || job.dest_addr != job_desc[tag].dest_addr
        || job.profile != job_desc[tag].profile || job.page_type != job_desc[tag].page_type
        || job.llr_table != model_llr_table(tag)) begin
      fail($sformatf("dispatch context of job %0d", tag));
    end
    for (int other = 0; other < ENGINES; other++) begin
      if ((engine_busy[other] && engine_job[other].jid.slot == job.jid.slot)
          || (loaded_busy[other] && loaded_job[other].jid.slot == job.jid.slot)) begin
        fail($sformatf("job %0d dispatched while engine %0d holds it", tag, other));
      end
    end
  endtask

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign engine_sched_dispatch_ready[e] = phases != 0 ? !loaded_busy[e] : !engine_busy[e];

    always @(posedge clk or negedge rst_n) begin
      seed_stream(STREAM_ENGINE + e);
      if (!rst_n) begin
        engine_busy[e]                   <= 1'b0;
        loaded_busy[e]                   <= 1'b0;
        result_from_loaded[e]            <= 1'b0;
        engine_retry_result_valid[e]     <= 1'b0;
        engine_retry_result[e]           <= '0;
        engine_sched_end_valid[e]        <= 1'b0;
        engine_sched_end_cycles[e]       <= '0;
        engine_sched_start_valid[e]      <= 1'b0;
        engine_sched_revoke_ack_valid[e] <= 1'b0;
        engine_sched_revoke_ack_hit[e]   <= 1'b0;
      end else begin
        bit port_busy;
        engine_sched_end_valid[e]        <= 1'b0;
        engine_sched_start_valid[e]      <= 1'b0;
        engine_sched_revoke_ack_valid[e] <= sched_engine_revoke_valid[e];
        engine_sched_revoke_ack_hit[e]   <= 1'b0;
        port_busy = engine_retry_result_valid[e] && !retry_engine_result_ready[e];
        if (engine_retry_result_valid[e] && retry_engine_result_ready[e]) begin
          engine_retry_result_valid[e] <= 1'b0;
          if (!result_from_loaded[e]) engine_busy[e] <= 1'b0;
        end

        // dispatch: straight into the decode, or into the idle bank
        if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
          int tag;
          int event_code;
          tag = slot_tag[sched_engine_dispatch[e].jid.slot];
          check_dispatch(e, sched_engine_dispatch[e]);
          take_event(tag, event_code);
          if (phases != 0) begin
            loaded_busy[e]  <= 1'b1;
            loaded_job[e]   <= sched_engine_dispatch[e];
            loaded_ready[e] <= cycle + int'($urandom_range(5, 40));
            loaded_stop[e]  <= 1'b0;
            loaded_event[e] <= event_code;
          end else begin
            engine_busy[e]  <= 1'b1;
            engine_job[e]   <= sched_engine_dispatch[e];
            engine_start[e] <= cycle;
            if (fair != 0) begin
              engine_due[e] <= cycle + (job_desc[tag].queue == 0 ? FAIR_HEAVY : FAIR_LIGHT);
            end else begin
              engine_due[e] <= cycle + int'($urandom_range(10, 90));
            end
            engine_stop[e]  <= 1'b0;
            engine_event[e] <= event_code;
          end
        end

        // revoke of the loaded job, back to the head of its list
        if (phases != 0 && sched_engine_revoke_valid[e] && loaded_busy[e] && !loaded_stop[e]) begin
          int tag;
          tag = slot_tag[loaded_job[e].jid.slot];
          job_dispatches[tag]--;
          loaded_busy[e] <= 1'b0;
          engine_sched_revoke_ack_hit[e] <= 1'b1;
          sched_hold[loaded_job[e].jid.slot] = 1'b1;
          revokes_seen++;
        end

        // revoke of a job still loading without +phases
        if (phases == 0 && sched_engine_revoke_valid[e] && engine_busy[e]
            && !engine_retry_result_valid[e] && cycle < engine_start[e] + LOAD_CYCLES) begin
          int tag;
          tag = slot_tag[engine_job[e].jid.slot];
          job_dispatches[tag]--;
          engine_busy[e] <= 1'b0;
          engine_sched_revoke_ack_hit[e] <= 1'b1;
          sched_hold[engine_job[e].jid.slot] = 1'b1;
          revokes_seen++;
        end

        // loaded job starts once the decode before it has reported
        if (phases != 0 && loaded_busy[e] && !loaded_stop[e] && !engine_busy[e]
            && cycle >= loaded_ready[e] && !engine_sched_end_valid[e]
            && !sched_engine_revoke_valid[e]) begin
          engine_busy[e]              <= 1'b1;
          engine_job[e]               <= loaded_job[e];
          engine_start[e]             <= cycle;
          engine_due[e]               <= cycle + int'($urandom_range(10, 90));
          engine_stop[e]              <= 1'b0;
          engine_event[e]             <= loaded_event[e];
          engine_sched_start_valid[e] <= 1'b1;
          loaded_busy[e]              <= 1'b0;
        end

        // stops
        if (phases != 0 && retry_engine_stop_valid && loaded_busy[e] && !loaded_stop[e]
            && loaded_job[e].jid == retry_engine_stop_jid && !sched_engine_revoke_valid[e]) begin
          loaded_stop[e] <= 1'b1;
        end
        if (retry_engine_stop_valid && engine_busy[e] && !engine_retry_result_valid[e]
            && engine_job[e].jid == retry_engine_stop_jid
            && (phases == 0 || cycle < engine_due[e] - LATE_STOP)) begin
          engine_stop[e] <= 1'b1;
          engine_due[e]  <= cycle + 2;
        end

        if (engine_busy[e] && !engine_retry_result_valid[e] && cycle >= engine_due[e]) begin
          int tag;
          int k;
          tag = slot_tag[engine_job[e].jid.slot];
          k   = job_dispatches[tag] - 1;
          result_from_loaded[e] <= 1'b0;
          engine_retry_result_valid[e] <= 1'b1;
          engine_retry_result[e] <= '0;
          engine_retry_result[e].jid <= engine_job[e].jid;
          engine_retry_result[e].aborted <= engine_stop[e];
          engine_retry_result[e].parity_error <= !engine_stop[e] && engine_event[e] == EV_PARITY;
          engine_retry_result[e].converged     <= !engine_stop[e]
              && engine_event[e] != EV_PARITY && engine_event[e] != EV_FAIL
              && engine_event[e] != EV_STALL;
          // The stall flag of a stopped decode or a parity error is left
          // random, because such a decode is never counted.
          engine_retry_result[e].stalled <= (engine_stop[e] || engine_event[e] == EV_PARITY)
              ? 1'($urandom_range(1)) : engine_event[e] == EV_STALL;
          engine_retry_result[e].iterations <= ITER_W'(job_iters[tag][k]);
          engine_sched_end_valid[e] <= 1'b1;
          engine_sched_end_cycles[e] <= CYCLE_W'(cycle - engine_start[e]);
          if (fair != 0 && queue_fifo[0].size() != 0 && queue_fifo[1].size() != 0) begin
            share_queue.push_back(int'(job_desc[tag].queue));
            share_cycles.push_back(cycle - engine_start[e]);
          end
          if (engine_stop[e] && phases != 0) begin
            job_dispatches[tag]--;
          end
          if (!engine_stop[e] && faults != 0 && upset_allowed(tag)
              && ($urandom_range(99) < (job_faulted[tag] ? 60 : 5)
                  || (stall_job[tag] && engine_event[e] == EV_STALL && !job_faulted[tag]))) begin
            // A control fault on the engine gives the job back undecoded. A
            // decode that stalled keeps its stall flag, which is not counted.
            note_upset(tag);
            job_dispatches[tag]--;
            engine_retry_result[e].fault        <= 1'b1;
            engine_retry_result[e].parity_error <= 1'b0;
            engine_retry_result[e].converged    <= 1'b0;
            if (engine_event[e] == EV_STALL) begin
              stall_faults++;
              stall_faulted[tag] = 1'b1;
            end
          end else if (!engine_stop[e]) begin
            if (engine_event[e] == EV_STALL) stall_results++;
            if (engine_event[e] == EV_FAIL || engine_event[e] == EV_STALL) begin
              job_stage[tag] = (job_stage[tag] + 1) % table_length[job_desc[tag].page_type];
            end else if (engine_event[e] != EV_PARITY) begin
              verdict_t verdict;
              verdict.due        = cycle + int'($urandom_range(5, 60));
              verdict.jid        = engine_job[e].jid;
              verdict.tag        = tag;
              verdict.event_code = engine_event[e];
              verdicts.push_back(verdict);
            end
          end
        end else if (phases != 0 && loaded_busy[e] && loaded_stop[e] && !port_busy
            && !(engine_retry_result_valid[e] && !result_from_loaded[e])) begin
          // a stopped loaded job reports through the result port, undecoded
          int tag;
          tag = slot_tag[loaded_job[e].jid.slot];
          job_dispatches[tag]--;
          loaded_busy[e]                 <= 1'b0;
          result_from_loaded[e]          <= 1'b1;
          engine_retry_result_valid[e]   <= 1'b1;
          engine_retry_result[e]         <= '0;
          engine_retry_result[e].jid     <= loaded_job[e].jid;
          engine_retry_result[e].aborted <= 1'b1;
          engine_sched_end_valid[e]      <= 1'b1;
          engine_sched_end_cycles[e]     <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Holders of each job
  // ===========================================================================

  // The scheduler holds a job from its ready message to its dispatch or drop,
  // an engine until its result is taken and the output until its verdict. A
  // held job must never start a stage, be queued again or end.
  function automatic bit job_held(input int slot);
    if (sched_hold[slot]) return 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if ((engine_busy[e] && int'(engine_job[e].jid.slot) == slot)
          || (loaded_busy[e] && int'(loaded_job[e].jid.slot) == slot)) begin
        return 1'b1;
      end
    end
    foreach (verdicts[i]) begin
      if (int'(verdicts[i].jid.slot) == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (retry_assembler_expect_valid && retry_assembler_expect.strobe_mask != '0
          && job_held(int'(retry_assembler_expect.jid.slot))) begin
        fail($sformatf("job %0d started a stage while another unit holds it",
                       slot_tag[retry_assembler_expect.jid.slot]));
      end
      if (retry_sched_ready_valid) begin
        if (job_held(int'(retry_sched_ready.jid.slot))) begin
          fail($sformatf("job %0d queued for an engine while another unit holds it",
                         slot_tag[retry_sched_ready.jid.slot]));
        end
        sched_hold[retry_sched_ready.jid.slot] = 1'b1;
      end
      if (retry_output_end_valid && retry_output_end_ready
          && job_held(int'(retry_output_end.jid.slot))) begin
        fail($sformatf("job %0d ended while another unit holds it", retry_output_end.tag));
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
          sched_hold[sched_engine_dispatch[e].jid.slot] = 1'b0;
        end
      end
      if (sched_retry_drop_valid) begin
        if (!sched_hold[sched_retry_drop_slot]) fail("drop of a job the scheduler does not hold");
        sched_hold[sched_retry_drop_slot] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output model: verdicts, job ends and records
  // ===========================================================================

  logic record_pending;
  int   record_due;
  int   record_slot;

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_OUTPUT);
    if (!rst_n) begin
      output_retry_verdict_valid  <= 1'b0;
      output_retry_end_done_valid <= 1'b0;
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
        case (verdict.event_code)
          EV_CONV_OK: begin
            output_retry_verdict.verdict <= VERDICT_OK;
            job_written[verdict.tag] = 1'b1;
          end
          EV_CONV_DMA: begin
            output_retry_verdict.verdict <= VERDICT_DMA;
            job_written[verdict.tag] = 1'b1;
          end
          default: begin
            output_retry_verdict.verdict <= VERDICT_CRC;
            job_stage[verdict.tag] = (job_stage[verdict.tag] + 1)
                % table_length[job_desc[verdict.tag].page_type];
          end
        endcase
      end

      if (retry_output_end_valid && retry_output_end_ready) begin
        check_record(retry_output_end);
        record_pending <= 1'b1;
        record_due     <= cycle + int'($urandom_range(2, 12));
        record_slot    <= int'(retry_output_end.jid.slot);
      end
      retry_output_end_ready <= !record_pending && !(retry_output_end_valid && retry_output_end_ready)
          && $urandom_range(
          99
      ) < 60;
      if (record_pending && cycle >= record_due) begin
        record_pending              <= 1'b0;
        retry_output_end_ready      <= 1'b0;
        output_retry_end_done_valid <= 1'b1;
        output_retry_end_done_slot  <= SLOT_W'(record_slot);
      end
    end
  end

  // Counted decodes follow the script in order, parity errors left out, so
  // the first n of them hold this many stalls.
  function automatic int script_stalls(input int tag, input int decodes);
    int counted;
    int stalls;
    counted = 0;
    stalls  = 0;
    for (int k = 0; k < MAX_EVENTS && counted < decodes; k++) begin
      if (job_event[tag][k] != EV_PARITY) begin
        counted++;
        if (job_event[tag][k] == EV_STALL) stalls++;
      end
    end
    return stalls;
  endfunction

  task automatic check_record(input lsh_job_end_t record);
    int tag;
    bit stopped;
    tag = int'(record.tag);
    if (slot_tag[record.jid.slot] != tag) fail("record tag does not match its slot");
    job_records[tag]++;
    records_seen++;
    status_count[record.status]++;
    if (job_records[tag] != 1) fail($sformatf("second record of job %0d", tag));
    if (record.queue != job_desc[tag].queue) fail("record queue");
    if (int'(record.stalls) != script_stalls(tag, int'(record.decodes))) begin
      fail($sformatf("job %0d record stalls %0d after %0d decodes, expected %0d", tag,
                     record.stalls, record.decodes, script_stalls(tag, int'(record.decodes))));
    end
    if (record.stalls != 0) stall_records++;
    if (stall_job[tag] && record.status == ST_OK) begin
      stall_jobs_ok++;
      if (stall_faulted[tag] && !job_double[tag]) stall_faults_ok++;
    end
    if (job_sense_error[tag]) begin
      if (record.status != ST_SENSE_ERROR && !(record.status == ST_TIMEOUT && stress != 0)
          && !(record.status == ST_ABORTED && queue_aborted[record.queue])) begin
        fail($sformatf("job %0d with a malformed packet ended with status %0d", tag, record.status
             ));
      end
      return;
    end
    if (job_double[tag]) begin
      if (record.status != ST_CTRL_FAULT && record.status != exp_status[tag]
          && !(record.status == ST_TIMEOUT && stress != 0)
          && !(record.status == ST_ABORTED && queue_aborted[record.queue])) begin
        fail($sformatf("job %0d with two upsets ended with status %0d", tag, record.status));
      end
      if (int'(record.decodes) > exp_decodes[tag]) fail("upset job ran extra decodes");
      return;
    end
    stopped = (record.status == ST_TIMEOUT && stress != 0)
        || (record.status == ST_ABORTED && queue_aborted[record.queue]);
    if (stopped) begin
      if (int'(record.decodes) > exp_decodes[tag]) fail("stopped job ran extra decodes");
      if (job_written[tag]) fail("stopped job had written its data");
    end else if (record.status != exp_status[tag] || int'(record.decodes) != exp_decodes[tag]
        || int'(record.stalls) != exp_stalls[tag]
        || (exp_decodes[tag] != 0 && (int'(record.stage) != exp_stage[tag]
                                       || int'(record.iterations) != exp_iters[tag]))) begin
      fail($sformatf(
           {"job %0d record status %0d decodes %0d stalls %0d stage %0d iters %0d, ",
            "expected %0d %0d %0d %0d %0d"},
           tag,
           record.status,
           record.decodes,
           record.stalls,
           record.stage,
           record.iterations,
           exp_status[tag],
           exp_decodes[tag],
           exp_stalls[tag],
           exp_stage[tag],
           exp_iters[tag]
           ));
    end
  endtask

  // engine cycles of each queue over every window of decodes, equal weights
  task automatic check_shares();
    int  windows;
    real share_min;
    real share_max;
    windows   = 0;
    share_min = 1.0;
    share_max = 0.0;
    for (int start = 0; start + FAIR_WINDOW <= share_queue.size(); start += FAIR_WINDOW / 4) begin
      longint cycles_queue[2];
      real    share;
      cycles_queue[0] = 0;
      cycles_queue[1] = 0;
      for (int k = start; k < start + FAIR_WINDOW; k++) begin
        cycles_queue[share_queue[k]] += share_cycles[k];
      end
      share = real'(cycles_queue[0]) / real'(cycles_queue[0] + cycles_queue[1]);
      if (share < 0.45 || share > 0.55) begin
        fail($sformatf("heavy queue share %0.3f in the window at decode %0d", share, start));
      end
      if (share < share_min) share_min = share;
      if (share > share_max) share_max = share;
      windows++;
    end
    if (windows < 4) fail($sformatf("only %0d fairness windows", windows));
    $display("fairness windows %0d, heavy share %0.3f to %0.3f", windows, share_min, share_max);
  endtask

  // ===========================================================================
  // Control-state upsets
  // ===========================================================================

  // One job in eight may take a second upset, which ends it with CTRL_FAULT.
  function automatic bit upset_allowed(input int tag);
    return !draining && !job_double[tag] && (!job_faulted[tag] || tag % 8 == 0);
  endfunction

  function automatic void note_upset(input int tag);
    if (job_faulted[tag]) job_double[tag] = 1'b1;
    job_faulted[tag] = 1'b1;
  endfunction

  // Dead encodings are written between clock edges, at most one upset per job
  // so that its record stays predictable.
  always @(negedge clk) begin
    if (rst_n && faults != 0) begin
      if (cycle % 997 == 0) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (u_retry.slot_q[s].phase == lsh_retry_pkg::PH_SENSE && slot_live[s] && upset_allowed(
                  slot_tag[s]
              ) && !u_retry.slot_q[s].stop_pending) begin
            note_upset(slot_tag[s]);
            u_retry.slot_q[s].phase = 8'b00011000;
            injected_retry++;
            break;
          end
        end
      end
      if (cycle % 1499 == 0 && u_retry.u_issue.issue_state_q == 4'b1000 && upset_allowed(
              slot_tag[u_retry.u_issue.issue_slot_q]
          )) begin
        note_upset(slot_tag[u_retry.u_issue.issue_slot_q]);
        u_retry.u_issue.issue_state_q = 4'b1100;
        injected_retry++;
      end
      if (cycle % 1703 == 0 && !draining) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (u_retry.slot_q[s].phase == lsh_retry_pkg::PH_ENDED) begin
            u_retry.slot_q[s].phase = 8'b01000001;
            injected_retry++;
            break;
          end
        end
      end
      if (cycle % 1301 == 0 && !draining) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (u_retry.slot_q[s].phase == lsh_retry_pkg::PH_IDLE && !slot_live[s]
              && !(sched_retry_admit_valid && sched_retry_admit.slot == s)) begin
            u_retry.slot_q[s].phase = 8'b00000000;
            injected_retry++;
            break;
          end
        end
      end
      if (cycle % 773 == 0 && !draining) begin
        u_sched.admit_state_q = 3'b000;
        injected_sched++;
      end
    end
  end

  // ===========================================================================
  // Upsets of every slot phase while both engines decode
  // ===========================================================================

  // Kinds of slot by phase and by the unit that holds the job. A slot on the
  // scheduler's side is on a ready list or on its way to an engine.
  localparam int NUM_KINDS = 11;
  localparam int K_START = 0;
  localparam int K_ISSUE = 1;
  localparam int K_SENSE = 2;
  localparam int K_READY = 3;
  localparam int K_LISTED = 4;
  localparam int K_LOADED = 5;
  localparam int K_DECODING = 6;
  localparam int K_VERDICT = 7;
  localparam int K_RECOVER = 8;
  localparam int K_ENDED = 9;
  localparam int K_IDLE = 10;
  localparam int UPSET_GAP = 40;
  localparam int KIND_PATIENCE = 4000;
  localparam int MIN_KIND_UPSETS = 3;

  string kind_name   [NUM_KINDS] = '{
      "start",
      "issue",
      "sense",
      "ready",
      "listed",
      "loaded",
      "decoding",
      "verdict",
      "recover",
      "ended",
      "idle"
  };
  int    kind_upsets [NUM_KINDS];
  int    kind_wanted;
  int    kind_since;
  int    upset_next;
  int    recover_slot;
  int    recover_due;

  function automatic int slot_kind(input int s);
    logic [lsh_retry_pkg::PHASE_W-1:0] phase;
    phase = u_retry.slot_q[s].phase;
    if (phase == lsh_retry_pkg::PH_IDLE) begin
      return (slot_live[s] || (sched_retry_admit_valid && int'(sched_retry_admit.slot) == s))
          ? -1 : K_IDLE;
    end
    if (phase == lsh_retry_pkg::PH_ENDED) return K_ENDED;
    // a recovering slot takes its second upset whatever its tag
    if (phase == lsh_retry_pkg::PH_RECOVER && slot_live[s] && !job_double[slot_tag[s]]
        && !u_retry.slot_q[s].stop_pending) begin
      return K_RECOVER;
    end
    if (!slot_live[s] || !upset_allowed(slot_tag[s]) || u_retry.slot_q[s].stop_pending) return -1;
    if (phase == lsh_retry_pkg::PH_START) return K_START;
    if (phase == lsh_retry_pkg::PH_ISSUE) return K_ISSUE;
    if (phase == lsh_retry_pkg::PH_SENSE) return K_SENSE;
    if (phase == lsh_retry_pkg::PH_VERDICT) return K_VERDICT;
    if (phase == lsh_retry_pkg::PH_RECOVER) return K_RECOVER;
    if (phase != lsh_retry_pkg::PH_QUEUED) return -1;
    if (u_retry.slot_q[s].ready_pending) return K_READY;
    if (sched_hold[s]) return K_LISTED;
    for (int e = 0; e < ENGINES; e++) begin
      if (loaded_busy[e] && int'(loaded_job[e].jid.slot) == s && !loaded_stop[e]) return K_LOADED;
      if (engine_busy[e] && int'(engine_job[e].jid.slot) == s && !engine_stop[e]
          && !engine_retry_result_valid[e]) begin
        return K_DECODING;
      end
    end
    return -1;
  endfunction

  // The stage-issue and admission FSMs are upset in each of their states in
  // turn, with the job in hand noted where there is one.
  localparam int NUM_ISSUE_STATES = 4;
  localparam int NUM_ADMIT_STATES = 3;

  int issue_wanted;
  int issue_next;
  int retry_upset_cycle = -1;

  // An upset is logged once per slot while its event waits, so a slot takes
  // a new upset only after the last one has left, and one upset per cycle.
  function automatic bit event_clear(input int slot);
    return retry_upset_cycle != cycle && !u_retry.event_pending_q[0][slot]
        && !(retry_regs_event_valid && int'(retry_regs_event.slot) == slot);
  endfunction
  int admit_wanted;
  int admit_next;
  int issue_upsets[NUM_ISSUE_STATES];
  int admit_upsets[NUM_ADMIT_STATES];

  always @(negedge clk) begin
    if (rst_n && phases != 0 && !draining && cycle >= issue_next) begin
      logic [3:0] state;
      int         slot;
      state = u_retry.u_issue.issue_state_q;
      slot  = int'(u_retry.u_issue.issue_slot_q);
      if (state == 4'b0001 << issue_wanted && event_clear(slot)
          && (issue_wanted == 0 || (upset_allowed(slot_tag[slot])
                                    && !u_retry.slot_q[slot].stop_pending))) begin
        if (issue_wanted != 0) note_upset(slot_tag[slot]);
        u_retry.u_issue.issue_state_q = state | {state[2:0], state[3]};
        retry_upset_cycle = cycle;
        injected_retry++;
        issue_upsets[issue_wanted]++;
        issue_wanted = (issue_wanted + 1) % NUM_ISSUE_STATES;
        issue_next   = cycle + 211;
      end
    end
    // a pop is upset by preference when it empties its queue
    if (rst_n && phases != 0 && !draining && cycle >= admit_next
        && u_sched.admit_state_q == 3'b001 << admit_wanted
        && (admit_wanted != 2 || queue_fifo[u_sched.peek_queue_q].size() == 1
            || cycle > admit_next + 2000)) begin
      u_sched.admit_state_q = 3'b000;
      injected_sched++;
      admit_upsets[admit_wanted]++;
      admit_wanted = (admit_wanted + 1) % NUM_ADMIT_STATES;
      admit_next   = cycle + 89;
    end
  end

  // One kind at a time in turn, given up after a while if no slot shows it.
  // Every other job called back from the scheduler or an engine is upset
  // again while it waits in recovery.
  always @(negedge clk) begin
    seed_stream(STREAM_UPSETS);
    if (rst_n && phases != 0 && !draining && recover_slot >= 0 && cycle >= recover_due) begin
      if (slot_kind(recover_slot) != K_RECOVER) begin
        recover_slot = -1;
      end else if (engine_busy[0] && engine_busy[1] && event_clear(recover_slot)) begin
        retry_upset_cycle = cycle;
        note_upset(slot_tag[recover_slot]);
        u_retry.slot_q[recover_slot].phase = lsh_retry_pkg::PH_RECOVER | 8'b00000001;
        injected_retry++;
        kind_upsets[K_RECOVER]++;
        upset_next   = cycle + UPSET_GAP;
        recover_slot = -1;
      end
    end
    if (rst_n && phases != 0 && !draining && cycle >= upset_next && engine_busy[0]
        && engine_busy[1] && kind_wanted == K_RECOVER) begin
      kind_wanted = (kind_wanted + 1) % NUM_KINDS;
      kind_since  = cycle;
    end
    if (rst_n && phases != 0 && !draining && cycle >= upset_next && engine_busy[0]
        && engine_busy[1]) begin
      int found;
      found = -1;
      for (int s = 0; s < NUM_SLOTS && found < 0; s++) begin
        if (slot_kind(s) == kind_wanted && event_clear(s)) found = s;
      end
      if (found >= 0) begin
        logic [lsh_retry_pkg::PHASE_W-1:0] phase;
        phase = u_retry.slot_q[found].phase;
        if (kind_wanted != K_IDLE && kind_wanted != K_ENDED) note_upset(slot_tag[found]);
        retry_upset_cycle = cycle;
        u_retry.slot_q[found].phase = phase | {phase[lsh_retry_pkg::PHASE_W-2:0],
                                               phase[lsh_retry_pkg::PHASE_W-1]};
        injected_retry++;
        kind_upsets[kind_wanted]++;
        upset_next = cycle + UPSET_GAP;
        if ((kind_wanted == K_LISTED || kind_wanted == K_LOADED || kind_wanted == K_DECODING)
            && kind_upsets[kind_wanted] % 2 == 0) begin
          recover_slot = found;
          recover_due  = cycle + int'($urandom_range(1, 3));
        end
      end
      if (found >= 0 || cycle - kind_since > KIND_PATIENCE) begin
        kind_wanted = (kind_wanted + 1) % NUM_KINDS;
        kind_since  = cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && retry_regs_event_valid && retry_regs_event.code == EV_FSM_ILLEGAL) events_retry++;
    if (rst_n && sched_regs_event_valid && sched_regs_event.code == EV_FSM_ILLEGAL) events_sched++;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic table_write(input lsh_table_e table_id, input int index, input int data);
    @(posedge clk);
    regs_all_tbl_wr_valid    <= 1'b1;
    regs_all_tbl_wr.table_id <= table_id;
    regs_all_tbl_wr.bank     <= 1'b0;
    regs_all_tbl_wr.index    <= 10'(index);
    regs_all_tbl_wr.data     <= 32'(data);
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;
  endtask

  initial begin
    int abort_queue;
    int abort_cycle;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 400;
    if (!$value$plusargs("stress=%d", stress)) stress = 0;
    if (!$value$plusargs("fair=%d", fair)) fair = 0;
    if (!$value$plusargs("faults=%d", faults)) faults = 0;
    if (!$value$plusargs("phases=%d", phases)) phases = 0;
    if (!$value$plusargs("neighbor=%d", neighbor)) neighbor = 0;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 0;
    neighbor_reads = 0;
    neighbor_skips = 0;
    kind_wanted  = 0;
    kind_since   = 0;
    upset_next   = 0;
    recover_slot = -1;
    revokes_seen = 0;
    for (int k = 0; k < NUM_KINDS; k++) kind_upsets[k] = 0;
    for (int k = 0; k < NUM_ISSUE_STATES; k++) issue_upsets[k] = 0;
    for (int k = 0; k < NUM_ADMIT_STATES; k++) admit_upsets[k] = 0;
    issue_wanted = 0;
    issue_next   = 0;
    admit_wanted = 0;
    admit_next   = 0;
    draining       = 1'b0;
    injected_retry = 0;
    injected_sched = 0;
    events_retry   = 0;
    events_sched   = 0;
    for (int tag = 0; tag < MAX_JOBS; tag++) begin
      job_faulted[tag] = 1'b0;
      job_double[tag] = 1'b0;
      job_sense_error[tag] = 1'b0;
      stall_faulted[tag] = 1'b0;
    end
    void'($urandom(seed));
    errors                  = 0;
    records_seen            = 0;
    slow_reads              = 0;
    mislabels               = 0;

    rst_n                   = 1'b0;
    regs_all_enable         = 1'b0;
    regs_all_active_bank    = 1'b0;
    regs_sched_queue_enable = '0;
    regs_sched_quantum      = 16'd64;
    regs_sched_abort_set    = '0;
    regs_all_tbl_wr_valid   = 1'b0;
    regs_all_tbl_wr         = '0;
    regs_retry_watchdog     = '0;
    regs_retry_commit       = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      regs_sched_qcfg[q].weight      = 8'd1;
      regs_sched_qcfg[q].reservation = '0;
      regs_sched_qcfg[q].cap         = SLOT_CNT_W'(32);
      queue_live[q]                  = 0;
      queue_aborted[q]               = 1'b0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      sched_hold[s]  = 1'b0;
      slot_live[s]   = 1'b0;
      exp_valid[s]   = 1'b0;
      next_strobe[s] = -1;
      stage_epoch[s] = 0;
      stage_starts[s] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // retry tables: one long table so that epochs wrap within a job
    for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
      table_length[p] = (p == 3) ? MAX_STAGES : int'($urandom_range(1, 5));
      table_write(TBL_RETRY_LEN, p, table_length[p]);
      for (int s = 0; s < MAX_STAGES; s++) begin
        retry_table[p][s] = lsh_stage_t'($urandom & 32'h0000_FFFF);
        if (neighbor != 0) begin
          retry_table[p][s].neighbor = $urandom_range(1) == 1;
          retry_table[p][s].neighbor_page_type = PTYPE_W'($urandom);
          retry_table[p][s].table_select = $urandom_range(1) == 1;
          retry_table[p][s].llr_table = LLR_TABLE_W'($urandom);
          if (retry_table[p][s].neighbor) retry_table[p][s].strobe_code[1] = 1'b0;
        end
        table_write(TBL_RETRY, 16 * p + s, int'(retry_table[p][s]));
      end
    end

    // neighbor pairs: deltas reach below page 0 and above page 4,095
    for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
      for (int n = 0; n < NUM_PAGE_TYPES; n++) begin
        neighbor_delta[p][n]  = '0;
        neighbor_offset[p][n] = '0;
        neighbor_nbit[p][n]   = 1'b0;
        if (neighbor != 0) begin
          neighbor_delta[p][n]  = PAGE_DELTA_W'($urandom);
          neighbor_offset[p][n] = READ_OFFSET_W'($urandom);
          neighbor_nbit[p][n]   = $urandom_range(1) == 1;
          table_write(TBL_NEIGHBOR, 4 * p + n,
                      {7'd0, neighbor_nbit[p][n], neighbor_offset[p][n], 3'd0,
                       neighbor_delta[p][n]});
        end
      end
    end

    // queue settings: tight caps and reservations on a few queues
    regs_sched_qcfg[0].cap         = SLOT_CNT_W'(3);
    regs_sched_qcfg[1].reservation = SLOT_CNT_W'(6);
    regs_sched_qcfg[2].cap         = SLOT_CNT_W'(1);
    regs_sched_qcfg[3].reservation = SLOT_CNT_W'(4);
    regs_sched_qcfg[3].cap         = SLOT_CNT_W'(8);
    if (stress != 0) regs_retry_watchdog = 32'd1500;

    // fairness: one single-stage table, a small cap, both queues backlogged
    if (fair != 0) begin
      for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
        table_length[p] = 1;
        table_write(TBL_RETRY_LEN, p, 1);
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        table_write(TBL_PROFILE, 4 * p, FAIR_CAP);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        regs_sched_qcfg[q].cap         = SLOT_CNT_W'(32);
        regs_sched_qcfg[q].reservation = '0;
      end
      regs_sched_qcfg[1].reservation = SLOT_CNT_W'(12);
    end

    for (int tag = 0; tag < num_jobs; tag++) begin
      make_job(tag);
      queue_fifo[job_desc[tag].queue].push_back(tag);
    end

    @(posedge clk);
    regs_all_enable         <= 1'b1;
    regs_sched_queue_enable <= '1;

    abort_queue = 4;
    abort_cycle = cycle + 3000;
    while (records_seen < num_jobs || sched_regs_slots_used != '0) begin
      @(posedge clk);
      if (stress != 0 && cycle == abort_cycle) begin
        queue_aborted[abort_queue] = 1'b1;
        regs_sched_abort_set[abort_queue] <= 1'b1;
        regs_sched_queue_enable[abort_queue] <= 1'b0;
      end else begin
        regs_sched_abort_set <= '0;
      end
      if (sched_retry_drop_valid) drops_seen++;
      if (retry_sched_stop_valid) stops_seen++;
      if (sched_regs_abort_done[abort_queue]) begin
        abort_done_seen++;
        if (queue_live[abort_queue] != 0 || queue_fifo[abort_queue].size() != 0) begin
          fail("abort done with jobs left");
        end
      end
    end
    draining = 1'b1;
    repeat (200) @(posedge clk);
    if (records_seen != num_jobs) fail("extra records");
    for (int tag = 0; tag < num_jobs; tag++) begin
      if (job_records[tag] != 1) fail($sformatf("job %0d has %0d records", tag, job_records[tag]));
    end
    if (packets.size() != 0) fail("reads still in flight");
    if (stress != 0 && abort_done_seen != 1) fail("queue abort did not finish once");
    if (fair != 0) check_shares();
    if (fair == 0) begin
      $display("stalled decodes %0d, lost to faults %0d, records with stalls %0d",
               stall_results, stall_faults, stall_records);
      $display("jobs stalled at two stages and converged at the third: %0d, %0d after a fault",
               stall_jobs_ok, stall_faults_ok);
      if (stall_results == 0 || stall_records == 0) fail("no stalled decode was counted");
      if (stall_jobs_ok == 0) fail("no job stalled twice and converged");
      if (faults != 0 && stall_faults_ok == 0) begin
        fail("no stalled decode was repeated after an engine fault");
      end
    end
    if (events_retry != injected_retry || events_sched != injected_sched) begin
      fail($sformatf(
           "upsets %0d and %0d, events %0d and %0d",
           injected_retry,
           injected_sched,
           events_retry,
           events_sched
           ));
    end
    if (phases != 0) begin
      for (int k = 0; k < NUM_KINDS; k++) begin
        $display("upsets of %s slots: %0d", kind_name[k], kind_upsets[k]);
        if (kind_upsets[k] < MIN_KIND_UPSETS) begin
          fail($sformatf("too few upsets of %s slots", kind_name[k]));
        end
      end
      for (int k = 0; k < NUM_ISSUE_STATES; k++) begin
        $display("upsets of issue state %0d: %0d", k, issue_upsets[k]);
        if (issue_upsets[k] < MIN_KIND_UPSETS) begin
          fail($sformatf("too few upsets of issue state %0d", k));
        end
      end
      for (int k = 0; k < NUM_ADMIT_STATES; k++) begin
        $display("upsets of admission state %0d: %0d", k, admit_upsets[k]);
        if (admit_upsets[k] < MIN_KIND_UPSETS) begin
          fail($sformatf("too few upsets of admission state %0d", k));
        end
      end
      $display("revokes %0d", revokes_seen);
      if (status_count[ST_CTRL_FAULT] == 0) fail("no job ended with CTRL_FAULT");
    end
    if (faults != 0) begin
      $display("upsets: retry %0d, scheduler %0d", injected_retry, injected_sched);
      if (status_count[ST_SENSE_ERROR] == 0) fail("no job ended with SENSE_ERROR");
      if (status_count[ST_CTRL_FAULT] == 0) fail("no job ended with CTRL_FAULT");
    end
    if (epochs != 0) begin
      int most;
      most = 0;
      for (int s = 0; s < NUM_SLOTS; s++) if (stage_starts[s] > most) most = stage_starts[s];
      $display("most stages in one slot: %0d", most);
      if (most <= 2 * CARRY_STAGES) fail("no slot carried out of the epoch's low six bits twice");
    end
    if (neighbor != 0) begin
      $display("neighbor reads %0d, neighbor stages without a read %0d", neighbor_reads,
               neighbor_skips);
      if (neighbor_reads == 0 || neighbor_skips == 0) fail("too few neighbor stages");
    end
    $display("jobs %0d, slow reads %0d, mislabelled %0d, cycles %0d, stops %0d, drops %0d",
             num_jobs, slow_reads, mislabels, cycle, stops_seen, drops_seen);
    for (int k = 0; k < 12; k++) begin
      if (status_count[k] != 0) $display("  status %0d: %0d records", k, status_count[k]);
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // cycle count and hang watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        $display("slot %0d phase %b out %b flags e%0d ep%0d rd%0d rp%0d cp%0d sp%0d ss%0d tag %0d",
                 s, u_retry.slot_q[s].phase, u_retry.slot_q[s].outstanding, u_retry.slot_q[s].ended,
                 u_retry.slot_q[s].end_pending, u_retry.slot_q[s].record_done,
                 u_retry.slot_q[s].ready_pending, u_retry.slot_q[s].clear_pending,
                 u_retry.slot_q[s].stop_pending, u_retry.slot_q[s].stop_sent, slot_tag[s]);
      end
      for (int q = 0; q < TEST_QUEUES; q++) begin
        $display("queue %0d fifo %0d live %0d held %0d list %0d", q, queue_fifo[q].size(),
                 queue_live[q], u_sched.queue_held_q[q], u_sched.list_valid_q[q]);
      end
      $display("free %b used %0d engines %0d %0d packets %0d", u_sched.slot_free_q,
               sched_regs_slots_used, engine_busy[0], engine_busy[1], packets.size());
      $error("cycle limit: %0d records of %0d", records_seen, num_jobs);
      $fatal(1, "tb_sched_retry: hang");
    end
  end

endmodule

// =============================================================================
// tb_lsh_sched.sv : scheduler dispatch, revoke and fairness testbench
// =============================================================================

module tb_lsh_sched;

  import lsh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ENGINES = 2;
  localparam int MAX_JOBS = 4096;
  localparam int CYCLE_LIMIT = 4_000_000;

  // engine model timing
  localparam int ITER_MODEL = 300;
  localparam int FILL_MODEL = 40;
  localparam int LOAD_CYCLES = 152;
  localparam int HEAVY_CAP = 8;
  localparam int LIGHT_CAP = 3;
  localparam int HEAVY_CYCLES = HEAVY_CAP * ITER_MODEL + FILL_MODEL;

  // scheduler charge, as the specification sets it
  localparam int ITER_CHARGE = 896;
  localparam int FILL_CHARGE = 128;

  // checks
  localparam int FAIR_WINDOW = 256;
  localparam real FAIR_TOLERANCE = 0.10;
  localparam int S1_SLACK = 64;

  localparam int IDLE_WAIT_LIMIT = 40;

  // first-pass engine model
  localparam int FP_LOAD_CYCLES = 150;
  localparam int FP_CAPPED_CAP = 32;
  localparam int FP_WINDOW = 128;
  localparam int FP_SLACK = 64;

  localparam int MODE_S1 = 0;
  localparam int MODE_FAIR = 1;
  localparam int MODE_RACE = 2;
  localparam int MODE_IDLE = 3;
  localparam int MODE_FP_ORDER = 4;
  localparam int MODE_FP_FAIR = 5;
  localparam int MODE_FP_ABORT = 6;
  localparam int MODE_FP_MIX = 7;
  localparam int MODE_FP_S1 = 8;
  localparam int MODE_STOP_DISPATCH = 9;
  localparam int MODE_FP_WINDOW = 10;
  localparam int MODE_FP_END_ORDER = 11;
  localparam int MODE_FORCE = 12;
  localparam int MODE_FP_WAIT = 13;
  localparam int MODE_FP_SHARE = 14;

  // first passes of the wait and share modes, timed as lsh_bf runs them
  localparam int FP_SHORT_CAP = 2;
  localparam int FP_WAIT_AHEAD = 2;
  localparam int FP_SHARE_WINDOW = 256;
  localparam real FP_SHARE_LOW = 0.45;
  localparam real FP_SHARE_HIGH = 0.55;
  localparam int MODE_SHARE = 15;

  // share mode: decodes of the same length, or a capped queue beside light ones
  localparam int SAME_CAP = 2;
  localparam int SAME_CYCLES = SAME_CAP * ITER_MODEL + FILL_MODEL;
  localparam int SHARE_QUEUES[3] = '{8, 24, 16};

  // drain modes: a light queue fed one job at a time beside a heavy backlog
  localparam int MODE_DRAIN = 16;
  localparam int MODE_FP_DRAIN = 17;
  localparam int DRAIN_HEAVY_WEIGHT = 7;
  localparam int DRAIN_LIGHT_WEIGHT = 1;
  localparam int DRAIN_HEAVY_SLOTS = 8;
  localparam int DRAIN_GAP_MIN = 200;
  localparam int DRAIN_GAP_MAX = 400;

  // ===========================================================================
  // Clock, reset and failure
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_lsh_sched: watchdog at cycle %0d", cycle);
  end

  task automatic fail(input string message);
    errors++;
    $error("tb_lsh_sched: %s", message);
    $fatal(1, "tb_lsh_sched: %s", message);
  endtask

  // ===========================================================================
  // Stimulus seeds
  // ===========================================================================

  // Each always block that draws seeds itself from +seed at its first run,
  // with a stream number of its own, because a simulator may seed static
  // processes from its own seed and not from $urandom(seed) of the sequence.
  localparam int STREAM_RETRY = 0;
  localparam int STREAM_ENGINE = 1;
  localparam int STREAMS = STREAM_ENGINE + ENGINES;

  int unsigned stimulus_digest[STREAMS];
  bit          stream_seeded  [STREAMS];

  function automatic int unsigned stream_seed(input int stream);
    int unsigned base;
    if (!$value$plusargs("seed=%d", base)) base = 1;
    return base * 32'd1_000_003 + 32'(stream);
  endfunction

  // In Verilator every process draws from the one generator that the
  // initial $urandom(seed) sets, so the streams are left as they were there,
  // which keeps the light-job cases that sched_s1 measures at its seed.
  task automatic seed_stream(input int stream);
    if (!stream_seeded[stream]) begin
`ifndef VERILATOR
      process::self().srandom(stream_seed(stream));
`endif
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // every draw of a stream is folded into its digest
  function automatic int draw(input int stream, input int low, input int high);
    int unsigned value;
    value = $urandom_range(high, low);
    stimulus_digest[stream] = stimulus_digest[stream] * 32'd31 + value;
    return int'(value);
  endfunction

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                          regs_all_enable;
  logic                          regs_all_active_bank;
  logic                          regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                   regs_all_tbl_wr;
  logic         [NUM_QUEUES-1:0] regs_sched_queue_enable;
  lsh_qcfg_t                     regs_sched_qcfg              [NUM_QUEUES];
  logic         [          15:0] regs_sched_quantum;
  logic         [NUM_QUEUES-1:0] regs_sched_abort_set;
  logic         [NUM_QUEUES-1:0] sched_regs_abort_done;
  logic         [SLOT_CNT_W-1:0] sched_regs_slots_used;
  logic                          sched_regs_event_valid;
  lsh_event_t                    sched_regs_event;
  logic         [NUM_QUEUES-1:0] intake_sched_nonempty;
  logic                          sched_intake_peek_valid;
  logic         [   QUEUE_W-1:0] sched_intake_peek_queue;
  logic                          intake_sched_peek_ready;
  logic                          intake_sched_head_valid;
  lsh_desc_t                     intake_sched_head;
  logic                          sched_intake_pop;
  logic                          sched_retry_admit_valid;
  lsh_admit_t                    sched_retry_admit;
  logic                          sched_retry_admit_abort;
  logic         [NUM_QUEUES-1:0] sched_retry_abort;
  logic                          retry_sched_ready_valid;
  lsh_job_ctx_t                  retry_sched_ready;
  logic                          retry_sched_release_valid;
  logic         [    SLOT_W-1:0] retry_sched_release_slot;
  logic                          retry_sched_stop_valid;
  logic         [    SLOT_W-1:0] retry_sched_stop_slot;
  logic                          sched_retry_drop_valid;
  logic         [    SLOT_W-1:0] sched_retry_drop_slot;
  logic                          sched_engine_dispatch_valid  [   ENGINES];
  logic                          engine_sched_dispatch_ready  [   ENGINES];
  lsh_job_ctx_t                  sched_engine_dispatch        [   ENGINES];
  logic                          sched_engine_revoke_valid    [   ENGINES];
  logic                          engine_sched_revoke_ack_valid[   ENGINES];
  logic                          engine_sched_revoke_ack_hit  [   ENGINES];
  logic                          engine_sched_start_valid     [   ENGINES];
  logic                          engine_sched_end_valid       [   ENGINES];
  logic         [   CYCLE_W-1:0] engine_sched_end_cycles      [   ENGINES];
  logic                          sched_bf_dispatch_valid;
  logic                          bf_sched_dispatch_ready;
  lsh_job_ctx_t                  sched_bf_dispatch;
  logic                          sched_bf_dispatch_stop;
  logic                          bf_sched_start_valid;
  logic                          bf_sched_end_valid;
  logic         [   CYCLE_W-1:0] bf_sched_end_cycles;
  lsh_jid_t                      bf_sched_end_jid;

  lsh_sched #(
      .NUM_ENGINES(ENGINES),
      .ITER_CYCLES(ITER_CHARGE),
      .FILL_CYCLES(FILL_CHARGE)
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
      .bf_sched_dispatch_ready      (bf_sched_dispatch_ready),
      .sched_bf_dispatch            (sched_bf_dispatch),
      .sched_bf_dispatch_stop       (sched_bf_dispatch_stop),
      .bf_sched_start_valid         (bf_sched_start_valid),
      .bf_sched_end_valid           (bf_sched_end_valid),
      .bf_sched_end_cycles          (bf_sched_end_cycles),
      .bf_sched_end_jid             (bf_sched_end_jid)
  );

  // ===========================================================================
  // Job records
  // ===========================================================================

  int mode;
  bit heavy_backlog;
  int num_jobs;
  int engines_used;
  int seed;

  int job_queue     [  MAX_JOBS];
  int job_cycles    [  MAX_JOBS];
  int job_slot      [  MAX_JOBS];
  int job_ready_at  [  MAX_JOBS];
  int job_start_at  [  MAX_JOBS];
  int job_loaded_at [  MAX_JOBS];
  int job_decodes   [  MAX_JOBS];
  int job_done      [  MAX_JOBS];
  int job_done_at   [  MAX_JOBS];
  int job_revoked   [  MAX_JOBS];
  bit job_stopped   [  MAX_JOBS];
  int job_stop_at   [  MAX_JOBS];
  int slot_tag      [ NUM_SLOTS];
  bit slot_live     [ NUM_SLOTS];
  int intake_fifo   [NUM_QUEUES] [$];
  int queue_waiting [NUM_QUEUES];
  int job_profile   [  MAX_JOBS];
  bit job_fp        [  MAX_JOBS];
  bit job_next_fp   [  MAX_JOBS];
  bit job_fp_fault  [  MAX_JOBS];
  bit job_fp_passes [  MAX_JOBS];
  int job_fp_cycles [  MAX_JOBS];
  int job_fp_runs   [  MAX_JOBS];
  int job_fp_ends   [  MAX_JOBS];
  int job_fp_ready  [  MAX_JOBS];
  int job_fp_done   [  MAX_JOBS];
  bit job_fp_sent   [  MAX_JOBS];
  bit job_abort_adm [  MAX_JOBS];
  bit fp_mode;
  int admitted;
  int completed;
  int revokes;
  int revoke_hits;
  int drops;

  // decode ends in order, for the fairness windows
  int end_queue     [         $];
  int end_cycles    [         $];
  bit end_backlogged[         $];

  // queues, weights and profile caps of the share and latency modes
  int share_count;
  int share_weight[3];
  bit share_mixed;
  int light_iters;
  int every_cap;
  int idle_wait_limit;

  // Jobs of the share mode go to each queue in proportion to the decodes that
  // its weight buys, so that every queue runs out of jobs at about one time.
  function automatic int share_job_queue(input int tag);
    real rate [3];
    real total;
    real pick;
    total = 0.0;
    for (int k = 0; k < share_count; k++) begin
      rate[k] = real'(share_weight[k]);
      if (share_mixed) begin
        rate[k] = rate[k] / real'(k == 0 ? HEAVY_CYCLES : 2 * ITER_MODEL + FILL_MODEL);
      end
      total += rate[k];
    end
    pick = total * real'($urandom_range(0, 9999)) / 10000.0;
    for (int k = 0; k < share_count; k++) begin
      if (pick < rate[k]) return k;
      pick -= rate[k];
    end
    return share_count - 1;
  endfunction

  // Capped-decode charge of a profile cap
  function automatic int capped_charge(input int cap);
    return (cap == 0 ? 1 : cap > MAX_ITER ? MAX_ITER : cap) * ITER_CHARGE + FILL_CHARGE;
  endfunction

  // Longest run of top-up cycles: a queue owes at most the charge of the
  // longest profile and gains (weight x QUANTUM) >> s a cycle, where s is the
  // smallest shift that brings the largest weight's credit under that charge.
  function automatic int topup_cycles_max();
    int     charge_max;
    int     weight_min;
    int     weight_max;
    int     shift;
    longint credit_min;
    charge_max = capped_charge(every_cap != 0 ? every_cap : MAX_ITER);
    if (mode == MODE_SHARE && share_mixed) charge_max = capped_charge(HEAVY_CAP);
    weight_min = 255;
    weight_max = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (regs_sched_qcfg[q].weight < weight_min) weight_min = regs_sched_qcfg[q].weight;
      if (regs_sched_qcfg[q].weight > weight_max) weight_max = regs_sched_qcfg[q].weight;
    end
    shift = 0;
    while ((longint'(weight_max) * regs_sched_quantum >> shift) > charge_max) shift++;
    credit_min = longint'(weight_min) * regs_sched_quantum >> shift;
    return int'((charge_max + credit_min - 1) / credit_min);
  endfunction

  // Fairness windows count only while every measured queue has jobs waiting.
  function automatic bit both_backlogged();
    if (mode == MODE_DRAIN || mode == MODE_FP_DRAIN) return intake_fifo[0].size() != 0;
    if (mode != MODE_SHARE) return intake_fifo[0].size() != 0 && intake_fifo[1].size() != 0;
    for (int k = 0; k < share_count; k++) begin
      if (intake_fifo[SHARE_QUEUES[k]].size() == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic lsh_desc_t job_desc(input int tag);
    lsh_desc_t desc;
    desc           = '0;
    desc.queue     = QUEUE_W'(job_queue[tag]);
    desc.profile   = PROFILE_W'(job_profile[tag]);
    desc.page_type = PTYPE_W'(tag % 4);
    desc.dest_addr = ADDR_W'(tag);
    desc.tag       = TAG_W'(tag);
    return desc;
  endfunction


  // ===========================================================================
  // First-pass jobs
  // ===========================================================================

  // Caps 0 and 40 are out of range and run as 1 and 32.
  function automatic int fp_profile_cap(input int profile);
    int caps[NUM_PROFILES] = '{32, 8, 4, 1, 16, 2, 0, 40};
    return caps[profile];
  endfunction

  function automatic int fp_cap_run(input int cap);
    return cap == 0 ? 1 : cap > 32 ? 32 : cap;
  endfunction

  bit fp_abort_sent;
  bit [NUM_QUEUES-1:0] fp_abort_listed;

  // Engine cycles of a first pass of the given iterations in lsh_bf
  function automatic int fp_engine_cycles(input int iterations);
    return 148 * iterations + 159;
  endfunction

  // The capped queue 0 of the fairness and latency modes always fails its
  // first pass, the light queue 1 converges in one or two iterations. In the
  // wait and share modes every cap is 2, queue 0 runs to it and queue 1
  // converges in one iteration. In the drain mode queue 1 converges at the cap.
  function automatic void fp_job(input int tag);
    int cap;
    int iterations;
    if (mode == MODE_FP_DRAIN) begin
      job_fp[tag]        = 1'b1;
      job_profile[tag]   = job_queue[tag] == 0 ? 0 : 1;
      job_fp_passes[tag] = job_queue[tag] != 0;
      job_fp_cycles[tag] = fp_engine_cycles(FP_SHORT_CAP);
      return;
    end
    if (mode == MODE_FP_WAIT || mode == MODE_FP_SHARE) begin
      job_fp[tag]        = 1'b1;
      job_profile[tag]   = job_queue[tag] == 0 ? 0 : 1;
      job_fp_passes[tag] = job_queue[tag] != 0;
      job_fp_cycles[tag] = fp_engine_cycles(job_queue[tag] == 0 ? FP_SHORT_CAP : 1);
      return;
    end
    if (mode == MODE_FP_FAIR || mode == MODE_FP_S1) begin
      job_fp[tag]      = 1'b1;
      job_profile[tag] = job_queue[tag] == 0 ? 0 : 1;
      if (job_queue[tag] == 0) begin
        job_fp_passes[tag] = 1'b0;
        job_fp_cycles[tag] = fp_decode_cycles(fp_cap_run(fp_profile_cap(0)));
      end else begin
        job_fp_passes[tag] = 1'b1;
        job_fp_cycles[tag] = fp_decode_cycles(int'($urandom_range(1, 2)));
      end
      return;
    end
    job_fp[tag]        = mode == MODE_FP_MIX ? $urandom_range(0, 2) != 0 : 1'b1;
    job_profile[tag]   = int'($urandom_range(0, NUM_PROFILES - 1));
    cap                = fp_cap_run(fp_profile_cap(job_profile[tag]));
    iterations         = int'($urandom_range(0, cap));
    job_fp_passes[tag] = $urandom_range(0, 1) == 1;
    job_fp_cycles[tag] = fp_decode_cycles(job_fp_passes[tag] ? iterations : cap);
    job_fp_fault[tag]  = job_fp[tag] && $urandom_range(0, 9) == 0;
  endfunction

  // ===========================================================================
  // Intake model
  // ===========================================================================

  int peek_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_sched_nonempty   <= '0;
      intake_sched_head_valid <= 1'b0;
      intake_sched_head       <= '0;
    end else begin
      intake_sched_head_valid <= 1'b0;
      if (sched_intake_peek_valid && intake_sched_peek_ready) begin
        peek_queue = int'(sched_intake_peek_queue);
        if (intake_fifo[peek_queue].size() != 0) begin
          intake_sched_head_valid <= 1'b1;
          intake_sched_head       <= job_desc(intake_fifo[peek_queue][0]);
        end
      end
      if (sched_intake_pop) begin
        int tag;
        if (intake_fifo[peek_queue].size() == 0) fail("pop of an empty queue");
        tag = intake_fifo[peek_queue].pop_front();
        if (!sched_retry_admit_valid || sched_retry_admit.desc.tag != TAG_W'(tag)) begin
          fail("admission does not match the popped head");
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        intake_sched_nonempty[q] <= intake_fifo[q].size() != 0;
      end
    end
  end

  assign intake_sched_peek_ready = 1'b1;

  // ===========================================================================
  // Retry model: ready after admission, release after the job ends
  // ===========================================================================

  localparam int FP_RESULT_CONVERGED = 0;
  localparam int FP_RESULT_FAILED = 1;
  localparam int FP_RESULT_FAULT = 2;
  localparam int FP_RESULT_ABORTED = 3;

  int ready_list  [$];
  int ready_due   [$];
  int fp_result_tag [$];
  int fp_result_kind[$];
  bit stop_queued [MAX_JOBS];
  int fp_drops;
  int release_list[$];
  int release_due [$];
  int stop_request[$];
  int stop_timed_tag[$];
  int stop_timed_due[$];
  int stops_on_the_way;

  task automatic job_complete(input int tag);
    if (job_done[tag] != 0) fail($sformatf("job %0d completed twice", tag));
    job_done[tag] = 1;
    job_done_at[tag] = cycle;
    completed++;
    release_list.push_back(tag);
    release_due.push_back(cycle + 3);
  endtask

  always @(posedge clk or negedge rst_n) begin
    seed_stream(STREAM_RETRY);
    if (!rst_n) begin
      retry_sched_ready_valid   <= 1'b0;
      retry_sched_ready         <= '0;
      retry_sched_release_valid <= 1'b0;
      retry_sched_release_slot  <= '0;
      retry_sched_stop_valid    <= 1'b0;
      retry_sched_stop_slot     <= '0;
    end else begin
      retry_sched_ready_valid   <= 1'b0;
      retry_sched_release_valid <= 1'b0;
      retry_sched_stop_valid    <= 1'b0;

      if (sched_retry_admit_valid) begin
        int tag;
        tag = int'(sched_retry_admit.desc.tag);
        if (slot_live[sched_retry_admit.slot]) fail("admission into a live slot");
        slot_live[sched_retry_admit.slot] = 1'b1;
        slot_tag[sched_retry_admit.slot]  = tag;
        job_slot[tag]                     = int'(sched_retry_admit.slot);
        admitted++;
        if (sched_retry_admit_abort) begin
          job_abort_adm[tag] = 1'b1;
          job_stopped[tag]   = 1'b1;
          job_complete(tag);
        end else begin
          ready_list.push_back(tag);
          // S1 holds the heavy job back so that the idle bank is often free
          if (mode == MODE_S1 && job_queue[tag] == 0 && !heavy_backlog) begin
            ready_due.push_back(cycle + draw(STREAM_RETRY, 300, 600));
          end else begin
            ready_due.push_back(cycle + draw(STREAM_RETRY, 4, 24));
          end
        end
      end

      // first-pass results: a fault comes back at the head, a failed first
      // pass goes on to a min-sum decode
      while (fp_result_tag.size() != 0) begin
        int tag;
        int kind;
        tag  = fp_result_tag.pop_front();
        kind = fp_result_kind.pop_front();
        if (kind == FP_RESULT_FAULT) begin
          job_next_fp[tag] = 1'b1;
          ready_list.push_front(tag);
          ready_due.push_front(cycle + 3);
        end else if (kind == FP_RESULT_FAILED) begin
          job_next_fp[tag] = 1'b0;
          ready_list.push_back(tag);
          ready_due.push_back(cycle + 6);
        end else begin
          if (kind == FP_RESULT_CONVERGED) job_fp_done[tag] = 1;
          job_complete(tag);
        end
      end

      // stops aimed at first-pass jobs on their lists
      if (mode == MODE_FP_ABORT && retry_sched_ready_valid && retry_sched_ready.first_pass && draw(
              STREAM_RETRY, 0, 7
          ) == 0) begin
        stop_request.push_back(slot_tag[retry_sched_ready.jid.slot]);
      end

      // a queue under abort has its jobs stopped
      if (fp_mode) begin
        for (int tag = 0; tag < num_jobs; tag++) begin
          if (sched_retry_abort[job_queue[tag]] && slot_live[job_slot[tag]]
              && slot_tag[job_slot[tag]] == tag && job_done[tag] == 0 && !job_stopped[tag]
              && !stop_queued[tag]) begin
            stop_queued[tag] = 1'b1;
            stop_request.push_back(tag);
          end
        end
      end

      // one ready per cycle
      for (int k = 0; k < ready_list.size(); k++) begin
        if (ready_due[k] <= cycle) begin
          int tag;
          tag = ready_list[k];
          retry_sched_ready_valid      <= 1'b1;
          retry_sched_ready            <= '0;
          retry_sched_ready.jid.epoch  <= EPOCH_W'(tag);
          retry_sched_ready.jid.slot   <= SLOT_W'(job_slot[tag]);
          retry_sched_ready.queue      <= QUEUE_W'(job_queue[tag]);
          retry_sched_ready.profile    <= PROFILE_W'(job_profile[tag]);
          retry_sched_ready.first_pass <= job_next_fp[tag];
          retry_sched_ready.page_type  <= PTYPE_W'(tag % 4);
          retry_sched_ready.dest_addr  <= ADDR_W'(tag);
          if (job_next_fp[tag]) begin
            job_fp_ready[tag] = cycle + 1;
          end else begin
            job_ready_at[tag] = cycle + 1;
            queue_waiting[job_queue[tag]]++;
          end
          // stops around the pop and the hand-over to an engine
          if (mode == MODE_STOP_DISPATCH && draw(STREAM_RETRY, 0, 2) == 0) begin
            stop_timed_tag.push_back(tag);
            stop_timed_due.push_back(cycle + draw(STREAM_RETRY, 1, 6));
          end
          ready_list.delete(k);
          ready_due.delete(k);
          break;
        end
      end

      // one release per cycle
      if (release_list.size() != 0 && release_due[0] <= cycle) begin
        int tag;
        tag = release_list.pop_front();
        void'(release_due.pop_front());
        retry_sched_release_valid <= 1'b1;
        retry_sched_release_slot  <= SLOT_W'(job_slot[tag]);
        slot_live[job_slot[tag]] = 1'b0;
      end

      // and stops aimed at the cycles after a pop
      if (mode == MODE_STOP_DISPATCH && u_sched.dispatch_fire && draw(
              STREAM_RETRY, 0, 3
          ) == 0) begin
        stop_timed_tag.push_back(slot_tag[u_sched.pop_slot]);
        stop_timed_due.push_back(cycle + draw(STREAM_RETRY, 0, 1));
      end

      for (int k = 0; k < stop_timed_tag.size(); k++) begin
        if (stop_timed_due[k] <= cycle) begin
          stop_request.push_back(stop_timed_tag[k]);
          stop_timed_tag.delete(k);
          stop_timed_due.delete(k);
          break;
        end
      end

      // stop pulse, seen by the scheduler and the engines
      if (stop_request.size() != 0) begin
        int tag;
        tag = stop_request.pop_front();
        if (!job_stopped[tag] && job_done[tag] == 0) begin
          job_stopped[tag] = 1'b1;
          job_stop_at[tag] = cycle;
          retry_sched_stop_valid <= 1'b1;
          retry_sched_stop_slot  <= SLOT_W'(job_slot[tag]);
          // a job between its result and its next ready message ends here
          for (int k = 0; k < ready_list.size(); k++) begin
            if (ready_list[k] == tag) begin
              ready_list.delete(k);
              ready_due.delete(k);
              job_complete(tag);
              break;
            end
          end
        end
      end

      if (sched_retry_drop_valid) begin
        int tag;
        tag = slot_tag[sched_retry_drop_slot];
        if (!job_stopped[tag]) fail($sformatf("drop of job %0d that was not stopped", tag));
        drops++;
        if (job_next_fp[tag]) begin
          fp_drops++;
        end else begin
          queue_waiting[job_queue[tag]]--;
        end
        job_complete(tag);
      end
    end
  end

  // ===========================================================================
  // Picks after a revoke
  // ===========================================================================

  // A revoke forces one pick of its target queue. The force mode counts the
  // targets that are eligible again before the next pick, where a force left
  // standing would take that pick as well.
  int forced_picks;
  int forced_again;
  bit force_watch;
  int force_watch_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_watch <= 1'b0;
    end else begin
      if (force_watch && u_sched.u_engines.queue_eligible[force_watch_queue]) begin
        forced_again++;
        force_watch <= 1'b0;
      end
      if (u_sched.dispatch_fire) begin
        force_watch <= 1'b0;
        if (u_sched.u_engines.force_valid
            && u_sched.u_engines.queue_eligible[u_sched.u_engines.force_queue]) begin
          forced_picks++;
          force_watch       <= 1'b1;
          force_watch_queue <= int'(u_sched.u_engines.force_queue);
        end
      end
    end
  end

  // ===========================================================================
  // Engine models with a loaded and a decoding job
  // ===========================================================================

  logic engine_start_wins[ENGINES];

  // The mix mode opens the engines' ready in the same cycles, so that the
  // first-pass and min-sum dispatches meet.
  localparam int MIX_PERIOD = 16;
  logic mix_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mix_window <= 1'b0;
    else mix_window <= cycle % MIX_PERIOD == MIX_PERIOD - 1;
  end
  bit engine_decoding  [ENGINES];
  int engine_queue     [ENGINES];
  int idle_wait_worst;
  int idle_wait_engine;

  // A queue decoding on one engine is barred from the idle bank of an engine
  // decoding another queue. A barred queue with a capped decode of credit
  // may enter too, but the check leaves those queues out.
  function automatic bit bank_open(input int engine, input int queue);
    for (int other = 0; other < ENGINES; other++) begin
      if (other != engine && engine_decoding[other] && engine_queue[other] == queue
          && engine_decoding[engine] && engine_queue[engine] != queue) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    bit loaded_valid;
    int loaded_tag;
    int loaded_ready_at;
    bit loaded_report;
    bit active_valid;
    int active_tag;
    int active_start;
    int active_end_at;
    bit start_now;

    assign engine_sched_dispatch_ready[e] = rst_n && !loaded_valid && e < engines_used
        && (mode != MODE_FP_MIX || mix_window);

    // Idle bank with a ready job that may enter it
    int idle_wait;

    always @(posedge clk) begin
      bit open_waiting;
      engine_decoding[e] = active_valid;
      engine_queue[e]    = job_queue[active_tag];
      open_waiting       = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_waiting[q] > 0 && bank_open(e, q)) open_waiting = 1'b1;
      end
      if (rst_n && engine_sched_dispatch_ready[e] && !sched_engine_dispatch_valid[e]
          && open_waiting) begin
        idle_wait++;
      end else begin
        idle_wait = 0;
      end
      if (idle_wait > idle_wait_worst) begin
        idle_wait_worst  = idle_wait;
        idle_wait_engine = e;
      end
    end

    always_comb begin
      start_now = rst_n && !active_valid && loaded_valid && !loaded_report
          && cycle >= loaded_ready_at && (!sched_engine_revoke_valid[e] || engine_start_wins[e]);
    end

    assign engine_sched_start_valid[e] = start_now;

    always @(posedge clk or negedge rst_n) begin
      seed_stream(STREAM_ENGINE + e);
      if (!rst_n) begin
        loaded_valid                     <= 1'b0;
        loaded_report                    <= 1'b0;
        active_valid                     <= 1'b0;
        engine_sched_revoke_ack_valid[e] <= 1'b0;
        engine_sched_revoke_ack_hit[e]   <= 1'b0;
        engine_sched_end_valid[e]        <= 1'b0;
        engine_sched_end_cycles[e]       <= '0;
        engine_start_wins[e]             <= 1'b0;
      end else begin
        bit revoke_hit;
        bit end_now;
        engine_sched_end_valid[e] <= 1'b0;
        engine_start_wins[e]      <= mode == MODE_RACE && draw(STREAM_ENGINE + e, 0, 3) == 0;

        // revoke answer
        revoke_hit = sched_engine_revoke_valid[e] && loaded_valid && !loaded_report && !start_now;
        engine_sched_revoke_ack_valid[e] <= sched_engine_revoke_valid[e];
        engine_sched_revoke_ack_hit[e]   <= revoke_hit;
        if (sched_engine_revoke_valid[e]) begin
          revokes++;
          if (!loaded_valid && !active_valid) fail("revoke of an idle engine");
        end
        if (revoke_hit) begin
          revoke_hits++;
          job_revoked[loaded_tag]++;
          queue_waiting[job_queue[loaded_tag]]++;
          loaded_valid <= 1'b0;
        end

        // stop of the loaded or the decoding job
        if (retry_sched_stop_valid) begin
          if (loaded_valid && !loaded_report && !revoke_hit && !start_now
              && job_slot[loaded_tag] == int'(retry_sched_stop_slot)) begin
            loaded_report <= 1'b1;
          end
          if (active_valid && job_slot[active_tag] == int'(retry_sched_stop_slot)
              && active_end_at > cycle + 2) begin
            active_end_at = cycle + 2;
          end
        end

        // decode start
        if (start_now) begin
          if (job_decodes[loaded_tag] != 0) fail($sformatf("job %0d decoded twice", loaded_tag));
          if (mode == MODE_STOP_DISPATCH && job_stopped[loaded_tag]
              && job_stop_at[loaded_tag] + 1 < cycle) begin
            fail($sformatf(
                 "job %0d decodes after its stop at cycle %0d", loaded_tag, job_stop_at[loaded_tag]
                 ));
          end
          active_valid <= 1'b1;
          active_tag   <= loaded_tag;
          active_start <= cycle;
          active_end_at = cycle + job_cycles[loaded_tag];
          job_start_at[loaded_tag] = cycle;
          loaded_valid <= 1'b0;
        end

        // decode end, then a loaded job that was stopped
        end_now = active_valid && cycle >= active_end_at;
        if (end_now) begin
          active_valid               <= 1'b0;
          engine_sched_end_valid[e]  <= 1'b1;
          engine_sched_end_cycles[e] <= CYCLE_W'(cycle - active_start);
          job_decodes[active_tag]++;
          end_queue.push_back(job_queue[active_tag]);
          end_cycles.push_back(cycle - active_start);
          end_backlogged.push_back(both_backlogged());
          job_complete(active_tag);
          if (mode == MODE_RACE && loaded_valid && !loaded_report && draw(
                  STREAM_ENGINE + e, 0, 3
              ) == 0) begin
            stop_request.push_back(loaded_tag);
          end
        end else if (loaded_valid && loaded_report && !revoke_hit) begin
          engine_sched_end_valid[e]  <= 1'b1;
          engine_sched_end_cycles[e] <= '0;
          loaded_valid               <= 1'b0;
          loaded_report              <= 1'b0;
          job_complete(loaded_tag);
        end

        // dispatch into the idle bank
        if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
          int tag;
          tag = slot_tag[sched_engine_dispatch[e].jid.slot];
          if (!slot_live[sched_engine_dispatch[e].jid.slot]) fail("dispatch of a free slot");
          if (int'(sched_engine_dispatch[e].queue) != job_queue[tag]
              || int'(sched_engine_dispatch[e].dest_addr) != tag) begin
            fail($sformatf("dispatch context of job %0d", tag));
          end
          if (job_done[tag] != 0) fail($sformatf("dispatch of finished job %0d", tag));
          queue_waiting[job_queue[tag]]--;
          if (job_stopped[tag]) stops_on_the_way++;
          loaded_valid    <= 1'b1;
          loaded_report   <= 1'b0;
          loaded_tag      <= tag;
          loaded_ready_at <= cycle + LOAD_CYCLES;
          job_loaded_at[tag] = cycle;
        end

        // a stop close to a revoke, in the revoke cycle or the answer cycle
        if (mode == MODE_RACE && sched_engine_revoke_valid[e] && draw(
                STREAM_ENGINE + e, 0, 3
            ) == 0) begin
          stop_request.push_back(loaded_tag);
        end
      end
    end
  end


  // ===========================================================================
  // First-pass engine model with two banks
  // ===========================================================================

  // A bank takes a job, loads it and holds it until its decode. One decode
  // runs at a time, the older loaded job first, and a job leaves at the end
  // of its decode or when a stop drops it before its decode.
  int fp_bank_tag       [         2];
  bit fp_bank_valid     [         2];
  int fp_bank_ready_at  [         2];
  int fp_bank_order     [         2];
  bit fp_bank_stop      [         2];
  lsh_jid_t fp_bank_jid [         2];
  int fp_active_bank;
  int fp_active_start;
  int fp_active_end_at;
  int fp_order_next;
  int fp_end_tag;
  int fp_decodes;
  int fp_cycles_by_queue[NUM_QUEUES];
  int fp_end_queue      [         $];
  int fp_end_cycles     [         $];
  bit fp_end_backlogged [         $];
  int fp_run_queue      [         $];
  int fp_run_start      [         $];
  int fp_run_end        [         $];
  int job_fp_start      [  MAX_JOBS];
  int fp_side_by_side;
  int fp_stop_second;
  int fp_early_ends;
  int fp_last_end;


  function automatic int fp_charge(input int cap);
    int iterations;
    iterations = cap == 0 ? 1 : cap > 32 ? 32 : cap;
    return 148 * (iterations + 1) + 16;
  endfunction

  // The unused part of a charge is refunded when it is more than the 16
  // cycles of drain that the charge allows.
  function automatic int fp_refund(input int charge, input int cycles);
    return charge - cycles > 16 ? charge - cycles : 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_bank_valid[0] = 1'b0;
      fp_bank_valid[1] = 1'b0;
      fp_active_bank   = -1;
      fp_order_next    = 0;
      fp_last_end      = 0;
      fp_end_tag              <= -1;
      bf_sched_dispatch_ready <= 1'b0;
      bf_sched_start_valid    <= 1'b0;
      bf_sched_end_valid      <= 1'b0;
      bf_sched_end_cycles     <= '0;
      bf_sched_end_jid        <= '0;
    end else begin
      bit ended;
      int bank;
      ended = 1'b0;
      bf_sched_start_valid <= 1'b0;
      bf_sched_end_valid   <= 1'b0;
      bf_sched_end_cycles  <= '0;

      // stop: a loaded job leaves at once, a decode ends two cycles later
      if (retry_sched_stop_valid) begin
        for (int b = 0; b < 2; b++) begin
          if (fp_bank_valid[b] && job_slot[fp_bank_tag[b]] == int'(retry_sched_stop_slot)) begin
            if (b == fp_active_bank) begin
              if (fp_active_end_at > cycle + 2) fp_active_end_at = cycle + 2;
            end else if (!ended) begin
              if (fp_bank_valid[1-b] && 1 - b != fp_active_bank
                  && fp_bank_order[1-b] < fp_bank_order[b]) begin
                fp_stop_second++;
              end
              ended = 1'b1;
              fp_bank_valid[b]    = 1'b0;
              fp_end_tag          <= fp_bank_tag[b];
              bf_sched_end_valid  <= 1'b1;
              bf_sched_end_cycles <= '0;
              bf_sched_end_jid    <= fp_bank_jid[b];
              fp_result_tag.push_back(fp_bank_tag[b]);
              fp_result_kind.push_back(FP_RESULT_ABORTED);
            end
          end
        end
      end

      // a job dispatched with its stop leaves as a loaded job does
      for (int b = 0; b < 2; b++) begin
        if (!ended && fp_bank_valid[b] && fp_bank_stop[b] && b != fp_active_bank) begin
          ended = 1'b1;
          fp_bank_valid[b]    = 1'b0;
          fp_end_tag          <= fp_bank_tag[b];
          bf_sched_end_valid  <= 1'b1;
          bf_sched_end_cycles <= '0;
          bf_sched_end_jid    <= fp_bank_jid[b];
          fp_result_tag.push_back(fp_bank_tag[b]);
          fp_result_kind.push_back(FP_RESULT_ABORTED);
        end
      end

      // decode end
      if (!ended && fp_active_bank >= 0 && cycle >= fp_active_end_at) begin
        int tag;
        int used;
        tag = fp_bank_tag[fp_active_bank];
        used = cycle - fp_active_start;
        ended = 1'b1;
        fp_last_end = cycle;
        bf_sched_end_jid    <= fp_bank_jid[fp_active_bank];
        fp_bank_valid[fp_active_bank] = 1'b0;
        fp_active_bank = -1;
        fp_end_tag          <= tag;
        bf_sched_end_valid  <= 1'b1;
        bf_sched_end_cycles <= CYCLE_W'(used);
        fp_decodes++;
        fp_cycles_by_queue[job_queue[tag]] += used;
        fp_end_queue.push_back(job_queue[tag]);
        fp_end_cycles.push_back(used);
        fp_run_queue.push_back(job_queue[tag]);
        fp_run_start.push_back(fp_active_start);
        fp_run_end.push_back(cycle);
        fp_end_backlogged.push_back(both_backlogged());
        job_fp_ends[tag] = cycle;
        fp_result_tag.push_back(tag);
        if (job_stopped[tag]) begin
          fp_result_kind.push_back(FP_RESULT_ABORTED);
        end else if (job_fp_fault[tag]) begin
          job_fp_fault[tag] = 1'b0;
          fp_result_kind.push_back(FP_RESULT_FAULT);
        end else begin
          job_fp_runs[tag]++;
          fp_result_kind.push_back(job_fp_passes[tag] ? FP_RESULT_CONVERGED : FP_RESULT_FAILED);
        end
      end

      // decode start, the older loaded job first
      // The end-order mode waits for a second loaded job after each end, and
      // then often hands the younger one back unloaded, as after a parity
      // error of its load, while the older one waits for its decode.
      if (fp_active_bank < 0 && (mode != MODE_FP_END_ORDER || cycle >= fp_last_end + 400
          || (fp_bank_valid[0] && fp_bank_valid[1] && cycle >= fp_bank_ready_at[0]
              && cycle >= fp_bank_ready_at[1]))) begin
        bank = -1;
        for (int b = 0; b < 2; b++) begin
          if (fp_bank_valid[b] && !fp_bank_stop[b] && cycle >= fp_bank_ready_at[b]
              && (bank < 0 || fp_bank_order[b] < fp_bank_order[bank])) begin
            bank = b;
          end
        end
        if (bank >= 0 && mode == MODE_FP_END_ORDER && !ended && fp_bank_valid[1-bank]
            && !fp_bank_stop[1-bank] && fp_bank_order[1-bank] > fp_bank_order[bank]
            && draw(STREAM_RETRY, 0, 1) == 0) begin
          ended = 1'b1;
          fp_last_end = cycle;
          fp_early_ends++;
          fp_bank_valid[1-bank] = 1'b0;
          fp_end_tag          <= fp_bank_tag[1-bank];
          bf_sched_end_valid  <= 1'b1;
          bf_sched_end_cycles <= '0;
          bf_sched_end_jid    <= fp_bank_jid[1-bank];
          fp_result_tag.push_back(fp_bank_tag[1-bank]);
          fp_result_kind.push_back(FP_RESULT_FAULT);
        end else if (bank >= 0) begin
          int tag;
          tag = fp_bank_tag[bank];
          if (job_stopped[tag]) fail($sformatf("first-pass decode of job %0d after its stop", tag));
          fp_active_bank = bank;
          fp_active_start = cycle;
          job_fp_start[tag] = cycle;
          fp_active_end_at = cycle + (job_fp_fault[tag] ? job_fp_cycles[tag] / 2 + 1 :
              job_fp_cycles[tag]);
          bf_sched_start_valid <= 1'b1;
        end
      end

      // dispatch into a free bank
      if (sched_bf_dispatch_valid && bf_sched_dispatch_ready) begin
        int tag;
        tag = slot_tag[sched_bf_dispatch.jid.slot];
        if (!slot_live[sched_bf_dispatch.jid.slot]) fail("first-pass dispatch of a free slot");
        if (!sched_bf_dispatch.first_pass || int'(sched_bf_dispatch.queue) != job_queue[tag]
            || int'(sched_bf_dispatch.dest_addr) != tag) begin
          fail($sformatf("first-pass dispatch context of job %0d", tag));
        end
        if (job_done[tag] != 0) fail($sformatf("first-pass dispatch of finished job %0d", tag));
        bank                   = fp_bank_valid[0] ? 1 : 0;
        fp_bank_valid[bank]    = 1'b1;
        fp_bank_tag[bank]      = tag;
        fp_bank_ready_at[bank] = cycle + FP_LOAD_CYCLES;
        fp_bank_order[bank]    = fp_order_next++;
        fp_bank_stop[bank]     = sched_bf_dispatch_stop;
        fp_bank_jid[bank]      = sched_bf_dispatch.jid;
        job_fp_sent[tag]       = 1'b1;
        if (sched_bf_dispatch_stop && !job_stopped[tag]) begin
          fail($sformatf("first-pass dispatch of job %0d with a stop it never had", tag));
        end
        // a stop of a job loaded behind another job that has not started
        if (mode == MODE_FP_ABORT && fp_bank_valid[1-bank] && 1 - bank != fp_active_bank && draw(
                STREAM_RETRY, 0, 1
            ) == 0) begin
          stop_request.push_back(tag);
        end
        for (int e = 0; e < ENGINES; e++) begin
          if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) fp_side_by_side++;
        end
      end
      bf_sched_dispatch_ready <= (!fp_bank_valid[0] || !fp_bank_valid[1])
          && ((mode != MODE_FP_MIX && mode != MODE_FP_WINDOW)
              || cycle % MIX_PERIOD == MIX_PERIOD - 1);
    end
  end

  // ===========================================================================
  // Stops between the first-pass pick and the handshake
  // ===========================================================================

  // In the window mode a stop is placed in the cycle of the pop, the cycle
  // of the context read, a cycle in which the dispatch waits for the engine,
  // or the cycle of the handshake. It is driven between clock edges, so that
  // the scheduler sees it in the same cycle as the step it aims at.
  localparam int WINDOW_POP = 0;
  localparam int WINDOW_FETCH = 1;
  localparam int WINDOW_WAIT = 2;
  localparam int WINDOW_HANDSHAKE = 3;

  int window_hits[4];
  bit window_fetch_next;
  int window_fetch_slot;
  int window_target;

  always @(negedge clk) begin
    if (!rst_n || mode != MODE_FP_WINDOW) begin
      window_fetch_next = 1'b0;
    end else begin
      int kind;
      int slot;
      kind = -1;
      slot = 0;
      if (u_sched.u_fp.dispatch_fire) begin
        kind = WINDOW_POP;
        slot = int'(u_sched.u_fp.pop_slot);
      end else if (window_fetch_next) begin
        kind = WINDOW_FETCH;
        slot = window_fetch_slot;
      end else if (sched_bf_dispatch_valid) begin
        kind = bf_sched_dispatch_ready ? WINDOW_HANDSHAKE : WINDOW_WAIT;
        slot = int'(sched_bf_dispatch.jid.slot);
      end
      window_fetch_next = u_sched.u_fp.dispatch_fire;
      window_fetch_slot = int'(u_sched.u_fp.pop_slot);

      // one job in three is aimed at, at one step drawn at its pop
      if (kind == WINDOW_POP) begin
        window_target = $urandom_range(0, 2) == 0 ? int'($urandom_range(0, 3)) : -1;
      end
      if (kind >= 0 && kind == window_target && !retry_sched_stop_valid
          && !job_stopped[slot_tag[slot]] && (kind != WINDOW_WAIT || $urandom_range(0, 3) == 0))
      begin
        job_stopped[slot_tag[slot]] = 1'b1;
        retry_sched_stop_valid = 1'b1;
        retry_sched_stop_slot  = SLOT_W'(slot);
        window_hits[kind]++;
      end
    end
  end

  // ===========================================================================
  // Refund of each job that leaves the first-pass engine
  // ===========================================================================

  // The end pulse names no job, so the arbiter must find the job itself,
  // a stopped one among two loaded jobs included.
  bit refund_expected;
  int refund_expected_queue;
  int refund_expected_amount;
  int refund_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      refund_expected = 1'b0;
      refund_checks   = 0;
    end else begin
      if (refund_expected) begin
        refund_checks++;
        if (!u_sched.u_fp.u_wdrr.refund_valid_q
            || int'(u_sched.u_fp.u_wdrr.refund_queue_q) != refund_expected_queue
            || int'(u_sched.u_fp.u_wdrr.refund_q) != refund_expected_amount) begin
          fail($sformatf(
               "first-pass refund %0d to queue %0d, expected %0d to queue %0d",
               u_sched.u_fp.u_wdrr.refund_q,
               u_sched.u_fp.u_wdrr.refund_queue_q,
               refund_expected_amount,
               refund_expected_queue
               ));
        end
      end
      refund_expected = bf_sched_end_valid;
      if (bf_sched_end_valid) begin
        int charge;
        charge = fp_charge(model_fp_cap[job_profile[fp_end_tag]]);
        refund_expected_queue = job_queue[fp_end_tag];
        refund_expected_amount = fp_refund(charge, int'(bf_sched_end_cycles));
      end
    end
  end

  // ===========================================================================
  // First-pass dispatch model from the deficit rules
  // ===========================================================================

  // The model takes the charge with the dispatch, the refund one cycle after
  // the end, and holds the pick and the top-up while a refund lands on a
  // backlogged queue without credit. A queue needs credit above zero, and a
  // top-up needs a free bank. A top-up is weight x QUANTUM shifted down by the
  // least amount that brings the largest of all queues to C_Fmax or below,
  // and at least 1. It is made also when no queue has a job listed, and it
  // raises a queue in debt with no job listed up to zero at most. Its
  // deficits are compared with the arbiter's in every cycle and its picks
  // with every dispatch.
  bit     model_on;
  int     model_list          [  NUM_QUEUES] [$];
  longint model_deficit       [  NUM_QUEUES];
  bit     model_empty         [  NUM_QUEUES];
  longint model_topup         [  NUM_QUEUES];
  int     model_last;
  int     model_pick          [           3];
  int     model_pick_tag      [           3];
  int     model_charge        [    MAX_JOBS];
  bit     model_refund_valid;
  int     model_refund_queue;
  int     model_refund;
  bit     model_handshake_q;
  int     model_fp_cap        [NUM_PROFILES];
  int     model_picks;
  int     model_topups;
  int     model_heads;
  int     model_dispatch_tag;
  bit     model_dispatch_seen;

  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      model_last          = NUM_QUEUES - 1;
      model_pick          = '{-1, -1, -1};
      model_refund_valid  = 1'b0;
      model_handshake_q   = 1'b0;
      model_dispatch_seen = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        model_list[q].delete();
        model_deficit[q] = 0;
        model_empty[q]   = 1'b1;
      end
    end else begin
      bit     backlog      [NUM_QUEUES];
      bit     pending      [NUM_QUEUES];
      bit     eligible     [NUM_QUEUES];
      bit     landing      [NUM_QUEUES];
      bit     any_eligible;
      bit     any_pending;
      bit     any_waiting;
      bit     free_bank;
      bit     replenish;
      int     picked;
      longint charge_max;
      longint credit;
      longint next;

      // the arbiter's deficits match the model's
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (longint'($signed(u_sched.u_fp.u_wdrr.deficit_q[q])) != model_deficit[q]) begin
          fail($sformatf(
               "first-pass deficit of queue %0d is %0d, model %0d",
               q,
               $signed(
                   u_sched.u_fp.u_wdrr.deficit_q[q]
               ),
               model_deficit[q]
               ));
        end
      end

      // each new dispatch is the pick of two cycles before
      if (sched_bf_dispatch_valid && !model_dispatch_seen) begin
        int tag;
        tag = slot_tag[sched_bf_dispatch.jid.slot];
        if (model_pick[1] < 0 || model_pick_tag[1] != tag) begin
          fail($sformatf(
               "first-pass dispatch of job %0d, model picked %0d two cycles before",
               tag,
               model_pick[1] < 0 ? -1 : model_pick_tag[1]
               ));
        end
      end else if (model_pick[1] >= 0) begin
        fail($sformatf("model picked job %0d with no dispatch", model_pick_tag[1]));
      end
      model_dispatch_seen = sched_bf_dispatch_valid && !bf_sched_dispatch_ready;

      // settings
      charge_max = 0;
      for (int p = 0; p < NUM_PROFILES; p++) begin
        if (fp_charge(model_fp_cap[p]) > charge_max) charge_max = fp_charge(model_fp_cap[p]);
      end
      begin
        longint credit_max;
        int     shift;
        credit_max = 0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          credit = longint'(regs_sched_qcfg[q].weight) * longint'(regs_sched_quantum);
          if (credit > credit_max) credit_max = credit;
        end
        shift = 0;
        while (credit_max > (charge_max << shift)) shift++;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          credit = (longint'(regs_sched_qcfg[q].weight) * longint'(regs_sched_quantum)) >> shift;
          model_topup[q] = credit == 0 ? 1 : credit;
        end
      end

      any_eligible = 1'b0;
      any_pending  = 1'b0;
      any_waiting  = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        backlog[q]  = model_list[q].size() != 0;
        pending[q]  = model_pick[0] == q || model_pick[1] == q;
        eligible[q] = backlog[q] && model_deficit[q] > 0 && !pending[q];
        landing[q]  = model_refund_valid && model_refund_queue == q;
        any_eligible |= eligible[q];
        any_pending |= pending[q];
        if (landing[q] && backlog[q] && model_deficit[q] <= 0 && !pending[q]) any_waiting = 1'b1;
      end

      // top-up only while a bank is free, then a pick after the last queue granted
      free_bank = bf_sched_dispatch_ready && !sched_bf_dispatch_valid && !model_handshake_q
          && model_pick[0] < 0;
      replenish = !any_eligible && !any_pending && !any_waiting && free_bank;
      if (replenish) model_topups++;
      picked = -1;
      if (free_bank && !any_waiting && any_eligible) begin
        for (int k = 1; k <= NUM_QUEUES; k++) begin
          int q;
          q = (model_last + k) % NUM_QUEUES;
          if (eligible[q] && picked < 0) picked = q;
        end
      end

      // deficits of the next cycle
      for (int q = 0; q < NUM_QUEUES; q++) begin
        next = model_deficit[q];
        if (landing[q]) next += model_refund;
        if (model_pick[1] == q) next -= model_charge[model_pick_tag[1]];
        if (replenish && backlog[q]) begin
          if (model_deficit[q] > 0) fail($sformatf("first-pass top-up of queue %0d in credit", q));
          next = next + model_topup[q];
        end
        if (replenish && !backlog[q] && model_deficit[q] < 0) next = next + model_topup[q];
        if (((!backlog[q] && !pending[q]) || (landing[q] && model_empty[q])) && next > 0) next = 0;
        model_deficit[q] = next;
        model_empty[q]   = !backlog[q] && !pending[q];
      end

      // refund of this cycle's end lands in the next
      model_refund_valid = bf_sched_end_valid;
      if (bf_sched_end_valid) begin
        model_refund_queue = job_queue[fp_end_tag];
        model_refund = fp_refund(model_charge[fp_end_tag], int'(bf_sched_end_cycles));
      end

      // lists: the pick leaves, a ready message joins
      model_pick[1] = model_pick[0];
      model_pick_tag[1] = model_pick_tag[0];
      model_pick[0] = picked;
      if (picked >= 0) begin
        int tag;
        tag = model_list[picked].pop_front();
        model_pick_tag[0] = tag;
        model_charge[tag] = fp_charge(model_fp_cap[job_profile[tag]]);
        model_last = picked;
        model_picks++;
      end
      if (retry_sched_ready_valid && retry_sched_ready.first_pass) begin
        int tag;
        tag = slot_tag[retry_sched_ready.jid.slot];
        if (job_fp_sent[tag]) begin
          model_list[job_queue[tag]].push_front(tag);
          model_heads++;
        end else begin
          model_list[job_queue[tag]].push_back(tag);
        end
      end
      model_handshake_q = sched_bf_dispatch_valid && bf_sched_dispatch_ready;
    end
  end

  // ===========================================================================
  // Light-job latency against the spec bound
  // ===========================================================================

  // A loaded light job decodes after the decode in front of it. A light queue
  // that comes back with no job on an engine owes its last decode less the
  // top-ups made since, and from ready it waits for at most one decode as
  // well, plus its own load.
  task automatic check_s1();
    int loaded_worst;
    int ready_worst;
    int behind;
    int waited;
    loaded_worst = 0;
    ready_worst  = 0;
    behind       = 0;
    waited       = 0;
    for (int tag = 0; tag < num_jobs; tag++) begin
      if (job_queue[tag] != 1) continue;
      if (job_revoked[tag] != 0) begin
        fail($sformatf("light job %0d revoked %0d times", tag, job_revoked[tag]));
      end
      if (job_start_at[tag] - job_loaded_at[tag] > LOAD_CYCLES + 2) behind++;
      if (job_start_at[tag] - job_ready_at[tag] > LOAD_CYCLES + S1_SLACK) waited++;
      if (job_start_at[tag] - job_loaded_at[tag] > loaded_worst) begin
        loaded_worst = job_start_at[tag] - job_loaded_at[tag];
      end
      if (job_start_at[tag] - job_ready_at[tag] > ready_worst) begin
        ready_worst = job_start_at[tag] - job_ready_at[tag];
      end
    end
    $display("s1: %0d light jobs loaded behind a decode, worst %0d from load, %0d from ready",
             behind, loaded_worst, ready_worst);
    $display("s1: %0d light jobs waited for a decode end, bound %0d from ready", waited,
             HEAVY_CYCLES + LOAD_CYCLES + S1_SLACK);
    // One-iteration light jobs are mostly revoked for rather than loaded
    // behind, so those runs ask only that some light job waited.
    if (light_iters == 0 && behind == 0) fail("no light job was loaded behind a heavy decode");
    if (light_iters != 0 && waited == 0) fail("no light job waited for a heavy decode");
    if (loaded_worst > HEAVY_CYCLES + S1_SLACK) begin
      fail("loaded light job waited behind more than one capped decode");
    end
    if (ready_worst > HEAVY_CYCLES + LOAD_CYCLES + S1_SLACK) begin
      fail("ready light job waited behind more than one capped decode");
    end
  endtask

  // ===========================================================================
  // Fairness windows
  // ===========================================================================

  task automatic check_fair();
    real worst_share;
    int  windows;
    worst_share = 0.5;
    windows     = 0;
    for (int first = 0; first + FAIR_WINDOW <= end_queue.size(); first++) begin
      longint cycles_by_queue[2];
      real share;
      bit backlogged;
      backlogged         = 1'b1;
      cycles_by_queue[0] = 0;
      cycles_by_queue[1] = 0;
      for (int k = first; k < first + FAIR_WINDOW; k++) begin
        backlogged = backlogged && end_backlogged[k];
        cycles_by_queue[end_queue[k]] += longint'(end_cycles[k]);
      end
      if (!backlogged) continue;
      windows++;
      share = real'(cycles_by_queue[0]) / real'(cycles_by_queue[0] + cycles_by_queue[1]);
      if ((share - 0.5) * (share - 0.5) > (worst_share - 0.5) * (worst_share - 0.5)) begin
        worst_share = share;
      end
    end
    $display("fair: %0d windows, worst heavy share %0.3f", windows, worst_share);
    if (windows == 0) fail("no window with both queues backlogged");
    if (worst_share > 0.5 * (1.0 + FAIR_TOLERANCE) || worst_share < 0.5 * (1.0 - FAIR_TOLERANCE)) begin
      fail("engine cycles outside the weight share");
    end
  endtask


  // Each queue's engine cycles in every window against its weight's share
  task automatic check_share();
    real share_low [3];
    real share_high[3];
    real expected  [3];
    int  weight_sum;
    int  windows;
    weight_sum = 0;
    for (int k = 0; k < share_count; k++) weight_sum += share_weight[k];
    for (int k = 0; k < share_count; k++) begin
      expected[k]   = real'(share_weight[k]) / real'(weight_sum);
      share_low[k]  = 1.0;
      share_high[k] = 0.0;
    end
    windows = 0;
    for (int first = 0; first + FAIR_WINDOW <= end_queue.size(); first++) begin
      longint cycles_by_queue[3];
      longint total;
      bit backlogged;
      backlogged = 1'b1;
      total      = 0;
      for (int k = 0; k < share_count; k++) cycles_by_queue[k] = 0;
      for (int j = first; j < first + FAIR_WINDOW; j++) begin
        backlogged = backlogged && end_backlogged[j];
        total += longint'(end_cycles[j]);
        for (int k = 0; k < share_count; k++) begin
          if (end_queue[j] == SHARE_QUEUES[k]) cycles_by_queue[k] += longint'(end_cycles[j]);
        end
      end
      if (!backlogged) continue;
      windows++;
      for (int k = 0; k < share_count; k++) begin
        real share;
        share = real'(cycles_by_queue[k]) / real'(total);
        if (share < share_low[k]) share_low[k] = share;
        if (share > share_high[k]) share_high[k] = share;
      end
    end
    $display("share: %0d windows of %0d decodes, QUANTUM %0d", windows, FAIR_WINDOW,
             regs_sched_quantum);
    if (windows == 0) fail("no window with every queue backlogged");
    for (int k = 0; k < share_count; k++) begin
      $display("share: queue %0d weight %0d expects %0.3f, measured %0.3f to %0.3f",
               SHARE_QUEUES[k], share_weight[k], expected[k], share_low[k], share_high[k]);
      if (share_low[k] < expected[k] * (1.0 - FAIR_TOLERANCE)
          || share_high[k] > expected[k] * (1.0 + FAIR_TOLERANCE)) begin
        fail($sformatf("engine cycles of queue %0d outside its weight share", SHARE_QUEUES[k]));
      end
    end
  endtask

  // ===========================================================================
  // First-pass shares and light latency
  // ===========================================================================

  task automatic check_fp_fair();
    real worst_share;
    int  windows;
    int  light_worst;
    int  light_jobs;
    int  bound;
    worst_share = 0.5;
    windows     = 0;
    for (int first = 0; first + FP_WINDOW <= fp_end_queue.size(); first++) begin
      longint cycles_by_queue[2];
      real share;
      bit backlogged;
      backlogged         = 1'b1;
      cycles_by_queue[0] = 0;
      cycles_by_queue[1] = 0;
      for (int k = first; k < first + FP_WINDOW; k++) begin
        backlogged = backlogged && fp_end_backlogged[k];
        cycles_by_queue[fp_end_queue[k]] += longint'(fp_end_cycles[k]);
      end
      if (!backlogged) continue;
      windows++;
      share = real'(cycles_by_queue[0]) / real'(cycles_by_queue[0] + cycles_by_queue[1]);
      if ((share - 0.5) * (share - 0.5) > (worst_share - 0.5) * (worst_share - 0.5)) begin
        worst_share = share;
      end
    end

    $display("fp fair: %0d windows of %0d, worst capped share %0.3f", windows, FP_WINDOW,
             worst_share);
    if (windows == 0) fail("no first-pass window with both queues backlogged");
    if (worst_share > 0.5 * (1.0 + FAIR_TOLERANCE) || worst_share < 0.5 * (1.0 - FAIR_TOLERANCE)) begin
      fail("first-pass cycles outside the weight share");
    end
  endtask

  // A light job from its ready message to the end of its own decode
  task automatic check_fp_latency();
    int light_worst;
    int light_jobs;
    int bound;
    light_worst = 0;
    light_jobs  = 0;
    bound       = 0;
    for (int tag = 0; tag < num_jobs; tag++) begin
      int wait_cycles;
      if (job_queue[tag] != 1 || !job_fp[tag]) continue;
      wait_cycles = job_fp_ends[tag] - job_fp_ready[tag];
      light_jobs++;
      if (wait_cycles - job_fp_cycles[tag] > light_worst) begin
        light_worst = wait_cycles - job_fp_cycles[tag];
      end
    end
    bound = 2 * fp_charge(FP_CAPPED_CAP) + FP_LOAD_CYCLES + FP_SLACK;
    $display("fp latency: %0d light jobs, worst wait beside their own decode %0d, bound %0d",
             light_jobs, light_worst, bound);
    if (light_jobs == 0) fail("no light first-pass job");
    if (light_worst > bound)
      fail("light first-pass job waited behind more than two capped decodes");
  endtask

  // ===========================================================================
  // First-pass wait and cycle shares of the short-cap modes
  // ===========================================================================

  // A light job waits behind every first pass of the other queue that ends
  // after its ready message and starts before its own decode.
  task automatic check_fp_wait();
    int light_jobs;
    int ahead_worst;
    int wait_worst;
    int over;
    light_jobs  = 0;
    ahead_worst = 0;
    wait_worst  = 0;
    over        = 0;
    for (int tag = 0; tag < num_jobs; tag++) begin
      int ahead;
      if (job_queue[tag] != 1 || !job_fp[tag] || job_fp_runs[tag] == 0) continue;
      light_jobs++;
      ahead = 0;
      for (int k = 0; k < fp_run_queue.size(); k++) begin
        if (fp_run_queue[k] != 1 && fp_run_end[k] > job_fp_ready[tag]
            && fp_run_start[k] < job_fp_start[tag]) begin
          ahead++;
        end
      end
      if (ahead > ahead_worst) ahead_worst = ahead;
      if (ahead > FP_WAIT_AHEAD) over++;
      if (job_fp_start[tag] - job_fp_ready[tag] > wait_worst) begin
        wait_worst = job_fp_start[tag] - job_fp_ready[tag];
      end
    end
    $display("fp wait: %0d light jobs, worst %0d first passes ahead, worst wait %0d cycles",
             light_jobs, ahead_worst, wait_worst);
    if (light_jobs == 0) fail("no light first-pass job");
    if (over != 0) begin
      fail($sformatf("%0d light jobs waited behind more than %0d first passes", over,
                     FP_WAIT_AHEAD));
    end
  endtask

  // Light share of first-pass engine cycles in every window of decodes while
  // both queues have jobs waiting
  task automatic check_fp_share();
    real low;
    real high;
    int  windows;
    low     = 1.0;
    high    = 0.0;
    windows = 0;
    for (int first = 0; first + FP_SHARE_WINDOW <= fp_end_queue.size(); first++) begin
      longint cycles_by_queue[2];
      real share;
      bit backlogged;
      backlogged         = 1'b1;
      cycles_by_queue[0] = 0;
      cycles_by_queue[1] = 0;
      for (int k = first; k < first + FP_SHARE_WINDOW; k++) begin
        backlogged = backlogged && fp_end_backlogged[k];
        cycles_by_queue[fp_end_queue[k]] += longint'(fp_end_cycles[k]);
      end
      if (!backlogged) continue;
      windows++;
      share = real'(cycles_by_queue[1]) / real'(cycles_by_queue[0] + cycles_by_queue[1]);
      if (share < low) low = share;
      if (share > high) high = share;
    end
    $display("fp share: QUANTUM %0d, %0d windows of %0d, light share %0.3f to %0.3f",
             regs_sched_quantum, windows, FP_SHARE_WINDOW, low, high);
    if (windows == 0) fail("no first-pass window with both queues backlogged");
    if (low < FP_SHARE_LOW || high > FP_SHARE_HIGH) fail("light first-pass cycle share out of range");
  endtask

  // ===========================================================================
  // Shares and waits of a light queue that drains between its jobs
  // ===========================================================================

  // Cycles of each queue from the end of the first light decode to the end
  // of the last, while the heavy queue has jobs waiting
  task automatic check_drain_share(input string kind, input int ends_queue[$],
                                   input int ends_cycles[$], input bit ends_backlogged[$]);
    int     first;
    int     last;
    int     weight_sum;
    bit     outside;
    longint cycles_by_queue[2];
    longint total;
    first = -1;
    last  = -1;
    for (int k = 0; k < ends_queue.size(); k++) begin
      if (ends_queue[k] == 1) begin
        if (first < 0) first = k;
        last = k;
      end
    end
    if (first < 0 || first == last) fail($sformatf("fewer than two light %s decodes", kind));

    cycles_by_queue[0] = 0;
    cycles_by_queue[1] = 0;
    for (int k = first + 1; k <= last; k++) begin
      if (!ends_backlogged[k]) begin
        fail($sformatf("heavy queue ran dry before the last light %s", kind));
      end
      cycles_by_queue[ends_queue[k]] += longint'(ends_cycles[k]);
    end
    total      = cycles_by_queue[0] + cycles_by_queue[1];
    weight_sum = regs_sched_qcfg[0].weight + regs_sched_qcfg[1].weight;

    outside = 1'b0;
    for (int q = 0; q < 2; q++) begin
      real expected;
      real share;
      expected = real'(regs_sched_qcfg[q].weight) / real'(weight_sum);
      share    = real'(cycles_by_queue[q]) / real'(total);
      $display("drain %s: queue %0d weight %0d expects %0.4f, measured %0.4f over %0d decodes",
               kind, q, regs_sched_qcfg[q].weight, expected, share, last - first);
      if (share < expected * (1.0 - FAIR_TOLERANCE)
          || share > expected * (1.0 + FAIR_TOLERANCE)) begin
        outside = 1'b1;
      end
    end
    if (outside) fail($sformatf("%s engine cycles outside the weight shares", kind));
  endtask

  // A light job owes at most C_max when it becomes ready and gains its credit
  // at each top-up, so it is eligible after ceil(C_max / credit) top-ups. The
  // heavy queue gains its own credit at each of them beside the C_max it may
  // hold, and the engines work that off side by side. The light job then
  // waits for at most one decode in progress and its own load.
  task automatic check_drain_wait();
    int     charge_max;
    int     shift;
    int     topups;
    int     bound;
    int     worst;
    int     weight_max;
    longint credit_light;
    longint credit_heavy;
    charge_max = capped_charge(SAME_CAP);
    weight_max = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (regs_sched_qcfg[q].weight > weight_max) weight_max = regs_sched_qcfg[q].weight;
    end
    shift = 0;
    while ((longint'(weight_max) * regs_sched_quantum >> shift) > charge_max) shift++;
    credit_light = longint'(regs_sched_qcfg[1].weight) * regs_sched_quantum >> shift;
    credit_heavy = longint'(regs_sched_qcfg[0].weight) * regs_sched_quantum >> shift;
    topups = int'((charge_max + credit_light - 1) / credit_light);
    bound = int'((charge_max + topups * credit_heavy) / engines_used) + SAME_CYCLES + LOAD_CYCLES
        + S1_SLACK;

    worst = 0;
    for (int tag = 0; tag < num_jobs; tag++) begin
      if (job_queue[tag] != 1) continue;
      if (job_start_at[tag] - job_ready_at[tag] > worst) begin
        worst = job_start_at[tag] - job_ready_at[tag];
      end
    end
    $display("drain wait: worst light job %0d cycles from ready to start, bound %0d", worst, bound);
    if (worst > bound) fail("light job waited longer than its debt allows");
  endtask

  // The same count of top-ups in first passes of the heavy queue, beside the
  // two first passes of the wait bound
  task automatic check_fp_drain_wait();
    int     charge;
    int     topups;
    int     bound;
    int     ahead_worst;
    int     light_jobs;
    int     shift;
    longint credit_max;
    longint topup[2];
    charge     = fp_charge(FP_SHORT_CAP);
    credit_max = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (longint'(regs_sched_qcfg[q].weight) * regs_sched_quantum > credit_max) begin
        credit_max = longint'(regs_sched_qcfg[q].weight) * regs_sched_quantum;
      end
    end
    shift = 0;
    while (credit_max > (longint'(charge) << shift)) shift++;
    for (int q = 0; q < 2; q++) begin
      topup[q] = longint'(regs_sched_qcfg[q].weight) * regs_sched_quantum >> shift;
      if (topup[q] == 0) topup[q] = 1;
    end
    topups = int'((charge + topup[1] - 1) / topup[1]);
    bound  = FP_WAIT_AHEAD + int'((charge + topups * topup[0] + charge - 1) / charge);

    ahead_worst = 0;
    light_jobs  = 0;
    for (int tag = 0; tag < num_jobs; tag++) begin
      int ahead;
      if (job_queue[tag] != 1 || !job_fp[tag] || job_fp_runs[tag] == 0) continue;
      light_jobs++;
      ahead = 0;
      for (int k = 0; k < fp_run_queue.size(); k++) begin
        if (fp_run_queue[k] != 1 && fp_run_end[k] > job_fp_ready[tag]
            && fp_run_start[k] < job_fp_start[tag]) begin
          ahead++;
        end
      end
      if (ahead > ahead_worst) ahead_worst = ahead;
    end
    $display("drain first-pass wait: %0d light jobs, worst %0d first passes ahead, bound %0d",
             light_jobs, ahead_worst, bound);
    if (light_jobs == 0) fail("no light first-pass job");
    if (ahead_worst > bound) fail("light first-pass job waited longer than its debt allows");
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic table_write(input int index, input int data);
    @(posedge clk);
    regs_all_tbl_wr_valid    <= 1'b1;
    regs_all_tbl_wr.table_id <= TBL_PROFILE;
    regs_all_tbl_wr.bank     <= 1'b0;
    regs_all_tbl_wr.index    <= 10'(index);
    regs_all_tbl_wr.data     <= 32'(data);
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;
  endtask

  task automatic fp_cap_write(input int profile, input int cap);
    @(posedge clk);
    regs_all_tbl_wr_valid    <= 1'b1;
    regs_all_tbl_wr.table_id <= TBL_FP_PROFILE;
    regs_all_tbl_wr.bank     <= 1'b0;
    regs_all_tbl_wr.index    <= 10'(profile * FP_PROFILE_WORDS);
    regs_all_tbl_wr.data     <= 32'(cap);
    model_fp_cap[profile] = cap;
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;
  endtask

  // first-pass decode of a given number of iterations
  function automatic int fp_decode_cycles(input int iterations);
    return 148 * (iterations + 1) + 16;
  endfunction

  int light_next;
  int light_tags [$];
  int light_gap;

  initial begin
    string mode_name;
    cycle           = 0;
    errors          = 0;
    admitted        = 0;
    completed       = 0;
    revokes         = 0;
    revoke_hits     = 0;
    drops           = 0;
    idle_wait_worst = 0;
    forced_picks    = 0;
    forced_again    = 0;
    fp_drops        = 0;
    fp_decodes      = 0;
    fp_side_by_side = 0;
    fp_stop_second  = 0;
    fp_early_ends   = 0;
    for (int k = 0; k < 4; k++) window_hits[k] = 0;
    model_picks     = 0;
    model_topups    = 0;
    model_heads     = 0;
    for (int p = 0; p < NUM_PROFILES; p++) model_fp_cap[p] = 32;
    idle_wait_engine = 0;
    stops_on_the_way = 0;
    for (int q = 0; q < NUM_QUEUES; q++) queue_waiting[q] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 600;
    if (!$value$plusargs("engines=%d", engines_used)) engines_used = ENGINES;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "race";
    mode = mode_name == "s1" ? MODE_S1 : mode_name == "fair" ? MODE_FAIR :
        mode_name == "idle" ? MODE_IDLE : mode_name == "fp_order" ? MODE_FP_ORDER :
        mode_name == "fp_fair" ? MODE_FP_FAIR : mode_name == "fp_abort" ? MODE_FP_ABORT :
        mode_name == "fp_mix" ? MODE_FP_MIX : mode_name == "fp_s1" ? MODE_FP_S1 :
        mode_name == "stop_dispatch" ? MODE_STOP_DISPATCH :
        mode_name == "fp_window" ? MODE_FP_WINDOW :
        mode_name == "fp_end_order" ? MODE_FP_END_ORDER :
        mode_name == "force" ? MODE_FORCE : mode_name == "fp_wait" ? MODE_FP_WAIT :
        mode_name == "fp_share" ? MODE_FP_SHARE : mode_name == "share" ? MODE_SHARE :
        mode_name == "drain" ? MODE_DRAIN : mode_name == "fp_drain" ? MODE_FP_DRAIN : MODE_RACE;
    fp_mode = mode >= MODE_FP_ORDER && mode != MODE_STOP_DISPATCH && mode != MODE_FORCE
        && mode != MODE_SHARE && mode != MODE_DRAIN;
    model_on = 1'b0;
    void'($urandom(seed));

    rst_n                   = 1'b0;
    regs_all_enable         = 1'b0;
    regs_all_active_bank    = 1'b0;
    regs_all_tbl_wr_valid   = 1'b0;
    regs_all_tbl_wr         = '0;
    regs_sched_queue_enable = '0;
    regs_sched_quantum      = 16'd1024;
    regs_sched_abort_set    = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      regs_sched_qcfg[q].weight      = 8'd1;
      regs_sched_qcfg[q].reservation = '0;
      regs_sched_qcfg[q].cap         = SLOT_CNT_W'(16);
    end
    regs_sched_qcfg[1].reservation = SLOT_CNT_W'(8);
    // With +heavy_backlog the heavy queue keeps jobs ready beyond those the
    // engines hold, and the light queue comes back in debt to each job.
    heavy_backlog = $test$plusargs("heavy_backlog");
    if (mode == MODE_S1) begin
      regs_sched_qcfg[0].cap = SLOT_CNT_W'((heavy_backlog ? 4 : 2) * engines_used);
    end
    if (mode == MODE_FP_S1) regs_sched_qcfg[0].cap = SLOT_CNT_W'(4);
    if (mode == MODE_FP_WAIT) begin
      regs_sched_qcfg[1].reservation = SLOT_CNT_W'(1);
      regs_sched_qcfg[1].cap         = SLOT_CNT_W'(1);
    end
    if (mode == MODE_FP_SHARE) regs_sched_qcfg[1].cap = SLOT_CNT_W'(8);
    if (mode == MODE_FP_WAIT || mode == MODE_FP_SHARE) begin
      int quantum;
      if ($value$plusargs("quantum=%d", quantum)) regs_sched_quantum = 16'(quantum);
    end
    if (mode == MODE_IDLE) regs_sched_qcfg[1].weight = 8'd4;
    // Two light queues with credit for more than one decode after a top-up
    if (mode == MODE_FORCE) begin
      regs_sched_qcfg[1].weight = 8'd4;
      regs_sched_qcfg[2].weight = 8'd4;
    end
    if (mode == MODE_FP_ORDER) begin
      regs_sched_qcfg[1].weight = 8'd2;
      regs_sched_qcfg[2].weight = 8'd3;
      regs_sched_quantum        = 16'd512;
    end
    if (!$value$plusargs("light_iters=%d", light_iters)) light_iters = 0;
    if (!$value$plusargs("every_cap=%d", every_cap)) every_cap = 0;
    begin
      int quantum;
      if ($value$plusargs("quantum=%d", quantum)) regs_sched_quantum = 16'(quantum);
    end
    if (mode == MODE_SHARE) begin
      string weights;
      share_mixed = $test$plusargs("mixed");
      if (!$value$plusargs("weights=%s", weights)) weights = "1,1";
      share_count = 0;
      for (int k = 0; k < weights.len(); k++) begin
        if (weights[k] != ",") begin
          share_weight[share_count] = weights[k] - "0";
          if (k + 1 < weights.len() && weights[k+1] != ",") begin
            share_weight[share_count] = share_weight[share_count] * 10 + (weights[k+1] - "0");
            k++;
          end
          share_count++;
        end
      end
      regs_sched_qcfg[1].reservation = '0;
      for (int k = 0; k < share_count; k++) begin
        regs_sched_qcfg[SHARE_QUEUES[k]].weight = 8'(share_weight[k]);
        regs_sched_qcfg[SHARE_QUEUES[k]].cap    = SLOT_CNT_W'(share_count == 2 ? 16 : 10);
      end
      if (!share_mixed) every_cap = SAME_CAP;
    end
    if (mode == MODE_DRAIN || mode == MODE_FP_DRAIN) begin
      regs_sched_qcfg[0].weight      = 8'(DRAIN_HEAVY_WEIGHT);
      regs_sched_qcfg[0].cap         = SLOT_CNT_W'(DRAIN_HEAVY_SLOTS);
      regs_sched_qcfg[1].weight      = 8'(DRAIN_LIGHT_WEIGHT);
      regs_sched_qcfg[1].reservation = '0;
      regs_sched_qcfg[1].cap         = SLOT_CNT_W'(1);
    end
    if (mode == MODE_DRAIN) every_cap = SAME_CAP;
    idle_wait_limit = IDLE_WAIT_LIMIT;
    if ($test$plusargs("quantum=")) idle_wait_limit = IDLE_WAIT_LIMIT + topup_cycles_max();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_live[s] = 1'b0;
      slot_tag[s]  = 0;
    end

    // jobs: queue 0 runs to the cap, the others converge within three iterations
    for (int tag = 0; tag < num_jobs; tag++) begin
      if (mode == MODE_RACE || mode == MODE_FP_ABORT || mode == MODE_FP_MIX
          || mode == MODE_STOP_DISPATCH || mode == MODE_FP_WINDOW
          || mode == MODE_FP_END_ORDER) begin
        job_queue[tag] = int'($urandom_range(0, 3));
      end else if (mode == MODE_FP_ORDER) begin
        job_queue[tag] = int'($urandom_range(0, 2));
      end else if (mode == MODE_IDLE || mode == MODE_FORCE) begin
        job_queue[tag] = int'($urandom_range(0, 2));
      end else if (mode == MODE_S1 || mode == MODE_FP_S1 || mode == MODE_FP_WAIT
                   || mode == MODE_DRAIN || mode == MODE_FP_DRAIN) begin
        job_queue[tag] = (tag % 10 == 5) ? 1 : 0;
      end else if (mode == MODE_SHARE) begin
        job_queue[tag] = SHARE_QUEUES[share_job_queue(tag)];
      end else begin
        job_queue[tag] = tag % 2;
      end
      job_cycles[tag] = job_queue[tag] == 0 ? HEAVY_CYCLES :
          int'($urandom_range(1, LIGHT_CAP)) * ITER_MODEL + FILL_MODEL;
      // short min-sum decodes keep the first-pass list of queue 0 filled
      if (mode == MODE_FP_WAIT || mode == MODE_FP_SHARE || mode == MODE_FP_DRAIN) begin
        job_cycles[tag] = ITER_MODEL + FILL_MODEL;
      end
      if (mode == MODE_DRAIN) job_cycles[tag] = SAME_CYCLES;
      if (job_queue[tag] == 1 && light_iters != 0) begin
        job_cycles[tag] = light_iters * ITER_MODEL + FILL_MODEL;
      end
      if (mode == MODE_SHARE) begin
        if (!share_mixed) job_cycles[tag] = SAME_CYCLES;
        else if (job_queue[tag] == SHARE_QUEUES[0]) job_cycles[tag] = HEAVY_CYCLES;
      end
      job_profile[tag] = job_queue[tag] == 0 || job_queue[tag] == SHARE_QUEUES[0] ? 0 : 1;
      job_fp[tag] = 1'b0;
      job_fp_fault[tag] = 1'b0;
      job_fp_passes[tag] = 1'b0;
      job_fp_cycles[tag] = 0;
      job_fp_runs[tag] = 0;
      job_fp_done[tag] = 0;
      job_fp_sent[tag] = 1'b0;
      job_abort_adm[tag] = 1'b0;
      stop_queued[tag] = 1'b0;
      if (fp_mode) fp_job(tag);
      job_next_fp[tag] = job_fp[tag];
      job_decodes[tag] = 0;
      job_done[tag] = 0;
      job_revoked[tag] = 0;
      job_stopped[tag] = 1'b0;
      job_stop_at[tag] = 0;
      job_start_at[tag] = 0;
      job_ready_at[tag] = 0;
      job_fp_start[tag] = 0;
      if ((mode == MODE_S1 || mode == MODE_FP_S1 || mode == MODE_FP_WAIT || mode == MODE_DRAIN
           || mode == MODE_FP_DRAIN) && job_queue[tag] == 1) begin
        light_tags.push_back(tag);
      end else begin
        intake_fifo[job_queue[tag]].push_back(tag);
      end
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    table_write(0, (mode == MODE_FP_WAIT || mode == MODE_FP_SHARE || mode == MODE_FP_DRAIN) ? 1 :
                HEAVY_CAP);
    table_write(4, LIGHT_CAP);
    if (mode == MODE_SHARE && share_mixed) begin
      for (int p = 2; p < NUM_PROFILES; p++) table_write(4 * p, LIGHT_CAP);
    end
    if (every_cap != 0) begin
      for (int p = 0; p < NUM_PROFILES; p++) table_write(4 * p, every_cap);
    end
    if (fp_mode) begin
      for (int p = 2; p < NUM_PROFILES; p++) table_write(4 * p, LIGHT_CAP);
      for (int p = 0; p < NUM_PROFILES; p++) begin
        fp_cap_write(p, (mode == MODE_FP_WAIT || mode == MODE_FP_SHARE || mode == MODE_FP_DRAIN) ?
                     FP_SHORT_CAP : fp_profile_cap(p));
      end
      model_on = mode != MODE_FP_ABORT && mode != MODE_FP_WINDOW;
    end
    @(posedge clk);
    regs_all_enable         <= 1'b1;
    regs_sched_queue_enable <= '1;

    // the light queue of S1 holds one job at a time
    light_next = 0;
    while (completed < num_jobs) begin
      @(posedge clk);
      regs_sched_abort_set <= '0;
      if (mode == MODE_FP_ABORT && !fp_abort_sent && completed >= num_jobs / 3
          && u_sched.fp_listed[2]) begin
        fp_abort_sent   = 1'b1;
        fp_abort_listed = u_sched.fp_listed;
        regs_sched_abort_set <= NUM_QUEUES'(1) << 2;
      end
      if ((mode == MODE_S1 || mode == MODE_FP_S1 || mode == MODE_FP_WAIT)
          && light_next < light_tags.size()
          && (light_next == 0 || job_done[light_tags[light_next-1]] != 0)
          && intake_fifo[1].size() == 0 && $urandom_range(
              99
          ) == 0) begin
        intake_fifo[1].push_back(light_tags[light_next]);
        light_next++;
      end

      // the drain modes send the next light job some cycles after the last ends
      if ((mode == MODE_DRAIN || mode == MODE_FP_DRAIN) && light_next < light_tags.size()
          && intake_fifo[1].size() == 0 && (light_next == 0
          || (job_done[light_tags[light_next-1]] != 0
              && cycle >= job_done_at[light_tags[light_next-1]] + light_gap))) begin
        intake_fifo[1].push_back(light_tags[light_next]);
        light_next++;
        light_gap = int'($urandom_range(DRAIN_GAP_MAX, DRAIN_GAP_MIN));
      end
    end
    repeat (20) @(posedge clk);

    // every job decoded once unless its stop removed it
    for (int tag = 0; tag < num_jobs; tag++) begin
      if (job_done[tag] != 1) fail($sformatf("job %0d completed %0d times", tag, job_done[tag]));
      if (!job_stopped[tag] && job_decodes[tag] != (job_fp_done[tag] ? 0 : 1)) begin
        fail($sformatf("job %0d decoded %0d times", tag, job_decodes[tag]));
      end
      if (!job_stopped[tag] && job_fp[tag] && job_fp_runs[tag] != 1) begin
        fail($sformatf("job %0d ran %0d counted first passes", tag, job_fp_runs[tag]));
      end
    end
    if (sched_regs_slots_used != '0) fail("slots still in use");
    $display("jobs %0d, revokes %0d, hits %0d, drops %0d, cycles %0d", num_jobs, revokes,
             revoke_hits, drops, cycle);
    $display("stimulus digest: retry %08x, engine 0 %08x, engine 1 %08x",
             stimulus_digest[STREAM_RETRY], stimulus_digest[STREAM_ENGINE],
             stimulus_digest[STREAM_ENGINE+1]);
    $display("idle bank: worst wait %0d cycles on engine %0d with a ready job open to it",
             idle_wait_worst, idle_wait_engine);
    if (fp_mode) begin
      $display("fp: %0d decodes, %0d drops, %0d model picks, %0d top-ups, %0d head re-queues",
               fp_decodes, fp_drops, model_picks, model_topups, model_heads);
      $display("fp: %0d first-pass dispatches in the cycle of a min-sum dispatch", fp_side_by_side);
      $display("fp: %0d refunds checked, %0d stops of a job loaded behind another", refund_checks,
               fp_stop_second);
    end
    if (model_on && model_picks != fp_decodes + fp_early_ends) begin
      fail("model picks differ from first-pass decodes");
    end
    if (mode == MODE_FP_ORDER && (model_heads == 0 || model_topups == 0)) begin
      fail("no re-queue or no first-pass top-up");
    end
    if (mode == MODE_FP_FAIR) check_fp_fair();
    if (mode == MODE_FP_S1) check_fp_latency();
    if (mode == MODE_FP_WAIT) check_fp_wait();
    if (mode == MODE_FP_SHARE) check_fp_share();
    if (mode == MODE_FP_MIX && fp_side_by_side == 0) fail("no dispatch beside a min-sum dispatch");
    if (mode == MODE_FP_ABORT) begin
      $display("fp abort: queue 2 aborted with first-pass lists %b", fp_abort_listed[3:0]);
      if (!fp_abort_sent || fp_drops == 0) fail("no abort or stop of a first-pass ready job");
    end
    if (mode == MODE_FP_WINDOW) begin
      $display("fp window: stops at the pop %0d, the read %0d, a wait %0d, the handshake %0d",
               window_hits[WINDOW_POP], window_hits[WINDOW_FETCH], window_hits[WINDOW_WAIT],
               window_hits[WINDOW_HANDSHAKE]);
      for (int k = 0; k < 4; k++) begin
        if (window_hits[k] == 0) fail($sformatf("no stop in window step %0d", k));
      end
    end
    if (mode == MODE_FP_END_ORDER) begin
      $display("fp end order: %0d loaded jobs handed back ahead of an older loaded job",
               fp_early_ends);
      if (fp_early_ends == 0) fail("no younger first-pass job ended first");
    end
    if (mode == MODE_S1) check_s1();
    if (mode == MODE_FAIR) check_fair();
    if (mode == MODE_SHARE) check_share();
    if (mode == MODE_DRAIN) begin
      check_drain_wait();
      check_drain_share("min-sum", end_queue, end_cycles, end_backlogged);
    end
    if (mode == MODE_FP_DRAIN) begin
      check_fp_drain_wait();
      check_drain_share("first-pass", fp_end_queue, fp_end_cycles, fp_end_backlogged);
    end
    if (mode == MODE_STOP_DISPATCH) begin
      $display("stop dispatch: %0d jobs handed to an engine after their stop", stops_on_the_way);
      if (stops_on_the_way == 0) fail("no stop met a job on its way to an engine");
    end
    if (mode == MODE_FORCE) begin
      $display("force: %0d forced picks, %0d targets eligible again before the next pick",
               forced_picks, forced_again);
      if (forced_again == 0) fail("no revoke target eligible again before the next pick");
    end
    if (mode == MODE_RACE && (revoke_hits == 0 || revokes == revoke_hits)) begin
      fail("revoke races not reached");
    end
    if (idle_wait_worst > idle_wait_limit)
      fail("idle bank left empty while a job it may take waits");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

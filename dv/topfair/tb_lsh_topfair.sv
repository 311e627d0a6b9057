// =============================================================================
// tb_lsh_topfair.sv : engine share and light-queue latency test
// =============================================================================

`timescale 1ns / 1ps

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only the queue, the destination and the cycle count of the messages are used
/* verilator lint_off UNUSEDSIGNAL */

module tb_lsh_topfair;
  import lsh_pkg::*;
  import lsh_tb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int LIGHT = 0;
  localparam int HEAVY = 1;
  localparam int NUM_CLASSES = 2;
  localparam int MAX_WINDOW = 4096;
  localparam real SHARE_LOW = 0.45;
  localparam real SHARE_HIGH = 0.55;
  localparam int REPORT_LIMIT = 8;
  localparam int FP_ENGINE = NUM_ENGINES;

  typedef enum int {
    FEED_WAIT,
    FEED_ISOLATED,
    FEED_DRAIN,
    FEED_MIXED,
    FEED_DONE
  } feed_phase_e;

  // ===========================================================================
  // Top-level environment
  // ===========================================================================

  tb_lsh_top u_tb ();

  logic clk;
  assign clk = u_tb.clk;

  int class_queue[NUM_CLASSES];
  int isolated_jobs;
  int warmup_decodes;
  int window_jobs;
  int min_windows;
  int feed_limit;

  // With +first_pass the share, backlog and latency are those of the
  // first-pass engine and its ready lists, and the light-queue bound allows
  // for two capped decodes (the one in progress and the loaded one).
  bit first_pass_mode;
  int capped_allowance;

  initial begin
    first_pass_mode  = $test$plusargs("first_pass");
    capped_allowance = first_pass_mode ? 2 : 1;
  end

  // With +rebuild the heavy jobs are rebuilt after their walks, and the
  // measured run must hold member decodes, which are far below the cap.
  bit rebuild_mode;
  int member_decodes;

  initial begin
    rebuild_mode   = $test$plusargs("rebuild");
    member_decodes = 0;
  end

  initial begin
    string vectors;
    int file;
    int count;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    file = $fopen({vectors, "/fair.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/fair.txt", vectors);
    count = $fscanf(
        file,
        "%d %d %d %d %d %d %d",
        class_queue[LIGHT],
        class_queue[HEAVY],
        isolated_jobs,
        warmup_decodes,
        window_jobs,
        min_windows,
        feed_limit
    );
    if (count != 7 || window_jobs < 1 || window_jobs > MAX_WINDOW)
      $fatal(1, "bad settings in %s/fair.txt", vectors);
    $fclose(file);
  end

  function automatic int class_of(int queue);
    if (queue == class_queue[LIGHT]) return LIGHT;
    if (queue == class_queue[HEAVY]) return HEAVY;
    return -1;
  endfunction

  function automatic int job_of(logic [ADDR_W-1:0] dest);
    return int'((dest - ADDR_W'(DATA_BASE)) / ADDR_W'(JOB_STRIDE));
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Descriptor feed
  // ===========================================================================

  // Each queue is topped up to feed_limit jobs in the block, so the shared
  // descriptor stream never waits on one queue while the other runs dry.
  feed_phase_e feed_phase;
  int pending[NUM_CLASSES][$];
  int pushed[NUM_CLASSES];
  int accepted[NUM_CLASSES];
  bit measure_closed;
  int mixed_decodes;
  int measured;

  initial begin
    feed_phase = FEED_WAIT;
    measure_closed = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pushed[c]   = 0;
      accepted[c] = 0;
    end
  end

  task automatic top_up(int class_index);
    int queue;
    int job;
    queue = class_queue[class_index];
    while (pending[class_index].size() > 0 &&
           queue_outstanding[queue] + pushed[class_index] - accepted[class_index] < feed_limit)
    begin
      job = pending[class_index].pop_front();
      desc_queue[desc_tail%MAX_JOBS] = job;
      desc_tail++;
      pushed[class_index]++;
    end
  endtask

  always @(posedge clk) begin
    int class_index;
    if (u_tb.s_axis_desc_tvalid && u_tb.s_axis_desc_tready) begin
      class_index = class_of(int'(u_tb.s_axis_desc_tdata[8:4]));
      if (class_index >= 0) accepted[class_index]++;
    end
  end

  // decisions at the falling edge see the models settled after the rising one
  always @(negedge clk) begin
    case (feed_phase)
      FEED_WAIT: begin
        if (u_tb.enable_shadow && ring_size_log2 > 0) begin
          for (int j = 0; j < isolated_jobs; j++) pending[LIGHT].push_back(j);
          feed_phase = FEED_ISOLATED;
        end
      end
      FEED_ISOLATED: begin
        top_up(LIGHT);
        if (pending[LIGHT].size() == 0) feed_phase = FEED_DRAIN;
      end
      FEED_DRAIN: begin
        if (u_tb.completions >= isolated_jobs) begin
          for (int j = isolated_jobs; j < num_jobs; j++) begin
            if (class_of(desc_queue_of(j)) >= 0) pending[class_of(desc_queue_of(j))].push_back(j);
          end
          feed_phase = FEED_MIXED;
        end
      end
      FEED_MIXED: begin
        top_up(LIGHT);
        top_up(HEAVY);

        // Past either point the measured run ends. Once it holds every window,
        // only the last light job is sent, and the program waits for its read.
        if (!measure_closed && (pending[LIGHT].size() == 0 || pending[HEAVY].size() == 0)) begin
          measure_closed = 1'b1;
          $display("%0d: a job list ran out after %0d measured decodes", cycle, measured);
        end
        if (!measure_closed && measured >= min_windows * window_jobs) begin
          measure_closed = 1'b1;
          $display("%0d: measured run complete", cycle);
        end
        if (measure_closed) begin
          if (pending[LIGHT].size() > 0) begin
            desc_queue[desc_tail%MAX_JOBS] = pending[LIGHT][$];
            desc_tail++;
            pushed[LIGHT]++;
          end
          pending[LIGHT].delete();
          pending[HEAVY].delete();
          feed_phase = FEED_DONE;
        end
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Ready lists and engine contents
  // ===========================================================================

  // A light job's latency runs from the cycle it reaches the head of its ready
  // list to its completion record. That leaves out the NAND time and the wait
  // behind earlier jobs of its own queue, which the backlog makes long.
  int ready_list[NUM_CLASSES][$];
  int engine_jobs[NUM_ENGINES + 1][$];
  longint head_cycle[MAX_JOBS];
  longint record_cycle[MAX_JOBS];
  int order_mismatches;
  int revokes[NUM_CLASSES];

  initial begin
    order_mismatches = 0;
    for (int c = 0; c < NUM_CLASSES; c++) revokes[c] = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      head_cycle[j]   = -1;
      record_cycle[j] = -1;
    end
  end

  function automatic void mark_head(int class_index);
    if (ready_list[class_index].size() > 0 && head_cycle[ready_list[class_index][0]] < 0)
      head_cycle[ready_list[class_index][0]] = cycle;
  endfunction

  function automatic void ready_event(lsh_job_ctx_t ctx);
    int class_index;
    class_index = class_of(int'(ctx.queue));
    if (class_index < 0) return;
    ready_list[class_index].push_back(job_of(ctx.dest_addr));
    mark_head(class_index);
  endfunction

  // ===========================================================================
  // Measured run
  // ===========================================================================

  int window_class[MAX_WINDOW];
  longint window_cycles[MAX_WINDOW];
  longint window_sum[NUM_CLASSES];
  longint measured_sum[NUM_CLASSES];
  longint measured_count[NUM_CLASSES];
  int windows_checked;
  int share_failures;
  real share_min;
  real share_max;
  int dispatches_checked;
  int backlog_failures;
  int ready_min[NUM_CLASSES];
  longint capped_cycles;
  longint light_cycles_max;

  initial begin
    mixed_decodes = 0;
    measured = 0;
    windows_checked = 0;
    share_failures = 0;
    share_min = 1.0;
    share_max = 0.0;
    dispatches_checked = 0;
    backlog_failures = 0;
    capped_cycles = 0;
    light_cycles_max = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      window_sum[c] = 0;
      measured_sum[c] = 0;
      measured_count[c] = 0;
      ready_min[c] = MAX_JOBS;
    end
  end

  function automatic bit measuring();
    return mixed_decodes > warmup_decodes && !measure_closed;
  endfunction

  function automatic void dispatch_event(int engine, lsh_job_ctx_t ctx);
    int class_index;
    int job;
    int position;
    class_index = class_of(int'(ctx.queue));
    job = job_of(ctx.dest_addr);
    engine_jobs[engine].push_back(job);
    if (class_index < 0) return;

    // both queues must hold a ready job at every decision of the measured run
    if (measuring()) begin
      dispatches_checked++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ready_list[c].size() == 0) begin
          backlog_failures++;
          if (backlog_failures <= REPORT_LIMIT)
            $display(
                "%0d: queue %0d has no ready job at a dispatch to engine %0d",
                cycle,
                class_queue[c],
                engine
            );
        end
      end
    end

    position = -1;
    for (int k = 0; k < ready_list[class_index].size(); k++) begin
      if (ready_list[class_index][k] == job) begin
        position = k;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("job %0d dispatched to engine %0d without a ready pulse", job, engine));
      return;
    end
    if (position != 0) order_mismatches++;
    ready_list[class_index].delete(position);
    mark_head(class_index);
  endfunction

  function automatic void revoke_event(int engine);
    int job;
    int class_index;
    // the revoked job is the youngest one, whose decode has not begun
    if (engine_jobs[engine].size() == 0) begin
      fail($sformatf("revoke on engine %0d with no loaded job", engine));
      return;
    end
    job = engine_jobs[engine].pop_back();
    class_index = class_of(desc_queue_of(job));
    if (class_index < 0) return;
    if (job >= isolated_jobs) revokes[class_index]++;
    ready_list[class_index].push_front(job);
  endfunction

  function automatic void end_event(int engine, longint cycles);
    int  job;
    int  class_index;
    int  slot;
    real share;
    if (engine_jobs[engine].size() == 0) begin
      fail($sformatf("engine %0d reported a decode end with no job dispatched", engine));
      return;
    end
    job = engine_jobs[engine].pop_front();
    class_index = class_of(desc_queue_of(job));
    if (class_index < 0) return;
    if (class_index == HEAVY && cycles > capped_cycles) capped_cycles = cycles;
    if (class_index == LIGHT && cycles > light_cycles_max) light_cycles_max = cycles;
    if (job < isolated_jobs) return;

    mixed_decodes++;
    if (!measuring()) return;
    if (class_index == HEAVY && 2 * cycles < capped_cycles) member_decodes++;

    // sliding window over the last window_jobs decode ends
    slot = measured % window_jobs;
    if (measured >= window_jobs) window_sum[window_class[slot]] -= window_cycles[slot];
    window_class[slot]  = class_index;
    window_cycles[slot] = cycles;
    window_sum[class_index] += cycles;
    measured_sum[class_index] += cycles;
    measured_count[class_index]++;
    measured++;
    if (measured < window_jobs) return;

    windows_checked++;
    share = real'(window_sum[LIGHT]) / real'(window_sum[LIGHT] + window_sum[HEAVY]);
    if (share < share_min) share_min = share;
    if (share > share_max) share_max = share;
    if (share < SHARE_LOW || share > SHARE_HIGH) begin
      share_failures++;
      if (share_failures <= REPORT_LIMIT)
        $display(
            "%0d: window ending at measured decode %0d gives the light queue %0.3f",
            cycle,
            measured,
            share
        );
    end
  endfunction

  // Pulses are taken only out of reset, because the block's flops can hold
  // random start values at the first edge of a random-start run.
  always @(posedge clk) begin
    if (first_pass_mode && u_tb.rst_n) begin
      if (u_tb.u_dut.retry_sched_ready_valid && u_tb.u_dut.retry_sched_ready.first_pass)
        ready_event(u_tb.u_dut.retry_sched_ready);
      if (u_tb.u_dut.sched_bf_dispatch_valid && u_tb.u_dut.bf_sched_dispatch_ready)
        dispatch_event(FP_ENGINE, u_tb.u_dut.sched_bf_dispatch);
      if (u_tb.u_dut.bf_sched_end_valid)
        end_event(FP_ENGINE, longint'(u_tb.u_dut.bf_sched_end_cycles));
      if (measuring()) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (ready_list[c].size() < ready_min[c]) ready_min[c] = ready_list[c].size();
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!first_pass_mode) begin
      // a revoke is taken before a dispatch of the same cycle, which refills the bank
      if (u_tb.u_dut.retry_sched_ready_valid) ready_event(u_tb.u_dut.retry_sched_ready);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (u_tb.u_dut.engine_sched_revoke_ack_valid[e] && u_tb.u_dut.engine_sched_revoke_ack_hit[e])
          revoke_event(e);
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (u_tb.u_dut.sched_engine_dispatch_valid[e] && u_tb.u_dut.engine_sched_dispatch_ready[e])
          dispatch_event(e, u_tb.u_dut.sched_engine_dispatch[e]);
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (u_tb.u_dut.engine_sched_end_valid[e])
          end_event(e, longint'(u_tb.u_dut.engine_sched_end_cycles[e]));
      end
      if (measuring()) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (ready_list[c].size() < ready_min[c]) ready_min[c] = ready_list[c].size();
        end
      end
    end
  end

  // ===========================================================================
  // Completion records
  // ===========================================================================

  // Write bursts are paired with their addresses in order, and a burst into
  // the ring is a record whose first 16 bits are the job tag.
  bit aw_is_record[$];
  int w_tag[$];
  longint w_cycle[$];

  always @(posedge clk) begin
    longint unsigned address;
    longint unsigned ring_end;
    int job;
    bit is_record;
    if (u_tb.m_axi_awvalid && u_tb.m_axi_awready) begin
      address  = longint'(u_tb.m_axi_awaddr);
      ring_end = ring_base + (longint'(32) << ring_size_log2);
      aw_is_record.push_back(address >= ring_base && address < ring_end);
    end
    if (u_tb.m_axi_wvalid && u_tb.m_axi_wready && u_tb.m_axi_wlast) begin
      w_tag.push_back(int'(u_tb.m_axi_wdata[15:0]));
      w_cycle.push_back(cycle);
    end
    while (aw_is_record.size() > 0 && w_tag.size() > 0) begin
      is_record = aw_is_record.pop_front();
      job = w_tag.pop_front();
      if (is_record && job < num_jobs && record_cycle[job] < 0) record_cycle[job] = w_cycle[0];
      void'(w_cycle.pop_front());
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  bit results_done;

  initial results_done = 1'b0;

  always @(posedge clk) begin
    if (!results_done && feed_phase == FEED_DONE &&
        u_tb.completions >= pushed[LIGHT] + pushed[HEAVY]) begin
      results_done = 1'b1;
      report();
    end
  end

  function automatic void report();
    longint isolated_worst;
    longint isolated_total;
    longint isolated_count;
    longint mixed_worst;
    longint mixed_total;
    longint mixed_count;
    int worst_job;
    longint latency;
    longint bound;
    int over_bound;
    longint total_cycles;
    string problems[$];

    isolated_worst = 0;
    isolated_total = 0;
    isolated_count = 0;
    mixed_worst = 0;
    mixed_total = 0;
    mixed_count = 0;
    worst_job = -1;
    for (int j = 0; j < num_jobs; j++) begin
      if (class_of(desc_queue_of(j)) != LIGHT || !job_sent[j]) continue;
      if (head_cycle[j] < 0 || record_cycle[j] < 0) begin
        problems.push_back($sformatf("light job %0d has no ready or record time", j));
        continue;
      end
      latency = record_cycle[j] - head_cycle[j];
      if (j < isolated_jobs) begin
        isolated_count++;
        isolated_total += latency;
        if (latency > isolated_worst) isolated_worst = latency;
      end else begin
        mixed_count++;
        mixed_total += latency;
        if (latency > mixed_worst) begin
          mixed_worst = latency;
          worst_job   = j;
        end
      end
    end
    bound = isolated_worst + capped_allowance * capped_cycles;
    over_bound = 0;
    for (int j = isolated_jobs; j < num_jobs; j++) begin
      if (class_of(
              desc_queue_of(j)
          ) == LIGHT && job_sent[j] && record_cycle[j] - head_cycle[j] > bound)
        over_bound++;
    end

    $display("FAIR results at cycle %0d", cycle);
    $display("FAIR measured decodes %0d (light %0d, heavy %0d), %0d windows of %0d", measured,
             measured_count[LIGHT], measured_count[HEAVY], windows_checked, window_jobs);
    $display("FAIR engine cycles per decode: light mean %0d max %0d, heavy mean %0d",
             measured_count[LIGHT] > 0 ? measured_sum[LIGHT] / measured_count[LIGHT] : 0,
             light_cycles_max,
             measured_count[HEAVY] > 0 ? measured_sum[HEAVY] / measured_count[HEAVY] : 0);
    $display("FAIR light share of engine cycles per window: min %0.4f, max %0.4f", share_min,
             share_max);
    $display("FAIR backlog: %0d dispatches checked, %0d without a ready job, fewest ready %0d/%0d",
             dispatches_checked, backlog_failures, ready_min[LIGHT], ready_min[HEAVY]);
    total_cycles = measured_sum[LIGHT] + measured_sum[HEAVY];
    $display("FAIR light share of all measured engine cycles: %0.4f",
             total_cycles > 0 ? real'(measured_sum[LIGHT]) / real'(total_cycles) : 0.0);
    $display("FAIR revoked loads of the mixed run: light %0d, heavy %0d, order differences %0d",
             revokes[LIGHT], revokes[HEAVY], order_mismatches);
    $display("LATENCY isolated: worst %0d, mean %0d cycles over %0d jobs", isolated_worst,
             isolated_count > 0 ? isolated_total / isolated_count : 0, isolated_count);
    $display("LATENCY mixed: worst %0d (job %0d), mean %0d cycles over %0d jobs", mixed_worst,
             worst_job, mixed_count > 0 ? mixed_total / mixed_count : 0, mixed_count);
    $display("LATENCY capped decode %0d cycles, bound %0d, %0d jobs over it", capped_cycles, bound,
             over_bound);
    if (first_pass_mode)
      $display(
          "LATENCY first-pass engine: bound is isolated worst plus %0d capped decodes",
          capped_allowance
      );
    if (worst_job >= 0)
      $display(
          "LATENCY worst job %0d: head at %0d, record at %0d",
          worst_job,
          head_cycle[worst_job],
          record_cycle[worst_job]
      );

    if (measured < min_windows * window_jobs)
      problems.push_back($sformatf(
                         "measured run of %0d decodes holds fewer than %0d full windows of %0d",
                         measured,
                         min_windows,
                         window_jobs
                         ));
    if (total_cycles > 0 && (real'(measured_sum[LIGHT]) < SHARE_LOW * real'(total_cycles) ||
                             real'(measured_sum[LIGHT]) > SHARE_HIGH * real'(total_cycles)))
      problems.push_back($sformatf(
                         "the light queue got %0.3f of all measured engine cycles",
                         real'(measured_sum[LIGHT]) / real'(total_cycles)
                         ));
    if (share_failures > 0)
      problems.push_back($sformatf(
                         "%0d windows outside %0.2f to %0.2f of the engine cycles",
                         share_failures,
                         SHARE_LOW,
                         SHARE_HIGH
                         ));
    if (backlog_failures > 0)
      problems.push_back(
          $sformatf(
          "a queue had no ready job at %0d dispatches of the measured run", backlog_failures));
    if (capped_cycles == 0) problems.push_back("no capped decode ended");
    if (rebuild_mode) begin
      $display("FAIR member decodes of the heavy queue in the measured run: %0d", member_decodes);
      if (member_decodes == 0) problems.push_back("no member decode in the measured run");
    end
    if (over_bound > 0)
      problems.push_back($sformatf(
                         "light-queue latency %0d over isolated worst %0d plus capped decode %0d",
                         mixed_worst,
                         isolated_worst,
                         capped_cycles
                         ));

    // one error for all, since a simulator may stop at the first
    foreach (problems[k]) $display("FAIR FAIL: %s", problems[k]);
    if (problems.size() > 0)
      fail($sformatf("%0d fairness or latency checks failed", problems.size()));
  endfunction

endmodule

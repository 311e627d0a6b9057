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
  localparam int THIRD = 2;
  localparam int NUM_CLASSES = 3;
  localparam int MAX_WINDOW = 4096;
  localparam real SHARE_LOW = 0.45;
  localparam real SHARE_HIGH = 0.55;
  localparam real WEIGHT_TOLERANCE = 0.10;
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
    read_options(file, {vectors, "/fair.txt"});
    $fclose(file);
  end

  // ===========================================================================
  // Options of the settings file
  // ===========================================================================

  // Lines after the first change what is measured and checked:
  //   third Q             a third queue, fed and measured like the others
  //   weights L H T       each queue's share within 10% of its weight's share
  //   no_share            no share check
  //   no_latency          no latency check
  //   backlog MASK        classes that must hold a ready job at every dispatch
  //   from_sense          latency from the end of the job's last sense packet
  //   fp_wait N           a light first pass waits behind at most N others
  //   fp J I              job J's first pass takes I iterations in the model
  //   feed L H T          jobs in the block of each queue, in place of the first line's
  //   drains MASK         classes whose queues drain between their jobs
  //   measure N           decodes of the measured run, in place of the windows
  // With fp lines, first-pass shares count 148 (I + 1) cycles a first pass.
  // A queue that drains can take less than its weight's share, and the
  // backlogged queues take what it leaves. With drains, a draining class is
  // held to its upper limit only and every other class to its lower limit.
  int class_weight[NUM_CLASSES];
  int class_feed[NUM_CLASSES];
  bit drain_class[NUM_CLASSES];
  bit draining;
  int measure_target;
  bit weighted;
  bit share_checked;
  bit latency_checked;
  bit backlog_class[NUM_CLASSES];
  bit from_sense;
  int fp_wait_limit;
  bit model_fp_cycles;
  int fp_iterations[MAX_JOBS];

  function automatic void read_options(int file, string path);
    string line;
    string key;
    int values[3];
    int count;
    class_queue[THIRD] = -1;
    weighted = 1'b0;
    share_checked = 1'b1;
    latency_checked = 1'b1;
    from_sense = 1'b0;
    fp_wait_limit = -1;
    model_fp_cycles = 1'b0;
    draining = 1'b0;
    measure_target = min_windows * window_jobs;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_weight[c]  = 1;
      class_feed[c]    = feed_limit;
      drain_class[c]   = 1'b0;
      backlog_class[c] = c != THIRD;
    end
    for (int j = 0; j < MAX_JOBS; j++) fp_iterations[j] = -1;

    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "third": begin
          count = $sscanf(line, "third %d", class_queue[THIRD]);
          backlog_class[THIRD] = 1'b1;
        end
        "weights": begin
          count = $sscanf(line, "weights %d %d %d", values[0], values[1], values[2]);
          if (count != 3) $fatal(1, "%s: weights needs three numbers", path);
          for (int c = 0; c < NUM_CLASSES; c++) class_weight[c] = values[c];
          weighted = 1'b1;
        end
        "no_share": share_checked = 1'b0;
        "no_latency": latency_checked = 1'b0;
        "backlog": begin
          count = $sscanf(line, "backlog %d", values[0]);
          for (int c = 0; c < NUM_CLASSES; c++) backlog_class[c] = values[0][c];
        end
        "from_sense": from_sense = 1'b1;
        "feed": begin
          count = $sscanf(line, "feed %d %d %d", values[0], values[1], values[2]);
          if (count != 3) $fatal(1, "%s: feed needs three numbers", path);
          for (int c = 0; c < NUM_CLASSES; c++) class_feed[c] = values[c];
        end
        "drains": begin
          count = $sscanf(line, "drains %d", values[0]);
          for (int c = 0; c < NUM_CLASSES; c++) drain_class[c] = values[0][c];
          draining = values[0] != 0;
        end
        "measure": begin
          count = $sscanf(line, "measure %d", measure_target);
          if (count != 1 || measure_target < window_jobs)
            $fatal(1, "%s: measure needs at least one window", path);
        end
        "fp_wait": count = $sscanf(line, "fp_wait %d", fp_wait_limit);
        "fp": begin
          count = $sscanf(line, "fp %d %d", values[0], values[1]);
          if (count != 2 || values[0] < 0 || values[0] >= MAX_JOBS)
            $fatal(1, "%s: bad line %s", path, line);
          fp_iterations[values[0]] = values[1];
          model_fp_cycles = 1'b1;
        end
        default: $fatal(1, "%s: unknown option %s", path, key);
      endcase
    end
  endfunction

  function automatic bit class_present(int class_index);
    return class_queue[class_index] >= 0;
  endfunction

  // share of a class by its weight, among the classes present
  function automatic real weight_share(int class_index);
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) if (class_present(c)) total += class_weight[c];
    return real'(class_weight[class_index]) / real'(total);
  endfunction

  function automatic int class_of(int queue);
    if (queue == class_queue[LIGHT]) return LIGHT;
    if (queue == class_queue[HEAVY]) return HEAVY;
    if (class_present(THIRD) && queue == class_queue[THIRD]) return THIRD;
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

  // Each queue is topped up to its class_feed jobs in the block, so the shared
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
           queue_outstanding[queue] + pushed[class_index] - accepted[class_index] <
           class_feed[class_index])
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
        if (class_present(THIRD)) top_up(THIRD);

        // Past either point the measured run ends. Once it holds every window,
        // only the last light job is sent, and the program waits for its read.
        if (!measure_closed && (pending[LIGHT].size() == 0 || pending[HEAVY].size() == 0 ||
                                (class_present(THIRD) && pending[THIRD].size() == 0))) begin
          measure_closed = 1'b1;
          $display("%0d: a job list ran out after %0d measured decodes", cycle, measured);
        end
        if (!measure_closed && measured >= measure_target) begin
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
          pending[THIRD].delete();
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
  // First passes ahead of a light job
  // ===========================================================================

  // A light first-pass job waits behind the first passes of other queues that
  // the engine holds when it becomes ready, except one that ends in that
  // cycle, and behind those dispatched after it. The count assumes one light
  // job ready at a time, as a light queue with a cap of one slot gives.
  int fp_ahead[MAX_JOBS];
  int fp_after[MAX_JOBS];
  int fp_waits_checked;
  int fp_wait_failures;
  int fp_ahead_worst;
  int fp_after_worst;

  initial begin
    fp_waits_checked = 0;
    fp_wait_failures = 0;
    fp_ahead_worst = 0;
    fp_after_worst = 0;
  end

  function automatic bit other_queue(int job);
    return class_of(desc_queue_of(job)) != LIGHT;
  endfunction

  function automatic void fp_ready(lsh_job_ctx_t ctx, bit decode_ending);
    int job;
    if (class_of(int'(ctx.queue)) != LIGHT) return;
    job = job_of(ctx.dest_addr);
    fp_ahead[job] = 0;
    fp_after[job] = 0;
    for (int k = 0; k < engine_jobs[FP_ENGINE].size(); k++)
      if (other_queue(engine_jobs[FP_ENGINE][k])) fp_ahead[job]++;
    if (decode_ending && engine_jobs[FP_ENGINE].size() > 0 && other_queue(engine_jobs[FP_ENGINE][0]))
      fp_ahead[job]--;
  endfunction

  function automatic void fp_dispatch(int job);
    if (!other_queue(job)) begin
      if (job < isolated_jobs) return;
      fp_waits_checked++;
      if (fp_ahead[job] > fp_ahead_worst) fp_ahead_worst = fp_ahead[job];
      if (fp_after[job] > fp_after_worst) fp_after_worst = fp_after[job];
      return;
    end
    for (int k = 0; k < ready_list[LIGHT].size(); k++) begin
      int waiting;
      waiting = ready_list[LIGHT][k];
      fp_ahead[waiting]++;
      fp_after[waiting]++;
      if (fp_wait_limit >= 0 && waiting >= isolated_jobs && fp_ahead[waiting] == fp_wait_limit + 1)
      begin
        fp_wait_failures++;
        if (fp_wait_failures <= REPORT_LIMIT)
          $display("%0d: light job %0d now waits behind %0d first passes of other queues", cycle,
                   waiting, fp_ahead[waiting]);
      end
    end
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
  real class_share_min[NUM_CLASSES];
  real class_share_max[NUM_CLASSES];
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
      class_share_min[c] = 1.0;
      class_share_max[c] = 0.0;
    end
  end

  function automatic real share_low(int class_index);
    return weight_share(class_index) * (1.0 - WEIGHT_TOLERANCE);
  endfunction

  function automatic real share_high(int class_index);
    return weight_share(class_index) * (1.0 + WEIGHT_TOLERANCE);
  endfunction

  // limits that the checks apply
  function automatic real checked_low(int class_index);
    return draining && drain_class[class_index] ? 0.0 : share_low(class_index);
  endfunction

  function automatic real checked_high(int class_index);
    return draining && !drain_class[class_index] ? 1.0 : share_high(class_index);
  endfunction

  function automatic bit share_outside(int class_index, real share);
    return share < checked_low(class_index) || share > checked_high(class_index);
  endfunction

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

    if (engine == FP_ENGINE) fp_dispatch(job);

    // every backlogged queue must hold a ready job at every decision of the measured run
    if (measuring()) begin
      dispatches_checked++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (backlog_class[c] && ready_list[c].size() == 0) begin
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
    int     job;
    int     class_index;
    int     slot;
    real    share;
    longint share_cycles;
    longint total;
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

    share_cycles = cycles;
    if (engine == FP_ENGINE && model_fp_cycles) begin
      if (fp_iterations[job] < 0) fail($sformatf("job %0d has no first-pass iteration count", job));
      share_cycles = longint'(COLUMNS) * longint'(fp_iterations[job] + 1);
    end

    // sliding window over the last window_jobs decode ends
    slot = measured % window_jobs;
    if (measured >= window_jobs) window_sum[window_class[slot]] -= window_cycles[slot];
    window_class[slot]  = class_index;
    window_cycles[slot] = share_cycles;
    window_sum[class_index] += share_cycles;
    measured_sum[class_index] += share_cycles;
    measured_count[class_index]++;
    measured++;
    if (measured < window_jobs) return;

    windows_checked++;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total += window_sum[c];
    share = real'(window_sum[LIGHT]) / real'(total);
    if (share < share_min) share_min = share;
    if (share > share_max) share_max = share;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real class_share;
      if (!class_present(c)) continue;
      class_share = real'(window_sum[c]) / real'(total);
      if (class_share < class_share_min[c]) class_share_min[c] = class_share;
      if (class_share > class_share_max[c]) class_share_max[c] = class_share;
      if (share_checked && weighted && share_outside(c, class_share)) begin
        share_failures++;
        if (share_failures <= REPORT_LIMIT)
          $display(
              "%0d: window ending at measured decode %0d gives queue %0d %0.3f, its weight %0.3f",
              cycle,
              measured,
              class_queue[c],
              class_share,
              weight_share(c)
          );
      end
    end
    if (share_checked && !weighted && (share < SHARE_LOW || share > SHARE_HIGH)) begin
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
      if (u_tb.u_dut.retry_sched_ready_valid && u_tb.u_dut.retry_sched_ready.first_pass) begin
        ready_event(u_tb.u_dut.retry_sched_ready);
        fp_ready(u_tb.u_dut.retry_sched_ready, u_tb.u_dut.bf_sched_end_valid);
      end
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
        u_tb.completions >= pushed[LIGHT] + pushed[HEAVY] + pushed[THIRD]) begin
      results_done = 1'b1;
      report();
    end
  end

  // From the end of the job's last sense packet, or from the head of its ready list
  function automatic longint latency_start(int job);
    return from_sense ? u_tb.u_nand.job_last_packet[job] : head_cycle[job];
  endfunction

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
      if (class_of(desc_queue_of(j)) != LIGHT || !job_sent[j] || !latency_checked) continue;
      if (latency_start(j) <= 0 || record_cycle[j] < 0) begin
        problems.push_back($sformatf("light job %0d has no ready or record time", j));
        continue;
      end
      latency = record_cycle[j] - latency_start(j);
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
          ) == LIGHT && job_sent[j] && latency_checked && record_cycle[j] - latency_start(j) > bound)
        over_bound++;
    end

    $display("FAIR results at cycle %0d", cycle);
    $display("FAIR measured decodes %0d (light %0d, heavy %0d), %0d windows of %0d", measured,
             measured_count[LIGHT], measured_count[HEAVY], windows_checked, window_jobs);
    $display("FAIR decodes of the mixed run in all: %0d", mixed_decodes);
    $display("FAIR engine cycles per decode: light mean %0d max %0d, heavy mean %0d",
             measured_count[LIGHT] > 0 ? measured_sum[LIGHT] / measured_count[LIGHT] : 0,
             light_cycles_max,
             measured_count[HEAVY] > 0 ? measured_sum[HEAVY] / measured_count[HEAVY] : 0);
    $display("FAIR light share of engine cycles per window: min %0.4f, max %0.4f", share_min,
             share_max);
    $display("FAIR backlog: %0d dispatches checked, %0d without a ready job, fewest ready %0d/%0d",
             dispatches_checked, backlog_failures, ready_min[LIGHT], ready_min[HEAVY]);
    total_cycles = measured_sum[LIGHT] + measured_sum[HEAVY] + measured_sum[THIRD];
    $display("FAIR light share of all measured engine cycles: %0.4f",
             total_cycles > 0 ? real'(measured_sum[LIGHT]) / real'(total_cycles) : 0.0);
    $display("FAIR revoked loads of the mixed run: light %0d, heavy %0d, order differences %0d",
             revokes[LIGHT], revokes[HEAVY], order_mismatches);
    if (weighted || class_present(THIRD)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!class_present(c)) continue;
        $display("SHARE queue %0d weight %0d: %0d decodes, %0.4f of the decodes, %0.4f of the cycles, windows %0.4f to %0.4f, limits %0.4f to %0.4f",
                 class_queue[c], class_weight[c], measured_count[c],
                 real'(measured_count[c]) / real'(measured > 0 ? measured : 1),
                 real'(measured_sum[c]) / real'(total_cycles > 0 ? total_cycles : 1),
                 class_share_min[c], class_share_max[c], checked_low(c), checked_high(c));
      end
    end
    if (model_fp_cycles)
      $display("FAIR first-pass shares count %0d cycles an iteration and %0d more a first pass",
               COLUMNS, COLUMNS);
    if (fp_wait_limit >= 0)
      $display("FPWAIT %0d light first passes checked, most first passes of other queues ahead %0d, of them dispatched after readiness %0d, %0d over %0d",
               fp_waits_checked, fp_ahead_worst, fp_after_worst, fp_wait_failures, fp_wait_limit);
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
          "LATENCY worst job %0d: %s at %0d, record at %0d",
          worst_job,
          from_sense ? "last sense packet" : "head",
          latency_start(worst_job),
          record_cycle[worst_job]
      );

    if (measured < measure_target)
      problems.push_back($sformatf(
                         "measured run of %0d decodes is shorter than %0d decodes in windows of %0d",
                         measured,
                         measure_target,
                         window_jobs
                         ));
    if (share_checked && !weighted && total_cycles > 0 &&
        (real'(measured_sum[LIGHT]) < SHARE_LOW * real'(total_cycles) ||
         real'(measured_sum[LIGHT]) > SHARE_HIGH * real'(total_cycles)))
      problems.push_back($sformatf(
                         "the light queue got %0.3f of all measured engine cycles",
                         real'(measured_sum[LIGHT]) / real'(total_cycles)
                         ));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real cycle_share;
      real decode_share;
      if (!share_checked || !weighted || !class_present(c) || measured == 0 || total_cycles == 0)
        continue;
      cycle_share  = real'(measured_sum[c]) / real'(total_cycles);
      decode_share = real'(measured_count[c]) / real'(measured);
      if (share_outside(c, cycle_share) || share_outside(c, decode_share))
        problems.push_back($sformatf(
                           "queue %0d of weight %0d got %0.3f of the decodes and %0.3f of the engine cycles, limits %0.3f to %0.3f",
                           class_queue[c],
                           class_weight[c],
                           decode_share,
                           cycle_share,
                           checked_low(c),
                           checked_high(c)
                           ));
    end
    if (fp_wait_limit >= 0 && fp_waits_checked == 0)
      problems.push_back("no light first pass of the mixed run was checked");
    if (fp_wait_limit >= 0 && fp_wait_failures > 0)
      problems.push_back($sformatf(
                         "%0d light first passes waited behind more than %0d first passes of other queues, at most %0d",
                         fp_wait_failures,
                         fp_wait_limit,
                         fp_ahead_worst
                         ));
    if (share_failures > 0 && weighted)
      problems.push_back($sformatf(
                         "%0d window shares more than %0.0f%% from their weights",
                         share_failures,
                         100.0 * WEIGHT_TOLERANCE
                         ));
    else if (share_failures > 0)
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
    if (latency_checked && isolated_count == 0) problems.push_back("no isolated light job measured");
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

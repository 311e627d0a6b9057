// =============================================================================
// tb_lsh_toponefair.sv : engine share and latency with one engine built
// =============================================================================

`timescale 1ns / 1ps

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only the queue and the destination of the job context are used
/* verilator lint_off UNUSEDSIGNAL */
module tb_lsh_toponefair;
  import lsh_pkg::*;
  import lsh_tb_pkg::*;

  localparam int ENGINES_BUILT = `LSH_TB_ENGINES_BUILT;
  localparam int LIGHT = 0;
  localparam int HEAVY = 1;
  localparam int NUM_CLASSES = 2;
  localparam int MAX_WINDOW = 4096;
  localparam int REPORT_LIMIT = 8;

  // ===========================================================================
  // Fairness environment
  // ===========================================================================

  tb_lsh_topfair u_fair ();

  logic clk;
  logic checking;

  assign clk = u_fair.u_tb.clk;
  assign checking = u_fair.u_tb.rst_n && u_fair.u_tb.edges_since_release >= 2;

  // Share limits and the capped decode, from the weights, the share
  // tolerance and the heavy profile's cap at one pair of circulants a cycle
  real share_low;
  real share_high;
  longint spec_capped_cycles;

  initial begin
    string vectors;
    int file;
    int count;
    if (ENGINES_BUILT != 1) $fatal(1, "LSH_TB_ENGINES_BUILT is %0d, expected 1", ENGINES_BUILT);
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    file = $fopen({vectors, "/limits.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/limits.txt", vectors);
    count = $fscanf(file, "%f %f %d", share_low, share_high, spec_capped_cycles);
    if (count != 3 || share_low <= 0.0 || share_high >= 1.0 || spec_capped_cycles <= 0)
      $fatal(1, "bad limits in %s/limits.txt", vectors);
    $fclose(file);
  end

  // Each check counts one error at its first failure and prints without
  // stopping, because a simulator that stops at the first $error would
  // otherwise lose the figures of the fairness testbench.
  bit share_failed;
  bit latency_failed;

  initial begin
    share_failed   = 1'b0;
    latency_failed = 1'b0;
  end

  function automatic void fail(string message);
    errors++;
    $display("ONE FAIL: %s", message);
  endfunction

  // ===========================================================================
  // Engine left out
  // ===========================================================================

  for (genvar e = ENGINES_BUILT; e < NUM_ENGINES; e++) begin : g_absent
    lsh_absent_engine_monitor #(
        .ENGINE(e)
    ) u_monitor (
        .clk                 (clk),
        .checking            (checking),
        .dispatch_valid      (u_fair.u_tb.u_dut.sched_engine_dispatch_valid[e]),
        .revoke_valid        (u_fair.u_tb.u_dut.sched_engine_revoke_valid[e]),
        .revoke_ack_valid    (u_fair.u_tb.u_dut.engine_sched_revoke_ack_valid[e]),
        .start_valid         (u_fair.u_tb.u_dut.engine_sched_start_valid[e]),
        .end_valid           (u_fair.u_tb.u_dut.engine_sched_end_valid[e]),
        .result_valid        (u_fair.u_tb.u_dut.engine_retry_result_valid[e]),
        .unload_valid        (u_fair.u_tb.u_dut.engine_output_unload_valid[e]),
        .buffer_request_valid(u_fair.u_tb.u_dut.engine_cwbuf_req_valid[e]),
        .event_valid         (u_fair.u_tb.u_dut.engine_regs_event_valid[e]),
        .araddr              (u_fair.u_tb.s_axil_araddr),
        .arvalid             (u_fair.u_tb.s_axil_arvalid),
        .arready             (u_fair.u_tb.s_axil_arready),
        .rdata               (u_fair.u_tb.s_axil_rdata),
        .rvalid              (u_fair.u_tb.s_axil_rvalid),
        .rready              (u_fair.u_tb.s_axil_rready)
    );
  end

  // ===========================================================================
  // Decode times seen at the engine
  // ===========================================================================

  // The engine time of a decode is counted here from its start pulse to its
  // end pulse, and the engine's own cycle count is only compared with it.
  int engine_jobs[$];
  bit decoding;
  longint start_cycle;
  longint reported_difference_max;
  longint heavy_decode_max;
  longint light_decode_max;

  initial begin
    decoding = 1'b0;
    start_cycle = 0;
    reported_difference_max = 0;
    heavy_decode_max = 0;
    light_decode_max = 0;
  end

  function automatic int class_of(int queue);
    if (queue == u_fair.class_queue[LIGHT]) return LIGHT;
    if (queue == u_fair.class_queue[HEAVY]) return HEAVY;
    return -1;
  endfunction

  function automatic int job_of(logic [ADDR_W-1:0] dest);
    return int'((dest - ADDR_W'(DATA_BASE)) / ADDR_W'(JOB_STRIDE));
  endfunction

  // ===========================================================================
  // Windows of the measured run
  // ===========================================================================

  int mixed_decodes;
  int measured;
  int window_class[MAX_WINDOW];
  longint window_cycles[MAX_WINDOW];
  longint window_sum[NUM_CLASSES];
  longint measured_sum[NUM_CLASSES];
  int measured_count[NUM_CLASSES];
  int windows_checked;
  int share_failures;
  real share_min;
  real share_max;

  initial begin
    mixed_decodes = 0;
    measured = 0;
    windows_checked = 0;
    share_failures = 0;
    share_min = 1.0;
    share_max = 0.0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      window_sum[c] = 0;
      measured_sum[c] = 0;
      measured_count[c] = 0;
    end
  end

  function automatic void decode_end(longint cycles, longint reported);
    int job;
    int class_index;
    int slot;
    real share;
    longint difference;

    if (engine_jobs.size() == 0) begin
      fail("decode end on engine 0 with no job dispatched");
      return;
    end
    job = engine_jobs.pop_front();
    class_index = class_of(desc_queue_of(job));
    difference = reported > cycles ? reported - cycles : cycles - reported;
    if (difference > reported_difference_max) reported_difference_max = difference;
    if (class_index == HEAVY && cycles > heavy_decode_max) heavy_decode_max = cycles;
    if (class_index == LIGHT && cycles > light_decode_max) light_decode_max = cycles;
    if (class_index < 0 || job < u_fair.isolated_jobs) return;

    mixed_decodes++;
    if (mixed_decodes <= u_fair.warmup_decodes || u_fair.measure_closed) return;

    // sliding window over the last window_jobs decode ends
    slot = measured % u_fair.window_jobs;
    if (measured >= u_fair.window_jobs) window_sum[window_class[slot]] -= window_cycles[slot];
    window_class[slot]  = class_index;
    window_cycles[slot] = cycles;
    window_sum[class_index] += cycles;
    measured_sum[class_index] += cycles;
    measured_count[class_index]++;
    measured++;
    if (measured < u_fair.window_jobs) return;

    windows_checked++;
    share = real'(window_sum[LIGHT]) / real'(window_sum[LIGHT] + window_sum[HEAVY]);
    if (share < share_min) share_min = share;
    if (share > share_max) share_max = share;
    if (share < share_low || share > share_high) begin
      share_failures++;
      if (share_failures <= REPORT_LIMIT)
        $display(
            "%0d: window ending at measured decode %0d gives the light queue %0.4f",
            cycle,
            measured,
            share
        );
      if (!share_failed) begin
        share_failed = 1'b1;
        fail($sformatf("light share %0.4f outside %0.4f to %0.4f", share, share_low, share_high));
      end
    end
  endfunction

  // Engine events of a cycle range, with +trace_from=N and +trace_to=N
  longint trace_from;
  longint trace_to;

  initial begin
    trace_from = -1;
    trace_to   = -1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  function automatic void trace(string text);
    if (trace_from >= 0 && cycle >= trace_from && (trace_to < 0 || cycle <= trace_to))
      $display("TRACE %0d: %s", cycle, text);
  endfunction

  function automatic string job_text(int job);
    string name;
    int class_index;
    class_index = class_of(desc_queue_of(job));
    case (class_index)
      LIGHT:   name = "light";
      HEAVY:   name = "heavy";
      default: name = "other";
    endcase
    return $sformatf("%s job %0d", name, job);
  endfunction

  function automatic string loaded_text();
    if (engine_jobs.size() == 0) return "none";
    return job_text(engine_jobs[$]);
  endfunction

  function automatic string decoding_text();
    if (engine_jobs.size() == 0) return "none";
    return job_text(engine_jobs[0]);
  endfunction

  // a revoke is taken before a dispatch of the same cycle, which refills the bank
  always @(posedge clk) begin
    lsh_job_ctx_t ready_context;
    lsh_job_ctx_t dispatch_context;
    if (trace_from >= 0) begin
      ready_context = u_fair.u_tb.u_dut.retry_sched_ready;
      dispatch_context = u_fair.u_tb.u_dut.sched_engine_dispatch[0];
      if (u_fair.u_tb.u_dut.retry_sched_ready_valid)
        trace({"ready ", job_text(job_of(ready_context.dest_addr))});
      if (u_fair.u_tb.u_dut.engine_sched_revoke_ack_valid[0])
        trace($sformatf(
              "revoke answered, hit %0d, loaded %s",
              u_fair.u_tb.u_dut.engine_sched_revoke_ack_hit[0],
              loaded_text()
              ));
      if (u_fair.u_tb.u_dut.sched_engine_dispatch_valid[0] &&
          u_fair.u_tb.u_dut.engine_sched_dispatch_ready[0])
        trace({"dispatch ", job_text(job_of(dispatch_context.dest_addr))});
      if (u_fair.u_tb.u_dut.engine_sched_end_valid[0])
        trace($sformatf(
              "end of %s, %0d cycles", decoding_text(), u_fair.u_tb.u_dut.engine_sched_end_cycles[0]
              ));
      if (u_fair.u_tb.u_dut.engine_sched_start_valid[0]) trace("start");
    end
    if (u_fair.u_tb.u_dut.engine_sched_revoke_ack_valid[0] &&
        u_fair.u_tb.u_dut.engine_sched_revoke_ack_hit[0]) begin
      if (engine_jobs.size() == 0) fail("revoke on engine 0 with no loaded job");
      else void'(engine_jobs.pop_back());
    end
    if (u_fair.u_tb.u_dut.sched_engine_dispatch_valid[0] &&
        u_fair.u_tb.u_dut.engine_sched_dispatch_ready[0])
      engine_jobs.push_back(job_of(u_fair.u_tb.u_dut.sched_engine_dispatch[0].dest_addr));
    if (u_fair.u_tb.u_dut.engine_sched_end_valid[0]) begin
      decode_end(decoding ? cycle - start_cycle : 0,
                 longint'(u_fair.u_tb.u_dut.engine_sched_end_cycles[0]));
      decoding = 1'b0;
    end
    if (u_fair.u_tb.u_dut.engine_sched_start_valid[0]) begin
      if (decoding) fail("engine 0 started a decode before the last one ended");
      decoding = 1'b1;
      start_cycle = cycle;
    end
  end

  // ===========================================================================
  // Light-queue latency
  // ===========================================================================

  // Write bursts are paired with their addresses in order, and a burst into
  // the ring is a record whose first 16 bits are the job tag. Every isolated
  // job has its record before the mixed run starts, so the bound is known
  // from the first mixed record on.
  bit aw_is_record[$];
  int w_tag[$];
  longint w_cycle[$];
  bit recorded[MAX_JOBS];
  int isolated_recorded;
  int light_recorded;
  longint isolated_worst;
  longint mixed_worst;
  int worst_job;
  int over_bound;
  int over_bound_measured;
  longint last_over_cycle;

  initial begin
    isolated_recorded = 0;
    light_recorded = 0;
    isolated_worst = 0;
    mixed_worst = 0;
    worst_job = -1;
    over_bound = 0;
    over_bound_measured = 0;
    last_over_cycle = -1;
    for (int j = 0; j < MAX_JOBS; j++) recorded[j] = 1'b0;
  end

  function automatic void light_record(int job, longint record_cycle);
    longint latency;
    longint bound;
    if (u_fair.head_cycle[job] < 0) begin
      fail($sformatf("light job %0d has a record but never reached the head of its list", job));
      return;
    end
    light_recorded++;
    latency = record_cycle - u_fair.head_cycle[job];
    if (job < u_fair.isolated_jobs) begin
      isolated_recorded++;
      if (latency > isolated_worst) isolated_worst = latency;
      return;
    end
    if (isolated_recorded < u_fair.isolated_jobs)
      fail($sformatf("light job %0d has a record before every isolated job", job));
    if (latency > mixed_worst) begin
      mixed_worst = latency;
      worst_job   = job;
    end
    bound = isolated_worst + spec_capped_cycles;
    if (latency > bound) begin
      over_bound++;
      last_over_cycle = record_cycle;
      if (mixed_decodes > u_fair.warmup_decodes) over_bound_measured++;
      if (over_bound <= REPORT_LIMIT)
        $display(
            "%0d: light job %0d took %0d cycles from the head of its list, bound %0d",
            cycle,
            job,
            latency,
            bound
        );
      if (!latency_failed) begin
        latency_failed = 1'b1;
        fail($sformatf("light job %0d latency %0d over the bound %0d", job, latency, bound));
      end
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned address;
    longint unsigned ring_end;
    int job;
    bit is_record;
    longint record_cycle;
    if (u_fair.u_tb.m_axi_awvalid && u_fair.u_tb.m_axi_awready) begin
      address  = longint'(u_fair.u_tb.m_axi_awaddr);
      ring_end = ring_base + (longint'(32) << ring_size_log2);
      aw_is_record.push_back(address >= ring_base && address < ring_end);
    end
    if (u_fair.u_tb.m_axi_wvalid && u_fair.u_tb.m_axi_wready && u_fair.u_tb.m_axi_wlast) begin
      w_tag.push_back(int'(u_fair.u_tb.m_axi_wdata[15:0]));
      w_cycle.push_back(cycle);
    end
    while (aw_is_record.size() > 0 && w_tag.size() > 0) begin
      is_record = aw_is_record.pop_front();
      job = w_tag.pop_front();
      record_cycle = w_cycle.pop_front();
      if (is_record && job < num_jobs && !recorded[job]) begin
        recorded[job] = 1'b1;
        if (class_of(desc_queue_of(job)) == LIGHT) light_record(job, record_cycle);
      end
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================

  // Printed once every light job sent has its record and the measured run is
  // closed. The fairness testbench reports when the last record of either
  // queue is in.
  bit summary_done;

  initial summary_done = 1'b0;

  always @(negedge clk) begin
    if (!summary_done && u_fair.measure_closed && light_recorded > 0 &&
        light_recorded == u_fair.pushed[LIGHT]) begin
      summary_done = 1'b1;
      summary();
    end
  end

  function automatic void summary();
    longint total_cycles;
    total_cycles = measured_sum[LIGHT] + measured_sum[HEAVY];

    $display("ONE measured decodes %0d (light %0d, heavy %0d), %0d windows of %0d", measured,
             measured_count[LIGHT], measured_count[HEAVY], windows_checked, u_fair.window_jobs);
    $display(
        "ONE light share of engine cycles per window: min %0.4f, max %0.4f, limits %0.4f to %0.4f",
        share_min, share_max, share_low, share_high);
    $display("ONE light share of all measured engine cycles: %0.4f",
             total_cycles > 0 ? real'(measured_sum[LIGHT]) / real'(total_cycles) : 0.0);
    $display("ONE decode times: heavy max %0d, light max %0d, engine count off by %0d at most",
             heavy_decode_max, light_decode_max, reported_difference_max);
    $display("ONE latency: isolated worst %0d, mixed worst %0d (job %0d), %0d light records",
             isolated_worst, mixed_worst, worst_job, light_recorded);
    $display("ONE latency bound %0d = isolated worst + capped decode %0d, %0d jobs over it",
             isolated_worst + spec_capped_cycles, spec_capped_cycles, over_bound);
    $display("ONE latency over the bound: %0d records after the warm-up, the last at cycle %0d",
             over_bound_measured, last_over_cycle);

    if (measured != u_fair.measured)
      fail($sformatf(
           "%0d decodes measured here, %0d by the fairness testbench", measured, u_fair.measured));
    if (measured < u_fair.min_windows * u_fair.window_jobs)
      fail($sformatf(
           "measured run of %0d decodes holds fewer than %0d full windows",
           measured,
           u_fair.min_windows
           ));
    if (total_cycles > 0 && (real'(measured_sum[LIGHT]) < share_low * real'(total_cycles) ||
                             real'(measured_sum[LIGHT]) > share_high * real'(total_cycles)))
      fail("the light queue's share of all measured engine cycles is out of limits");
    if (heavy_decode_max == 0) fail("no heavy decode ended");
  endfunction

endmodule

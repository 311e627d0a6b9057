// =============================================================================
// tb_lsh_engine.sv : decoder engine against the bit-exact model
// =============================================================================

// The scoreboard updates its own state in place at each clock edge.
/* verilator lint_off BLKSEQ */
// Job words and contexts carry fields that only some tests read.
/* verilator lint_off UNUSEDSIGNAL */
module tb_lsh_engine;
  import lsh_pkg::*;

  // ===========================================================================
  // Sizes and codes
  // ===========================================================================

  localparam int MAX_JOBS = 64;
  localparam int JOB_WORDS = 16;
  localparam int MAX_WRITES = 4096;
  localparam int WRITE_W = 52;
  localparam int NUM_JIDS = 1 << TID_W;
  localparam int MAX_LATENCY = 64;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int IDLE_LIMIT = 60_000;

  localparam int ACT_NONE = 0;
  localparam int ACT_STOP_DECODE = 1;
  localparam int ACT_STOP_LOADED = 2;
  localparam int ACT_REVOKE = 3;
  localparam int ACT_PARITY = 4;
  localparam int ACT_RESET = 5;
  localparam int ACT_SERIAL = 6;
  localparam int ACT_FAULT_DECODE = 7;
  localparam int ACT_FAULT_LOAD = 8;
  localparam int ACT_PTR_UPSET = 9;
  localparam int ACT_FAULT_DEC_STATE = 10;
  localparam int ACT_FAULT_LOAD_STATE = 11;
  localparam int ACT_FAULT_LOAD_BEHIND = 12;
  localparam int ACT_FAULT_DEC_BEHIND = 13;
  localparam int ACT_FAULT_LOAD_START = 14;
  localparam int ACT_REVOKE_LATE = 15;
  localparam int ACT_STOP_AT_LAYER = 16;
  localparam int ACT_FAULT_AT_LAYER = 17;
  localparam int STATE_WAIT_LIMIT = 50_000;

  localparam logic [3:0] ILLEGAL_STATE = 4'b0110;

  localparam int EXP_NORMAL = 0;
  localparam int EXP_ABORTED = 1;
  localparam int EXP_PARITY = 2;
  localparam int EXP_NONE = 3;

  localparam int W_CTX = 0;
  localparam int W_DEST_LO = 1;
  localparam int W_DEST_HI = 2;
  localparam int W_ACTION = 3;
  localparam int W_DELAY = 4;
  localparam int W_PARAM = 5;
  localparam int W_END = 6;
  localparam int W_ITERATIONS = 7;
  localparam int W_UNSAT = 8;
  localparam int W_HIST = 9;
  localparam int W_LAYERS = 13;
  localparam int W_EXPECT = 14;
  localparam int W_GAP = 15;

  // ===========================================================================
  // Clock, reset and engine ports
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;

  logic                          regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                   regs_all_tbl_wr;
  logic                          sched_engine_dispatch_valid;
  logic                          engine_sched_dispatch_ready;
  lsh_job_ctx_t                  sched_engine_dispatch;
  logic                          sched_engine_revoke_valid;
  logic                          engine_sched_revoke_ack_valid;
  logic                          engine_sched_revoke_ack_hit;
  logic                          engine_sched_start_valid;
  logic                          engine_sched_end_valid;
  logic            [CYCLE_W-1:0] engine_sched_end_cycles;
  logic                          retry_engine_stop_valid;
  lsh_jid_t                      retry_engine_stop_jid;
  logic                          engine_cwbuf_req_valid;
  logic                          cwbuf_engine_req_ready;
  lsh_buf_req_t                  engine_cwbuf_req;
  logic                          cwbuf_engine_rsp_valid;
  lsh_buf_rsp_t                  cwbuf_engine_rsp;
  logic                          engine_retry_result_valid;
  logic                          retry_engine_result_ready;
  lsh_dec_result_t               engine_retry_result;
  logic                          engine_output_unload_valid;
  logic                          output_engine_unload_ready;
  logic            [ DATA_W-1:0] engine_output_unload_data;
  logic                          engine_output_unload_last;
  lsh_unload_hdr_t               engine_output_unload_hdr;
  logic                          engine_regs_event_valid;
  lsh_event_t                    engine_regs_event;

  lsh_engine #(
      .ENGINE_ID(0)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_all_tbl_wr_valid        (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr              (regs_all_tbl_wr),
      .sched_engine_dispatch_valid  (sched_engine_dispatch_valid),
      .engine_sched_dispatch_ready  (engine_sched_dispatch_ready),
      .sched_engine_dispatch        (sched_engine_dispatch),
      .sched_engine_revoke_valid    (sched_engine_revoke_valid),
      .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
      .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
      .engine_sched_start_valid     (engine_sched_start_valid),
      .engine_sched_end_valid       (engine_sched_end_valid),
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .retry_engine_stop_valid      (retry_engine_stop_valid),
      .retry_engine_stop_jid        (retry_engine_stop_jid),
      .engine_cwbuf_req_valid       (engine_cwbuf_req_valid),
      .cwbuf_engine_req_ready       (cwbuf_engine_req_ready),
      .engine_cwbuf_req             (engine_cwbuf_req),
      .cwbuf_engine_rsp_valid       (cwbuf_engine_rsp_valid),
      .cwbuf_engine_rsp             (cwbuf_engine_rsp),
      .engine_retry_result_valid    (engine_retry_result_valid),
      .retry_engine_result_ready    (retry_engine_result_ready),
      .engine_retry_result          (engine_retry_result),
      .engine_output_unload_valid   (engine_output_unload_valid),
      .output_engine_unload_ready   (output_engine_unload_ready),
      .engine_output_unload_data    (engine_output_unload_data),
      .engine_output_unload_last    (engine_output_unload_last),
      .engine_output_unload_hdr     (engine_output_unload_hdr),
      .engine_regs_event_valid      (engine_regs_event_valid),
      .engine_regs_event            (engine_regs_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Vectors and settings
  // ===========================================================================

  logic        [           31:0] meta_mem          [                   2];
  logic        [    WRITE_W-1:0] write_mem         [          MAX_WRITES];
  logic        [           31:0] job_mem           [MAX_JOBS * JOB_WORDS];
  logic        [SENSE_ROW_W-1:0] row_mem           [MAX_JOBS * BASE_COLS];
  logic        [     DATA_W-1:0] data_mem          [MAX_JOBS * INFO_COLS];

  string                         vector_dir;
  int                            num_jobs;
  int                            num_writes;
  int unsigned                   seed;
  int                            cwbuf_ready_pct;
  int                            cwbuf_latency_max;
  int                            result_ready_pct;
  int                            unload_ready_pct;
  int                            cycle_budget;
  bit                            check_budget;
  bit                            allow_events;

  function automatic logic [31:0] job_word(int job, int word);
    return job_mem[job*JOB_WORDS+word];
  endfunction

  function automatic int job_action(int job);
    return int'(job_word(job, W_ACTION));
  endfunction

  function automatic int job_expect(int job);
    return int'(job_word(job, W_EXPECT));
  endfunction

  // end word: [0] converged, [1] stalled
  function automatic bit job_converged(int job);
    return job_word(job, W_END) [0];
  endfunction

  function automatic bit job_stalled(int job);
    return job_word(job, W_END) [1];
  endfunction

  function automatic bit job_unloads(int job);
    return job_expect(job) == EXP_NORMAL && job_converged(job);
  endfunction

  // Each stimulus process seeds its own generator from the test's seed.
  function automatic int unsigned test_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  function automatic lsh_job_ctx_t job_ctx(int job);
    lsh_job_ctx_t ctx;
    logic [31:0] word;
    word          = job_word(job, W_CTX);
    ctx           = '0;
    ctx.jid       = lsh_jid_t'(word[7:0]);
    ctx.queue     = word[12:8];
    ctx.profile   = word[15:13];
    ctx.page_type = word[17:16];
    ctx.llr_table = {word[17:16], word[19:18]};
    ctx.bank      = word[20];
    word          = job_word(job, W_DEST_HI);
    ctx.dest_addr = {word[7:0], job_word(job, W_DEST_LO)};
    return ctx;
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  int          cycle;
  int          last_progress;
  int          errors;
  int          jid_job          [ NUM_JIDS];
  int          slot_job         [NUM_SLOTS];
  bit          result_seen      [ MAX_JOBS];
  bit          unload_done      [ MAX_JOBS];
  bit          killed           [ MAX_JOBS];
  int          unload_col       [ MAX_JOBS];
  bit          parity_armed     [ MAX_JOBS];
  int          start_time       [ MAX_JOBS];
  int          end_time         [ MAX_JOBS];
  int          end_reported     [ MAX_JOBS];
  int          start_queue      [        $];
  int          decoding_job;
  int          start_count;
  int          end_count;
  int          result_count;
  int          revoke_acks;
  int          revoke_hits;
  bit          last_revoke_hit;
  int          reset_edges;
  int          reset_violations;
  bit          fault_armed      [ MAX_JOBS];
  bit          fault_seen       [ MAX_JOBS];
  int          fsm_events       [NUM_SLOTS];
  int          fsm_event_total;
  int          repair_events    [NUM_SLOTS];
  int unsigned upset_pointer;

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
    $fatal(1, "engine test failed");
  endtask

  function automatic bit job_complete(int job);
    if (killed[job]) return 1'b1;
    if (!result_seen[job]) return 1'b0;
    return !job_unloads(job) || unload_done[job];
  endfunction

  function automatic bit all_complete(int count);
    for (int job = 0; job < count; job++) begin
      if (!job_complete(job)) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Table load
  // ===========================================================================

  // Word 0 of each profile is read back from the engine's copy, its fields at
  // the positions of the PROFILE window.
  task automatic check_profiles();
    for (int n = 0; n < num_writes; n++) begin
      logic [WRITE_W-1:0] entry;
      int bank;
      int profile;
      bit last;
      entry = write_mem[n];
      if (entry[50:48] != 3'(TBL_PROFILE) || entry[33:32] != 2'd0) continue;
      bank    = int'(entry[44]);
      profile = int'(entry[41:34]);
      if (profile >= NUM_PROFILES) continue;
      last = 1'b1;
      for (int later = n + 1; later < num_writes; later++) begin
        if (write_mem[later][50:32] == entry[50:32]) last = 1'b0;
      end
      if (!last) continue;
      if (u_dut.u_tables.profile_q[bank][profile].cap !== entry[ITER_W-1:0] ||
          u_dut.u_tables.profile_q[bank][profile].stall_window !== entry[11:8] ||
          u_dut.u_tables.profile_q[bank][profile].stall_margin !== entry[23:16]) begin
        fail($sformatf("bank %0d profile %0d: word 0 %08x not held", bank, profile, entry[31:0]));
      end
    end
  endtask

  task automatic load_tables();
    for (int n = 0; n < num_writes; n++) begin
      logic [WRITE_W-1:0] entry;
      entry = write_mem[n];
      @(posedge clk);
      regs_all_tbl_wr_valid    <= 1'b1;
      regs_all_tbl_wr.table_id <= lsh_table_e'(entry[50:48]);
      regs_all_tbl_wr.bank     <= entry[44];
      regs_all_tbl_wr.index    <= entry[41:32];
      regs_all_tbl_wr.data     <= entry[31:0];
    end
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;
    regs_all_tbl_wr       <= '0;
  endtask

  // ===========================================================================
  // Codeword buffer model
  // ===========================================================================

  typedef struct {
    int due;
    int job;
    int row;
    bit parity;
  } pending_read_t;

  pending_read_t read_queue[$];
  int            last_due;

  initial begin
    process::self().srandom(test_seed() + 1);
    forever begin
      @(posedge clk or negedge rst_n);
      cwbuf_step();
    end
  end

  task automatic cwbuf_step();
    if (!rst_n) begin
      read_queue.delete();
      cwbuf_engine_req_ready <= 1'b0;
      cwbuf_engine_rsp_valid <= 1'b0;
      cwbuf_engine_rsp       <= '0;
      last_due = 0;
    end else begin
      // accept
      if (engine_cwbuf_req_valid && cwbuf_engine_req_ready) begin
        pending_read_t read;
        int latency;
        read.job = slot_job[engine_cwbuf_req.slot];
        read.row = int'(engine_cwbuf_req.row);
        if (engine_cwbuf_req.write) fail("engine wrote the codeword buffer");
        if (read.job < 0) fail($sformatf("read of slot %0d with no job", engine_cwbuf_req.slot));
        if (read.row >= BASE_COLS) fail($sformatf("read of row %0d", read.row));
        read.parity = 1'b0;
        if (parity_armed[read.job] && read.row == int'(job_word(read.job, W_PARAM))) begin
          read.parity = 1'b1;
          parity_armed[read.job] = 1'b0;
        end
        latency  = 1 + int'($urandom_range(0, cwbuf_latency_max - 1));
        read.due = cycle + latency;
        if (read.due <= last_due) read.due = last_due + 1;
        last_due = read.due;
        read_queue.push_back(read);
      end

      // respond in request order
      cwbuf_engine_rsp_valid <= 1'b0;
      if (read_queue.size() > 0 && read_queue[0].due <= cycle + 1) begin
        pending_read_t read;
        read = read_queue.pop_front();
        cwbuf_engine_rsp_valid        <= 1'b1;
        cwbuf_engine_rsp.data         <= row_mem[read.job*BASE_COLS+read.row];
        cwbuf_engine_rsp.parity_error <= read.parity;
      end

      cwbuf_engine_req_ready <= read_queue.size() < MAX_LATENCY && int'($urandom_range(
          0, 99
      )) < cwbuf_ready_pct;
    end
  endtask

  // ===========================================================================
  // Result consumer
  // ===========================================================================

  initial begin
    process::self().srandom(test_seed() + 2);
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        retry_engine_result_ready <= 1'b0;
      end else begin
        if (engine_retry_result_valid && retry_engine_result_ready) begin
          check_result(engine_retry_result);
        end
        retry_engine_result_ready <= int'($urandom_range(0, 99)) < result_ready_pct;
      end
    end
  end

  task automatic check_result(lsh_dec_result_t result);
    int job;
    int kind;
    job = jid_job[result.jid];
    last_progress = cycle;
    result_count++;
    if (job < 0) fail($sformatf("result for unknown jid %02x", result.jid));
    if (fault_armed[job]) begin
      if (!result.fault || result.converged || result.stalled) begin
        fail($sformatf(
             "job %0d: fault %0b converged %0b stalled %0b after a forced FSM state",
             job,
             result.fault,
             result.converged,
             result.stalled
             ));
      end
      fault_armed[job] = 1'b0;
      fault_seen[job]  = 1'b1;
      foreach (start_queue[n]) begin
        if (start_queue[n] == job) begin
          start_queue.delete(n);
          break;
        end
      end
      $display("%0d: result job %0d jid %02x fault", cycle, job, result.jid);
      return;
    end
    if (result_seen[job]) fail($sformatf("second result for job %0d", job));
    if (killed[job]) fail($sformatf("result for job %0d after its reset", job));
    result_seen[job] = 1'b1;
    kind = job_expect(job);
    if (result.fault) fail($sformatf("job %0d: fault set", job));

    case (kind)
      EXP_NORMAL: begin
        if (result.aborted || result.parity_error) begin
          fail($sformatf(
               "job %0d: aborted %0b parity_error %0b", job, result.aborted, result.parity_error));
        end
        if (result.converged !== job_converged(job)) begin
          fail($sformatf(
               "job %0d: converged %0b, model %0b", job, result.converged, job_converged(job)));
        end
        if (result.stalled !== job_stalled(job)) begin
          fail($sformatf("job %0d: stalled %0b, model %0b", job, result.stalled, job_stalled(job)));
        end
        if (32'(result.iterations) !== job_word(job, W_ITERATIONS)) begin
          fail($sformatf(
               "job %0d: iterations %0d, model %0d",
               job,
               result.iterations,
               job_word(
                   job, W_ITERATIONS
               )
               ));
        end
        if (32'(result.unsat) !== job_word(job, W_UNSAT)) begin
          fail($sformatf("job %0d: unsat %0d, model %0d", job, result.unsat, job_word(job, W_UNSAT)
               ));
        end
        for (int b = 0; b < NUM_BINS; b++) begin
          logic [31:0] pair;
          logic [HIST_W-1:0] expected;
          pair     = job_word(job, W_HIST + b / 2);
          expected = b % 2 == 0 ? pair[15:0] : pair[31:16];
          if (result.histogram[b] !== expected) begin
            fail($sformatf(
                 "job %0d: histogram bin %0d %0d, model %0d", job, b, result.histogram[b], expected
                 ));
          end
        end
      end
      EXP_ABORTED: begin
        if (!result.aborted || result.converged || result.stalled || result.parity_error) begin
          fail($sformatf(
               "job %0d: aborted %0b converged %0b stalled %0b parity_error %0b, stop expected",
               job,
               result.aborted,
               result.converged,
               result.stalled,
               result.parity_error
               ));
        end
      end
      EXP_PARITY: begin
        if (!result.parity_error || result.converged || result.stalled) begin
          fail($sformatf(
               "job %0d: parity_error %0b converged %0b stalled %0b, parity error expected",
               job,
               result.parity_error,
               result.converged,
               result.stalled
               ));
        end
      end
      EXP_NONE: fail($sformatf("job %0d: no result expected after its reset", job));
      default:  fail($sformatf("job %0d: unknown expectation %0d", job, kind));
    endcase
    $display("%0d: result job %0d jid %02x converged %0b iterations %0d unsat %0d cycles %0d%s%s%s",
             cycle, job, result.jid, result.converged, result.iterations, result.unsat,
             result.cycles, result.stalled ? " stalled" : "", result.aborted ? " aborted" : "",
             result.parity_error ? " parity" : "");
  endtask

  // ===========================================================================
  // Unload consumer
  // ===========================================================================

  initial begin
    process::self().srandom(test_seed() + 3);
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        output_engine_unload_ready <= 1'b0;
      end else begin
        if (engine_output_unload_valid && output_engine_unload_ready) begin
          check_unload();
        end
        output_engine_unload_ready <= int'($urandom_range(0, 99)) < unload_ready_pct;
      end
    end
  end

  task automatic check_unload();
    int job;
    int col;
    lsh_job_ctx_t ctx;
    job = jid_job[engine_output_unload_hdr.jid];
    last_progress = cycle;
    if (job < 0) fail($sformatf("unload for unknown jid %02x", engine_output_unload_hdr.jid));
    if (!job_unloads(job)) fail($sformatf("unload for job %0d, which does not converge", job));
    if (unload_done[job]) fail($sformatf("second unload for job %0d", job));
    ctx = job_ctx(job);
    if (engine_output_unload_hdr.dest_addr !== ctx.dest_addr) begin
      fail($sformatf(
           "job %0d: unload dest %010x, expected %010x",
           job,
           engine_output_unload_hdr.dest_addr,
           ctx.dest_addr
           ));
    end
    col = unload_col[job];
    if (engine_output_unload_data !== data_mem[job*INFO_COLS+col]) begin
      fail($sformatf(
           "job %0d column %0d: data %064x, model %064x",
           job,
           col,
           engine_output_unload_data,
           data_mem[job*INFO_COLS+col]
           ));
    end
    if (engine_output_unload_last !== (col == INFO_COLS - 1)) begin
      fail($sformatf("job %0d column %0d: last %0b", job, col, engine_output_unload_last));
    end
    unload_col[job] = col + 1;
    if (col == INFO_COLS - 1) unload_done[job] = 1'b1;
  endtask

  // ===========================================================================
  // Pulse monitor
  // ===========================================================================

  // Outputs are checked from the second edge in reset, because flops with an
  // asynchronous reset only see the initial reset at the first edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && (engine_sched_dispatch_ready || engine_retry_result_valid || engine_output_unload_valid ||
          engine_cwbuf_req_valid || engine_sched_start_valid || engine_sched_end_valid ||
          engine_sched_revoke_ack_valid || engine_regs_event_valid)) begin
        // reported at the end so that the decode checks still run
        if (reset_violations == 0) begin
          $display("%0d: valid or ready output high in reset (%b)", cycle, {
                   engine_sched_dispatch_ready, engine_retry_result_valid,
                   engine_output_unload_valid, engine_cwbuf_req_valid, engine_sched_start_valid,
                   engine_sched_end_valid, engine_sched_revoke_ack_valid, engine_regs_event_valid});
        end
        reset_violations++;
      end
    end else begin
      reset_edges = 0;
      if ($isunknown(
              {
                engine_sched_dispatch_ready,
                engine_retry_result_valid,
                engine_output_unload_valid,
                engine_cwbuf_req_valid,
                engine_sched_start_valid,
                engine_sched_end_valid,
                engine_sched_revoke_ack_valid,
                engine_regs_event_valid
              }
          )) begin
        fail("valid or ready output unknown");
      end

      // an end and the next start can share a cycle
      if (engine_sched_end_valid) begin
        end_count++;
        $display("%0d: end, %0d cycles reported", cycle, engine_sched_end_cycles);
        if (engine_sched_end_cycles != 0) begin
          if (decoding_job < 0) fail("end pulse with cycles but no decode");
          end_time[decoding_job] = cycle;
          end_reported[decoding_job] = int'(engine_sched_end_cycles);
          decoding_job = -1;
        end
      end

      if (engine_sched_start_valid) begin
        start_count++;
        if (decoding_job >= 0) fail($sformatf("start while job %0d decodes", decoding_job));
        if (start_queue.size() == 0) fail("start pulse with no job expected to start");
        decoding_job = start_queue.pop_front();
        start_time[decoding_job] = cycle;
        $display("%0d: start job %0d", cycle, decoding_job);
      end

      if (engine_sched_revoke_ack_valid) begin
        revoke_acks++;
        last_revoke_hit = engine_sched_revoke_ack_hit;
        if (engine_sched_revoke_ack_hit) revoke_hits++;
      end

      if (engine_regs_event_valid) begin
        $display("%0d: event unit %0d slot %0d code %0d", cycle, engine_regs_event.unit,
                 engine_regs_event.slot, engine_regs_event.code);
        if (!allow_events) fail("unexpected engine event");
        if (engine_regs_event.code == EV_FSM_ILLEGAL) begin
          fsm_events[engine_regs_event.slot]++;
          fsm_event_total++;
        end
        if (engine_regs_event.code == EV_PTR_REPAIRED) repair_events[engine_regs_event.slot]++;
      end
    end
  end

  // ===========================================================================
  // Dispatch driver
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic dispatch(int job, bit at_once);
    lsh_job_ctx_t ctx;
    ctx = job_ctx(job);
    jid_job[ctx.jid] = job;
    slot_job[ctx.jid.slot] = job;
    parity_armed[job] = job_action(job) == ACT_PARITY;
    if (!at_once) @(posedge clk);
    sched_engine_dispatch_valid <= 1'b1;
    sched_engine_dispatch       <= ctx;
    do @(posedge clk); while (!(engine_sched_dispatch_ready && rst_n));
    sched_engine_dispatch_valid <= 1'b0;
    sched_engine_dispatch       <= '0;
    if (job_expect(job) != EXP_PARITY && job_action(job) != ACT_STOP_LOADED) begin
      start_queue.push_back(job);
    end
  endtask

  task automatic pulse_stop(int job);
    lsh_job_ctx_t ctx;
    ctx = job_ctx(job);
    @(posedge clk);
    retry_engine_stop_valid <= 1'b1;
    retry_engine_stop_jid   <= ctx.jid;
    @(posedge clk);
    retry_engine_stop_valid <= 1'b0;
    retry_engine_stop_jid   <= '0;
  endtask

  task automatic revoke(int job);
    int acks;
    acks = revoke_acks;
    @(posedge clk);
    sched_engine_revoke_valid <= 1'b1;
    @(posedge clk);
    sched_engine_revoke_valid <= 1'b0;
    for (int n = 0; n < 64 && revoke_acks == acks; n++) @(posedge clk);
    if (revoke_acks == acks) fail($sformatf("job %0d: revoke not answered", job));
    if (!last_revoke_hit) fail($sformatf("job %0d: revoke of a loaded job missed", job));
    // the revoked job left the engine, so it is no longer expected to start
    if (start_queue.size() == 0 || start_queue[$] != job) begin
      fail($sformatf("job %0d: revoked job not pending", job));
    end
    void'(start_queue.pop_back());
    $display("%0d: job %0d revoked, dispatched again", cycle, job);
    dispatch(job, 1'b0);
  endtask

  // The revoke is driven delay cycles after the cycle of the start pulse. A
  // revoke in the start cycle itself holds the start back, so the cycle after
  // it is the earliest one that misses. The job must go on decoding to the
  // model's result with no second start.
  task automatic revoke_after_start(int job);
    int acks;
    int starts;
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > STATE_WAIT_LIMIT || result_seen[job]) begin
        fail($sformatf("job %0d: no start pulse before its revoke", job));
      end
    end while (decoding_job != job);
    repeat (int'(job_word(job, W_DELAY))) @(negedge clk);
    if (result_seen[job]) fail($sformatf("job %0d: result before its revoke", job));
    acks   = revoke_acks;
    starts = start_count;
    sched_engine_revoke_valid <= 1'b1;
    @(negedge clk);
    sched_engine_revoke_valid <= 1'b0;
    for (int n = 0; n < 64 && revoke_acks == acks; n++) @(posedge clk);
    if (revoke_acks != acks + 1) fail($sformatf("job %0d: revoke not answered once", job));
    if (last_revoke_hit) fail($sformatf("job %0d: revoke after the start pulse hit", job));
    if (decoding_job != job && !result_seen[job]) begin
      fail($sformatf("job %0d: neither decoding nor ended after a missed revoke", job));
    end
    $display("%0d: job %0d: revoke %0d cycles after its start missed", cycle, job, job_word(
             job, W_DELAY));
    while (!result_seen[job]) @(posedge clk);
    if (start_count != starts) fail($sformatf("job %0d: start pulse after a missed revoke", job));
  endtask

  task automatic engine_reset(int job);
    @(negedge clk);
    rst_n = 1'b0;
    killed[job] = 1'b1;
    sched_engine_dispatch_valid <= 1'b0;
    sched_engine_revoke_valid   <= 1'b0;
    retry_engine_stop_valid     <= 1'b0;
    start_queue.delete();
    decoding_job = -1;
    wait_cycles(4);
    $display("%0d: reset in mid-decode of job %0d", cycle, job);
  endtask

  // at_once forces in the current low phase, else in the next one
  task automatic force_fault(int job, bit decode_fsm, bit at_once = 1'b0);
    lsh_job_ctx_t ctx;
    int events;
    ctx = job_ctx(job);
    events = fsm_events[ctx.jid.slot];
    fault_armed[job] = 1'b1;
    if (!at_once) @(negedge clk);
    if (decode_fsm) force u_dut.u_ctrl.dec_state_q = lsh_dec_pkg::dec_state_e'(ILLEGAL_STATE);
    else force u_dut.u_llrmap.state_q = lsh_dec_pkg::load_state_e'(ILLEGAL_STATE);
    @(negedge clk);
    if (decode_fsm) release u_dut.u_ctrl.dec_state_q;
    else release u_dut.u_llrmap.state_q;
    $display("%0d: job %0d: %s state forced illegal", cycle, job, decode_fsm ? "decode" : "load");
    while (!fault_seen[job]) @(posedge clk);
    wait_cycles(4);
    if (fsm_events[ctx.jid.slot] == events) begin
      fail($sformatf("job %0d: no FSM_ILLEGAL event for slot %0d", job, ctx.jid.slot));
    end
    dispatch(job, 1'b0);
  endtask

  // The FSM is upset once it holds the given state for the job. The job that
  // the upset hits must end with a fault and is then dispatched again.
  task automatic force_fault_in_state(int job, bit decode_fsm, logic [3:0] state);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > STATE_WAIT_LIMIT) begin
        fail($sformatf(
             "job %0d: %s state %b not reached", job, decode_fsm ? "decode" : "load", state));
      end
    end while ((decode_fsm ? 4'(u_dut.u_ctrl.dec_state_q) : 4'(u_dut.u_llrmap.state_q)) != state);
    $display("%0d: job %0d: %s FSM upset in state %b", cycle, job, decode_fsm ? "decode" : "load",
             state);
    force_fault(job, decode_fsm, 1'b1);
  endtask

  // An idle load FSM holds no job. Its upset is logged and changes no job,
  // also not one whose load has finished and that waits for its decode.
  task automatic upset_idle_load(int job);
    int events;
    events = fsm_event_total;
    force u_dut.u_llrmap.state_q = lsh_dec_pkg::load_state_e'(ILLEGAL_STATE);
    @(negedge clk);
    release u_dut.u_llrmap.state_q;
    $display("%0d: job %0d: load state forced illegal while idle", cycle, job);
    wait_cycles(8);
    if (fsm_event_total == events) fail($sformatf("job %0d: no FSM_ILLEGAL event", job));
  endtask

  // The job loads behind another job's decode. Once its load is done and the
  // decode runs, a load FSM upset must change no job, and a decode FSM upset
  // must fail the decoding job only.
  task automatic force_fault_behind(int job, bit decode_fsm);
    int waited;
    int target;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > STATE_WAIT_LIMIT || decoding_job == job) begin
        fail($sformatf("job %0d: no decode ran while the job waited loaded", job));
      end
    end while (!(u_dut.u_ctrl.loaded_valid_q && u_dut.u_ctrl.loaded_done_q &&
                 !u_dut.u_ctrl.loaded_report_q && decoding_job >= 0 &&
                 u_dut.u_ctrl.dec_state_q == lsh_dec_pkg::DEC_RUN));
    target = decode_fsm ? decoding_job : job;
    $display("%0d: job %0d waits loaded behind job %0d, %s FSM upset", cycle, job, decoding_job,
             decode_fsm ? "decode" : "load");
    if (decode_fsm) force_fault(target, 1'b1, 1'b1);
    else upset_idle_load(job);
  endtask

  // The load FSM is upset in the cycle in which the job, loaded with the
  // decode FSM idle, would start its decode. The job must decode as usual.
  task automatic force_fault_at_start(int job);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > STATE_WAIT_LIMIT || decoding_job == job) begin
        fail($sformatf("job %0d: start cycle not reached", job));
      end
    end while (!(u_dut.u_ctrl.loaded_valid_q && u_dut.u_ctrl.loaded_done_q &&
                 !u_dut.u_ctrl.loaded_report_q && u_dut.u_ctrl.dec_state_q ==
                 lsh_dec_pkg::DEC_IDLE && u_dut.u_llrmap.state_q == lsh_dec_pkg::LOAD_IDLE));
    $display("%0d: job %0d: load FSM upset as the decode would start", cycle, job);
    upset_idle_load(job);
  endtask

  // One copy of a Q FIFO pointer is flipped for one cycle. The decode must
  // go on with its data intact and the repair must be logged.
  task automatic pointer_upset(int job, bit read_pointer);
    lsh_job_ctx_t ctx;
    int events;
    ctx = job_ctx(job);
    events = repair_events[ctx.jid.slot];
    @(negedge clk);
    // The pointer width is private to the FIFO, so the bad value is forced
    // from a wider variable and truncated.
    /* verilator lint_off WIDTHTRUNC */
    if (read_pointer) begin
      upset_pointer = 32'(u_dut.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_a_q) ^ 32'd1;
      force u_dut.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_a_q = upset_pointer;
    end else begin
      upset_pointer = 32'(u_dut.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q) ^ 32'd1;
      force u_dut.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q = upset_pointer;
    end
    /* verilator lint_on WIDTHTRUNC */

    // Released within the low phase, so the copy keeps the bad value only
    // until the repair at the next edge.
    #1;
    release u_dut.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_a_q;
    release u_dut.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q;
    $display("%0d: job %0d: %s pointer copy upset", cycle, job, read_pointer ? "read" : "write");
    while (!result_seen[job]) @(posedge clk);
    if (repair_events[ctx.jid.slot] == events) begin
      fail($sformatf("job %0d: no PTR_REPAIRED event for slot %0d", job, ctx.jid.slot));
    end
  endtask

  // Waits for the done status of the decode's layer number layer, counted in
  // processing order from 0, and returns in the low phase of that cycle.
  task automatic wait_layer_done(int job, int layer);
    int count;
    int waited;
    count  = 0;
    waited = 0;
    forever begin
      @(negedge clk);
      waited++;
      if (waited > CYCLE_LIMIT || result_seen[job] || decoding_job != job) begin
        fail($sformatf("job %0d: decode ended before the status of layer %0d", job, layer));
      end
      if (u_dut.u_ctrl.dp_ctrl_done_valid && u_dut.u_ctrl.dec_state_q == lsh_dec_pkg::DEC_RUN) begin
        if (count == layer) break;
        count++;
      end
    end
    $display("%0d: job %0d: status of layer %0d", cycle, job, layer);
  endtask

  task automatic run_jobs();
    bit after_reset;
    after_reset = 1'b0;
    for (int job = 0; job < num_jobs; job++) begin
      int action;
      int starts;
      action = job_action(job);
      if (!after_reset) begin
        if (action inside {ACT_STOP_DECODE, ACT_PARITY, ACT_RESET, ACT_SERIAL, ACT_FAULT_DECODE,
                           ACT_FAULT_LOAD, ACT_PTR_UPSET, ACT_FAULT_DEC_STATE,
                           ACT_FAULT_LOAD_STATE, ACT_FAULT_LOAD_START, ACT_STOP_AT_LAYER,
                           ACT_FAULT_AT_LAYER}) begin
          while (!all_complete(job)) @(posedge clk);
        end
        wait_cycles(int'(job_word(job, W_GAP)));
      end
      starts = start_count;
      dispatch(job, after_reset);
      after_reset = 1'b0;

      case (action)
        ACT_STOP_DECODE: begin
          while (start_count == starts) @(posedge clk);
          wait_cycles(int'(job_word(job, W_DELAY)));
          pulse_stop(job);
        end
        ACT_STOP_LOADED: begin
          wait_cycles(int'(job_word(job, W_DELAY)));
          pulse_stop(job);
        end
        ACT_REVOKE: begin
          wait_cycles(int'(job_word(job, W_DELAY)));
          revoke(job);
        end
        ACT_REVOKE_LATE: begin
          revoke_after_start(job);
        end
        ACT_PARITY: begin
          while (!result_seen[job]) @(posedge clk);
          if (start_count != starts) fail($sformatf("job %0d: decode after a parity error", job));
        end
        ACT_RESET: begin
          while (start_count == starts) @(posedge clk);
          wait_cycles(int'(job_word(job, W_DELAY)));
          engine_reset(job);
          // the next job is offered in the first cycle after reset
          @(posedge clk);
          rst_n <= 1'b1;
          after_reset = 1'b1;
        end
        ACT_FAULT_DECODE: begin
          while (start_count == starts) @(posedge clk);
          wait_cycles(int'(job_word(job, W_DELAY)));
          force_fault(job, 1'b1);
        end
        ACT_FAULT_LOAD: begin
          wait_cycles(int'(job_word(job, W_DELAY)));
          force_fault(job, 1'b0);
        end
        ACT_FAULT_DEC_STATE: begin
          while (start_count == starts) @(posedge clk);
          force_fault_in_state(job, 1'b1, 4'(job_word(job, W_PARAM)));
        end
        ACT_FAULT_LOAD_STATE: begin
          force_fault_in_state(job, 1'b0, 4'(job_word(job, W_PARAM)));
        end
        ACT_FAULT_LOAD_BEHIND: begin
          force_fault_behind(job, 1'b0);
        end
        ACT_FAULT_DEC_BEHIND: begin
          force_fault_behind(job, 1'b1);
        end
        ACT_FAULT_LOAD_START: begin
          force_fault_at_start(job);
        end
        ACT_STOP_AT_LAYER: begin
          while (start_count == starts) @(posedge clk);
          wait_layer_done(job, int'(job_word(job, W_PARAM)));
          pulse_stop(job);
        end
        ACT_FAULT_AT_LAYER: begin
          while (start_count == starts) @(posedge clk);
          wait_layer_done(job, int'(job_word(job, W_PARAM)));
          force_fault(job, 1'b1);
        end
        ACT_PTR_UPSET: begin
          while (start_count == starts) @(posedge clk);
          wait_cycles(int'(job_word(job, W_DELAY)));
          pointer_upset(job, job_word(job, W_PARAM) != 0);
        end
        ACT_NONE, ACT_SERIAL: ;
        default: fail($sformatf("job %0d: unknown action %0d", job, action));
      endcase
    end
  endtask

  // ===========================================================================
  // Cycle figures
  // ===========================================================================

  task automatic report_cycles();
    longint decode_cycles;
    longint layers;
    int decodes;
    int worst;
    int previous_start;
    int intervals;
    longint interval_sum;
    int worst_interval;
    decode_cycles  = 0;
    layers         = 0;
    decodes        = 0;
    worst          = 0;
    previous_start = -1;
    intervals      = 0;
    interval_sum   = 0;
    worst_interval = 0;
    for (int job = 0; job < num_jobs; job++) begin
      int cycles;
      if (job_expect(job) != EXP_NORMAL || start_time[job] < 0 || end_time[job] < 0) continue;
      cycles = end_time[job] - start_time[job];
      decode_cycles += longint'(cycles);
      layers += longint'(job_word(job, W_LAYERS));
      decodes++;
      if (cycles > worst) worst = cycles;
      $display("cycles: job %0d iterations %0d layers %0d decode %0d reported %0d", job, job_word(
               job, W_ITERATIONS), job_word(job, W_LAYERS), cycles, end_reported[job]);
      if (previous_start >= 0) begin
        intervals++;
        interval_sum += longint'(start_time[job]) - longint'(previous_start);
        if (start_time[job] - previous_start > worst_interval) begin
          worst_interval = start_time[job] - previous_start;
        end
      end
      previous_start = start_time[job];
    end
    if (decodes > 0 && layers > 0) begin
      $display("cycles: %0d decodes, %0.1f cycles per iteration, %0.1f per eight iterations",
               decodes, 16.0 * real'(decode_cycles) / real'(layers),
               128.0 * real'(decode_cycles) / real'(layers));
    end
    if (intervals > 0) begin
      $display("cycles: start to start mean %0.1f, worst %0d", real'(interval_sum) / intervals,
               worst_interval);
    end
    if (check_budget) begin
      if (worst > cycle_budget) begin
        fail($sformatf("decode of %0d cycles, budget %0d", worst, cycle_budget));
      end
      if (intervals > 0 && worst_interval > cycle_budget) begin
        fail($sformatf("start to start %0d cycles, budget %0d", worst_interval, cycle_budget));
      end
      $display("cycles: within %0d per eight-iteration codeword", cycle_budget);
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    rst_n                       = 1'b0;
    cycle                       = 0;
    errors                      = 0;
    decoding_job                = -1;
    start_count                 = 0;
    end_count                   = 0;
    result_count                = 0;
    revoke_acks                 = 0;
    revoke_hits                 = 0;
    last_revoke_hit             = 1'b0;
    reset_edges                 = 0;
    reset_violations            = 0;
    regs_all_tbl_wr_valid       = 1'b0;
    regs_all_tbl_wr             = '0;
    sched_engine_dispatch_valid = 1'b0;
    sched_engine_dispatch       = '0;
    sched_engine_revoke_valid   = 1'b0;
    retry_engine_stop_valid     = 1'b0;
    retry_engine_stop_jid       = '0;
    foreach (jid_job[n]) jid_job[n] = -1;
    foreach (slot_job[n]) slot_job[n] = -1;
    foreach (fsm_events[n]) fsm_events[n] = 0;
    fsm_event_total = 0;
    foreach (repair_events[n]) repair_events[n] = 0;
    for (int job = 0; job < MAX_JOBS; job++) begin
      result_seen[job]  = 1'b0;
      unload_done[job]  = 1'b0;
      killed[job]       = 1'b0;
      unload_col[job]   = 0;
      parity_armed[job] = 1'b0;
      fault_armed[job]  = 1'b0;
      fault_seen[job]   = 1'b0;
      start_time[job]   = -1;
      end_time[job]     = -1;
      end_reported[job] = -1;
    end

    // settings
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors/engine/engine_hard";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cwbuf_ready=%d", cwbuf_ready_pct)) cwbuf_ready_pct = 70;
    if (!$value$plusargs("cwbuf_latency=%d", cwbuf_latency_max)) cwbuf_latency_max = 6;
    if (!$value$plusargs("result_ready=%d", result_ready_pct)) result_ready_pct = 60;
    if (!$value$plusargs("unload_ready=%d", unload_ready_pct)) unload_ready_pct = 60;
    if (!$value$plusargs("budget=%d", cycle_budget)) cycle_budget = 3482;
    check_budget = $test$plusargs("check_budget");
    allow_events = $test$plusargs("allow_events");
    if (cwbuf_latency_max < 1) cwbuf_latency_max = 1;
    process::self().srandom(seed);

    $readmemh({vector_dir, "/meta.hex"}, meta_mem);
    num_jobs   = int'(meta_mem[0]);
    num_writes = int'(meta_mem[1]);
    if (num_jobs < 1 || num_jobs > MAX_JOBS || num_writes < 1 || num_writes > MAX_WRITES) begin
      fail($sformatf("bad vectors in %s", vector_dir));
    end
    $readmemh({vector_dir, "/tables.hex"}, write_mem, 0, num_writes - 1);
    $readmemh({vector_dir, "/jobs.hex"}, job_mem, 0, num_jobs * JOB_WORDS - 1);
    $readmemh({vector_dir, "/rows.hex"}, row_mem, 0, num_jobs * BASE_COLS - 1);
    $readmemh({vector_dir, "/data.hex"}, data_mem, 0, num_jobs * INFO_COLS - 1);
    $display("vectors %s: %0d jobs, %0d table writes, seed %0d", vector_dir, num_jobs, num_writes,
             seed);

    // reset and tables
    wait_cycles(5);
    @(posedge clk);
    rst_n <= 1'b1;
    load_tables();
    @(posedge clk);
    check_profiles();

    // jobs
    last_progress = cycle;
    run_jobs();
    while (!all_complete(num_jobs)) @(posedge clk);
    wait_cycles(200);

    // final checks
    report_cycles();
    for (int job = 0; job < num_jobs; job++) begin
      if (!killed[job] && unload_col[job] != 0 && !unload_done[job]) begin
        fail($sformatf("job %0d: unload stopped at column %0d", job, unload_col[job]));
      end
    end
    if (end_count != result_count) begin
      fail($sformatf("%0d end pulses for %0d results", end_count, result_count));
    end
    if (read_queue.size() != 0) fail("codeword-buffer reads left over");
    if (reset_violations != 0) begin
      fail($sformatf("valid or ready output high in %0d cycles of reset", reset_violations));
    end
    $display("%0d results, %0d starts, %0d revokes (%0d hits), %0d cycles", result_count,
             start_count, revoke_acks, revoke_hits, cycle);
    $display("TEST PASSED");
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n && cycle - last_progress > IDLE_LIMIT && cycle > IDLE_LIMIT) begin
      $error("watchdog: no result or unload for %0d cycles", IDLE_LIMIT);
      $fatal(1, "watchdog");
    end
  end

endmodule

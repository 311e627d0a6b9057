// =============================================================================
// tb_lsh_bf.sv : first-pass engine unit testbench
// =============================================================================

module tb_lsh_bf;

  import lsh_pkg::*;

  localparam int RowHexW = SENSE_ROW_W;
  localparam int ReadyWaitCycles = 2000;
  localparam int StallCycles = 200000;

  // ===========================================================================
  // Clock, reset and the engine
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge of the reset at time 0 clears the flops before the first
  // clock edge, whatever value they start from.
  initial rst_n = 1'b0;

  always #5 clk = !clk;

  logic                          regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                   regs_all_tbl_wr;
  logic                          regs_all_enable;
  logic                          bf_regs_fp_unusable;
  logic                          sched_bf_dispatch_valid;
  logic                          bf_sched_dispatch_ready;
  lsh_job_ctx_t                  sched_bf_dispatch;
  logic                          sched_bf_dispatch_stop;
  logic                          bf_sched_start_valid;
  logic                          bf_sched_end_valid;
  logic            [CYCLE_W-1:0] bf_sched_end_cycles;
  lsh_jid_t                      bf_sched_end_jid;
  logic                          retry_engine_stop_valid;
  lsh_jid_t                      retry_engine_stop_jid;
  logic                          bf_cwbuf_req_valid;
  logic                          cwbuf_bf_req_ready;
  lsh_buf_req_t                  bf_cwbuf_req;
  logic                          cwbuf_bf_rsp_valid;
  lsh_buf_hard_rsp_t             cwbuf_bf_rsp;
  logic                          bf_retry_result_valid;
  logic                          retry_bf_result_ready;
  lsh_dec_result_t               bf_retry_result;
  logic                          bf_output_unload_valid;
  logic                          output_bf_unload_ready;
  logic            [ DATA_W-1:0] bf_output_unload_data;
  logic                          bf_output_unload_last;
  lsh_unload_hdr_t               bf_output_unload_hdr;
  logic                          bf_output_unload_discard;
  logic                          bf_regs_event_valid;
  lsh_event_t                    bf_regs_event;

  lsh_bf u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_all_tbl_wr_valid   (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr         (regs_all_tbl_wr),
      .regs_all_enable         (regs_all_enable),
      .bf_regs_fp_unusable     (bf_regs_fp_unusable),
      .sched_bf_dispatch_valid (sched_bf_dispatch_valid),
      .bf_sched_dispatch_ready (bf_sched_dispatch_ready),
      .sched_bf_dispatch       (sched_bf_dispatch),
      .sched_bf_dispatch_stop  (sched_bf_dispatch_stop),
      .bf_sched_start_valid    (bf_sched_start_valid),
      .bf_sched_end_valid      (bf_sched_end_valid),
      .bf_sched_end_cycles     (bf_sched_end_cycles),
      .bf_sched_end_jid        (bf_sched_end_jid),
      .retry_engine_stop_valid (retry_engine_stop_valid),
      .retry_engine_stop_jid   (retry_engine_stop_jid),
      .bf_cwbuf_req_valid      (bf_cwbuf_req_valid),
      .cwbuf_bf_req_ready      (cwbuf_bf_req_ready),
      .bf_cwbuf_req            (bf_cwbuf_req),
      .cwbuf_bf_rsp_valid      (cwbuf_bf_rsp_valid),
      .cwbuf_bf_rsp            (cwbuf_bf_rsp),
      .bf_retry_result_valid   (bf_retry_result_valid),
      .retry_bf_result_ready   (retry_bf_result_ready),
      .bf_retry_result         (bf_retry_result),
      .bf_output_unload_valid  (bf_output_unload_valid),
      .output_bf_unload_ready  (output_bf_unload_ready),
      .bf_output_unload_data   (bf_output_unload_data),
      .bf_output_unload_last   (bf_output_unload_last),
      .bf_output_unload_hdr    (bf_output_unload_hdr),
      .bf_output_unload_discard(bf_output_unload_discard),
      .bf_regs_event_valid     (bf_regs_event_valid),
      .bf_regs_event           (bf_regs_event)
  );

  // ===========================================================================
  // Program
  // ===========================================================================

  typedef enum int {
    CMD_WRITE,
    CMD_ENABLE,
    CMD_UNUSABLE,
    CMD_JOB,
    CMD_END
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e   kind;
    lsh_tbl_wr_t write;
    int          value;
  } cmd_t;

  typedef struct {
    int                slot;
    int                epoch;
    int                queue;
    int                profile;
    int                bank;
    logic [ADDR_W-1:0] dest;
    int                stop_delay;
    int                converged;
    int                iterations;
    int                parity_error;
    int                aborted;
    int                fault;
  } job_t;

  typedef struct {
    int unit;
    int slot;
    int code;
  } event_t;

  cmd_t                      commands         [$];
  job_t                      jobs             [$];
  logic        [RowHexW-1:0] row_mem          [$];
  bit                        row_parity       [$];
  logic        [ DATA_W-1:0] data_mem         [$];
  int                        data_first       [$];
  event_t                    events_expected  [$];
  int                        cap_table        [2] [NUM_PROFILES];

  string                     vector_dir;
  int unsigned               seed;
  int                        gap_max;
  int                        rsp_latency_max;
  int                        req_ready_pct;
  int                        result_ready_pct;
  int                        unload_ready_pct;
  string                     upset_target;
  int                        errors = 0;
  longint                    cycle = 0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $fatal(1, "first-pass engine test failed");
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // The buffer's first-pass lane returns the hard read, 1 for a bin that is
  // not zero
  function automatic logic [Z-1:0] hard_read(logic [RowHexW-1:0] row);
    logic [Z-1:0] hard;
    for (int z = 0; z < Z; z++) begin
      hard[z] = (row[z*BIN_W+:BIN_W] != '0);
    end
    return hard;
  endfunction

  // reads program.txt into the command, job and event lists
  task automatic read_program();
    int    handle;
    string line;
    string word;
    int    fields;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;
    logic [63:0] hex;
    logic [RowHexW-1:0] row;
    logic [DATA_W-1:0] beat;
    job_t  job;
    cmd_t  cmd;
    event_t ev;
    handle = $fopen({vector_dir, "/program.txt"}, "r");
    if (handle == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s/program.txt", vector_dir);
    end
    for (int t = 0; t < 2; t++) begin
      for (int p = 0; p < NUM_PROFILES; p++) cap_table[t][p] = 1;
    end
    while (!$feof(
        handle
    )) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%s", word);
      if (fields < 1) continue;
      if (word == "W") begin
        fields = $sscanf(line, "W %d %d %d %h", a, b, c, hex);
        cmd.kind = CMD_WRITE;
        cmd.write.table_id = lsh_table_e'(a);
        cmd.write.bank = b[0];
        cmd.write.index = 10'(c);
        cmd.write.data = hex[31:0];
        commands.push_back(cmd);
      end else if (word == "ENABLE") begin
        fields = $sscanf(line, "ENABLE %d", a);
        cmd.kind = CMD_ENABLE;
        cmd.value = a;
        commands.push_back(cmd);
      end else if (word == "UNUSABLE") begin
        fields = $sscanf(line, "UNUSABLE %d", a);
        cmd.kind = CMD_UNUSABLE;
        cmd.value = a;
        commands.push_back(cmd);
      end else if (word == "JOB") begin
        fields = $sscanf(line, "JOB %d %d %d %d %d %h", a, b, c, d, e, hex);
        job = '{
            slot: a,
            epoch: b,
            queue: c,
            profile: d,
            bank: e,
            dest: hex[ADDR_W-1:0],
            stop_delay: -1,
            converged: 0,
            iterations: 0,
            parity_error: 0,
            aborted: 0,
            fault: 0
        };
        jobs.push_back(job);
        data_first.push_back(data_mem.size());
        cmd.kind  = CMD_JOB;
        cmd.value = jobs.size() - 1;
        commands.push_back(cmd);
      end else if (word == "ROW") begin
        fields = $sscanf(line, "ROW %h", row);
        row_mem.push_back(row);
        row_parity.push_back(1'b0);
      end else if (word == "PARITY") begin
        fields = $sscanf(line, "PARITY %d", a);
        if (a < 0 || a >= BASE_COLS) begin
          $display("TEST FAILED");
          $fatal(1, "parity row %0d out of range", a);
        end
        row_parity[(jobs.size()-1)*BASE_COLS+a] = 1'b1;
      end else if (word == "STOP") begin
        fields = $sscanf(line, "STOP %d", a);
        jobs[jobs.size()-1].stop_delay = a;
      end else if (word == "EXPECT") begin
        fields = $sscanf(line, "EXPECT %d %d %d %d %d", a, b, c, d, e);
        jobs[jobs.size()-1].converged = a;
        jobs[jobs.size()-1].iterations = b;
        jobs[jobs.size()-1].parity_error = c;
        jobs[jobs.size()-1].aborted = d;
        jobs[jobs.size()-1].fault = e;
      end else if (word == "DATA") begin
        fields = $sscanf(line, "DATA %h", beat);
        data_mem.push_back(beat);
      end else if (word == "EVENT") begin
        fields = $sscanf(line, "EVENT %d %d %d", a, b, c);
        ev = '{unit: a, slot: b, code: c};
        events_expected.push_back(ev);
      end else if (word == "END") begin
        cmd.kind = CMD_END;
        commands.push_back(cmd);
      end else begin
        $display("TEST FAILED");
        $fatal(1, "unknown program line: %s", line);
      end
    end
    $fclose(handle);
    if (row_mem.size() != jobs.size() * BASE_COLS) begin
      $display("TEST FAILED");
      $fatal(1, "%0d rows for %0d jobs", row_mem.size(), jobs.size());
    end
  endtask

  // ===========================================================================
  // Job bookkeeping
  // ===========================================================================

  int     dispatched = 0;
  int     results_seen = 0;
  int     ends_seen = 0;
  int     starts_seen = 0;
  int     decode_ends = 0;
  int     slot_job           [NUM_SLOTS];
  int     bank_job           [        2];
  int     tail_bank = 0;
  int     beats_seen         [        $];
  int     unloads_done       [        $];
  int     result_fault       [        $];
  int     result_converged   [        $];
  int     result_cycles      [        $];
  int     discards = 0;
  int     unload_job = -1;
  int     illegal_events = 0;
  longint progress_cycle = 0;

  // upset bookkeeping
  int     upset_job = -1;
  int     upset_slot = -1;
  bit     upset_done = 1'b0;

  function automatic int job_cap(int j);
    int cap;
    cap = cap_table[jobs[j].bank][jobs[j].profile];
    if (cap == 0) cap = 1;
    if (cap > MAX_ITER) cap = MAX_ITER;
    return cap;
  endfunction

  function automatic bit job_expects_data(int j);
    return jobs[j].converged != 0 && !(upset_target == "decode" && j == upset_job);
  endfunction

  // ===========================================================================
  // Program driver
  // ===========================================================================

  longint   stop_cycle[$];
  lsh_jid_t stop_jid  [$];

  function automatic bit unloads_pending();
    for (int j = 0; j < dispatched; j++) begin
      if (j < results_seen && result_converged[j] && !(upset_target == "decode" && j == upset_job)
          && unloads_done[j] == 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A converged result leaves before its unload, so the engine is empty only
  // once every such unload has ended as well.
  task automatic wait_engine_empty();
    while (results_seen < dispatched || ends_seen < dispatched || unloads_pending()) @(negedge clk);
  endtask

  // Inputs change at falling edges, so that the engine never samples them
  // in the middle of a change.
  task automatic run_program();
    int waited;
    int j;
    for (int n = 0; n < commands.size(); n++) begin
      case (commands[n].kind)
        CMD_WRITE: begin
          @(negedge clk);
          regs_all_tbl_wr_valid = 1'b1;
          regs_all_tbl_wr       = commands[n].write;
          if (commands[n].write.table_id == TBL_FP_PROFILE && commands[n].write.index[2:0] == 3'd0)
          begin
            cap_table[commands[n].write.bank][commands[n].write.index[5:3]] =
                int'(commands[n].write.data[5:0]);
          end
          @(negedge clk);
          regs_all_tbl_wr_valid = 1'b0;
        end
        CMD_ENABLE: begin
          wait_engine_empty();
          @(negedge clk);
          regs_all_enable = commands[n].value[0];
          @(negedge clk);
          if (commands[n].value != 0) begin
            @(negedge clk);
            waited = 0;
            while (!bf_sched_dispatch_ready && waited < ReadyWaitCycles) begin
              @(negedge clk);
              waited++;
            end
          end
        end
        CMD_UNUSABLE: begin
          if (bf_regs_fp_unusable !== commands[n].value[0]) begin
            fail($sformatf(
                 "FP_UNUSABLE is %0b, expected %0d", bf_regs_fp_unusable, commands[n].value));
          end
        end
        CMD_JOB: begin
          j = commands[n].value;
          repeat ($urandom_range(0, gap_max)) @(negedge clk);
          sched_bf_dispatch_valid      = 1'b1;
          sched_bf_dispatch            = '0;
          sched_bf_dispatch.first_pass = 1'b1;
          sched_bf_dispatch.jid.slot   = SLOT_W'(jobs[j].slot);
          sched_bf_dispatch.jid.epoch  = EPOCH_W'(jobs[j].epoch);
          sched_bf_dispatch.queue      = QUEUE_W'(jobs[j].queue);
          sched_bf_dispatch.profile    = PROFILE_W'(jobs[j].profile);
          sched_bf_dispatch.bank       = jobs[j].bank[0];
          sched_bf_dispatch.dest_addr  = jobs[j].dest;
          while (!bf_sched_dispatch_ready) @(negedge clk);
          slot_job[jobs[j].slot] = j;
          bank_job[tail_bank] = j;
          tail_bank = 1 - tail_bank;
          @(negedge clk);
          sched_bf_dispatch_valid = 1'b0;
          dispatched++;
          progress_cycle = cycle;
          if (jobs[j].stop_delay >= 0) begin
            stop_cycle.push_back(cycle + longint'(jobs[j].stop_delay));
            stop_jid.push_back(lsh_jid_t'({EPOCH_W'(jobs[j].epoch), SLOT_W'(jobs[j].slot)}));
          end
        end
        CMD_END: begin
          wait_engine_empty();
          repeat (200) @(negedge clk);
        end
        default: ;
      endcase
    end
  endtask

  // stop broadcasts, in the order of their cycles
  always @(posedge clk) begin
    retry_engine_stop_valid <= 1'b0;
    for (int n = 0; n < stop_cycle.size(); n++) begin
      if (stop_cycle[n] <= cycle) begin
        retry_engine_stop_valid <= 1'b1;
        retry_engine_stop_jid   <= stop_jid[n];
        stop_cycle.delete(n);
        stop_jid.delete(n);
        break;
      end
    end
  end

  // ===========================================================================
  // Codeword buffer lane
  // ===========================================================================

  int     read_job     [$];
  int     read_row     [$];
  longint read_due     [$];
  longint last_due = 0;

  always @(posedge clk) begin
    int     j;
    longint due;
    if (!rst_n) begin
      cwbuf_bf_req_ready <= 1'b0;
      cwbuf_bf_rsp_valid <= 1'b0;
    end else begin
      if (bf_cwbuf_req_valid && cwbuf_bf_req_ready) begin
        if (bf_cwbuf_req.write) fail("the engine wrote the codeword buffer");
        j = slot_job[bf_cwbuf_req.slot];
        if (j < 0) fail($sformatf("read of slot %0d with no job", bf_cwbuf_req.slot));
        due = cycle + longint'($urandom_range(1, rsp_latency_max));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        read_job.push_back(j);
        read_row.push_back(int'(bf_cwbuf_req.row));
        read_due.push_back(due);
      end
      cwbuf_bf_rsp_valid <= 1'b0;
      if (read_due.size() > 0 && read_due[0] <= cycle) begin
        j = read_job.pop_front();
        cwbuf_bf_rsp_valid <= 1'b1;
        cwbuf_bf_rsp.hard <= hard_read(row_mem[j*BASE_COLS+read_row[0]]);
        cwbuf_bf_rsp.parity_error <= row_parity[j*BASE_COLS+read_row[0]];
        void'(read_row.pop_front());
        void'(read_due.pop_front());
      end
      cwbuf_bf_req_ready <= ($urandom_range(0, 99) < req_ready_pct);
    end
  end

  // ===========================================================================
  // Result port
  // ===========================================================================

  always @(posedge clk) begin
    int j;
    if (!rst_n) begin
      retry_bf_result_ready <= 1'b0;
    end else begin
      if (bf_retry_result_valid && retry_bf_result_ready) begin
        progress_cycle = cycle;
        if (results_seen >= dispatched) begin
          fail("a result with no job in the engine");
        end else begin
          j = results_seen;
          if (bf_retry_result.jid !== lsh_jid_t'({EPOCH_W'(jobs[j].epoch), SLOT_W'(jobs[j].slot)}))
          begin
            fail($sformatf("job %0d: result of jid %0h", j, bf_retry_result.jid));
          end
          if (upset_target == "decode" && j == upset_job && bf_retry_result.fault) begin
            if (bf_retry_result.converged || bf_retry_result.aborted
                || bf_retry_result.parity_error) begin
              fail($sformatf("job %0d: fault result with other flags set", j));
            end
          end else if (bf_retry_result.converged !== jobs[j].converged[0]
              || bf_retry_result.parity_error !== jobs[j].parity_error[0]
              || bf_retry_result.aborted !== jobs[j].aborted[0]
              || bf_retry_result.fault !== jobs[j].fault[0]
              || (!jobs[j].aborted && !jobs[j].parity_error
                  && int'(bf_retry_result.iterations) != jobs[j].iterations)) begin
            fail($sformatf(
                 "job %0d: result c%0b i%0d p%0b a%0b f%0b, expected c%0d i%0d p%0d a%0d f%0d",
                 j,
                 bf_retry_result.converged,
                 bf_retry_result.iterations,
                 bf_retry_result.parity_error,
                 bf_retry_result.aborted,
                 bf_retry_result.fault,
                 jobs[j].converged,
                 jobs[j].iterations,
                 jobs[j].parity_error,
                 jobs[j].aborted,
                 jobs[j].fault
                 ));
          end
          if (bf_retry_result.stalled || bf_retry_result.unsat != '0
              || bf_retry_result.histogram != '0) begin
            fail($sformatf("job %0d: stalled, unsat or histogram set", j));
          end
          result_fault[j] = bf_retry_result.fault;
          result_converged[j] = bf_retry_result.converged;
          results_seen++;
        end
      end
      retry_bf_result_ready <= ($urandom_range(0, 99) < result_ready_pct);
    end
  end

  // ===========================================================================
  // Scheduler pulses
  // ===========================================================================

  always @(posedge clk) begin
    int j;
    int charge;
    if (rst_n) begin
      if (bf_sched_start_valid) starts_seen++;
      if (bf_sched_end_valid) begin
        if (ends_seen >= dispatched) begin
          fail("an end pulse with no job in the engine");
        end else begin
          j = ends_seen;
          charge = int'(fp_capped_decode(ITER_W'(job_cap(j))));
          result_cycles[j] = int'(bf_sched_end_cycles);
          if (bf_sched_end_jid !== lsh_jid_t'({EPOCH_W'(jobs[j].epoch), SLOT_W'(jobs[j].slot)}))
          begin
            fail($sformatf("job %0d: end names slot %0d epoch %0d", j, bf_sched_end_jid.slot,
                           bf_sched_end_jid.epoch));
          end
          if (int'(bf_sched_end_cycles) > charge) begin
            fail($sformatf(
                 "job %0d: %0d engine cycles over the charge of %0d", j, bf_sched_end_cycles, charge
                 ));
          end
          if (bf_sched_end_cycles != '0) begin
            decode_ends++;
            if (decode_ends > starts_seen) fail($sformatf("job %0d: end before its start", j));
          end
          ends_seen++;
        end
      end
    end
  end

  // ===========================================================================
  // Output port
  // ===========================================================================

  function automatic int job_of_jid(lsh_jid_t jid);
    for (int j = 0; j < dispatched; j++) begin
      if (lsh_jid_t'({EPOCH_W'(jobs[j].epoch), SLOT_W'(jobs[j].slot)}) == jid
          && unloads_done[j] == 0 && job_expects_data(
              j
          )) begin
        return j;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int j;
    int beat;
    if (!rst_n) begin
      output_bf_unload_ready <= 1'b0;
    end else begin
      if (bf_output_unload_discard) begin
        discards++;
        if (unload_job >= 0) beats_seen[unload_job] = 0;
      end
      if (bf_output_unload_valid && output_bf_unload_ready) begin
        progress_cycle = cycle;
        j = job_of_jid(bf_output_unload_hdr.jid);
        if (j < 0) begin
          fail($sformatf("unload beat of jid %0h, no job expects data", bf_output_unload_hdr.jid));
        end else begin
          unload_job = j;
          beat = beats_seen[j];
          if (bf_output_unload_hdr.dest_addr !== jobs[j].dest) begin
            fail($sformatf("job %0d: unload header address %0h", j, bf_output_unload_hdr.dest_addr
                 ));
          end
          if (bf_output_unload_data !== data_mem[data_first[j]+beat]) begin
            fail($sformatf("job %0d: unload beat %0d differs", j, beat));
          end
          if (bf_output_unload_last !== (beat == DATA_BEATS - 1)) begin
            fail($sformatf("job %0d: last is %0b on beat %0d", j, bf_output_unload_last, beat));
          end
          beats_seen[j] = beat + 1;
          if (beat == DATA_BEATS - 1) begin
            unloads_done[j] = 1;
            unload_job = -1;
          end
        end
      end
      output_bf_unload_ready <= ($urandom_range(0, 99) < unload_ready_pct);
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always @(posedge clk) begin
    event_t ev;
    if (rst_n && bf_regs_event_valid) begin
      if (bf_regs_event.code == EV_FSM_ILLEGAL) begin
        illegal_events++;
        if (upset_target == "" || !upset_done) begin
          fail("FSM_ILLEGAL event with no upset");
        end else if (bf_regs_event.unit != UNIT_FIRST
            || int'(bf_regs_event.slot) != upset_slot) begin
          fail($sformatf(
               "FSM_ILLEGAL event of unit %0d slot %0d, expected unit 9 slot %0d",
               bf_regs_event.unit,
               bf_regs_event.slot,
               upset_slot
               ));
        end
      end else if (events_expected.size() == 0) begin
        fail($sformatf("unexpected event code %0d slot %0d", bf_regs_event.code, bf_regs_event.slot
             ));
      end else begin
        ev = events_expected.pop_front();
        if (int'(bf_regs_event.unit) != ev.unit || int'(bf_regs_event.slot) != ev.slot
            || int'(bf_regs_event.code) != ev.code) begin
          fail($sformatf(
               "event %0d/%0d/%0d, expected %0d/%0d/%0d",
               bf_regs_event.unit,
               bf_regs_event.slot,
               bf_regs_event.code,
               ev.unit,
               ev.slot,
               ev.code
               ));
        end
      end
    end
  end

  // ===========================================================================
  // Iteration length
  // ===========================================================================

  // Cycles between the first columns of consecutive iterations of a decode
  longint iteration_start = -1;
  int     iteration_min = 0;
  int     iteration_max = 0;
  int     iteration_gaps = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.decode_start) iteration_start = -1;
      if (u_dut.decode_issue.valid && !u_dut.decode_issue.syndrome
          && u_dut.decode_issue.column == '0) begin
        if (iteration_start >= 0 && u_dut.decode_issue.iteration > 1) begin
          if (iteration_gaps == 0 || int'(cycle - iteration_start) < iteration_min) begin
            iteration_min = int'(cycle - iteration_start);
          end
          if (iteration_gaps == 0 || int'(cycle - iteration_start) > iteration_max) begin
            iteration_max = int'(cycle - iteration_start);
          end
          iteration_gaps++;
        end
        iteration_start = cycle;
      end
    end
  end

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // Each upset waits for traffic and for its FSM to hold a job in a busy
  // state, then deposits a second state bit at a falling edge.
  always @(negedge clk) begin
    if (rst_n && !upset_done && dispatched >= 3) begin
      if (upset_target == "decode" && u_dut.u_decode.state_q[lsh_bf_pkg::DEC_ITERATE]
          && u_dut.u_decode.iteration_q >= 1) begin
        upset_job = bank_job[u_dut.u_decode.bank_q];
        upset_slot = jobs[upset_job].slot;
        u_dut.u_decode.state_q = u_dut.u_decode.state_q | (1 << lsh_bf_pkg::DEC_GAP);
        upset_done = 1'b1;
      end else if (upset_target == "load" && u_dut.u_load.state_q[lsh_bf_pkg::LOAD_ISSUE]
          && u_dut.u_load.issue_row_q > 40) begin
        upset_job = bank_job[u_dut.u_load.bank_q];
        upset_slot = jobs[upset_job].slot;
        u_dut.u_load.state_q = u_dut.u_load.state_q | (1 << lsh_bf_pkg::LOAD_WAIT);
        upset_done = 1'b1;
      end else if (upset_target == "unload" && u_dut.u_unload.state_q[lsh_bf_pkg::UNLOAD_READ]
          && u_dut.u_unload.read_column_q > 20) begin
        upset_job = bank_job[u_dut.u_unload.bank_q];
        upset_slot = jobs[upset_job].slot;
        u_dut.u_unload.state_q = u_dut.u_unload.state_q | (1 << lsh_bf_pkg::UNLOAD_FLUSH);
        upset_done = 1'b1;
      end
    end
    if (rst_n && !upset_done && upset_target == "walk"
        && u_dut.u_walk.state_q[lsh_bf_pkg::WALK_READ] && u_dut.u_walk.pair_q > 100) begin
      upset_slot = 0;
      u_dut.u_walk.state_q = u_dut.u_walk.state_q | (1 << lsh_bf_pkg::WALK_FINISH);
      upset_done = 1'b1;
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && cycle - progress_cycle > StallCycles) begin
      $display("TEST FAILED");
      $fatal(1, "no progress for %0d cycles", StallCycles);
    end
  end

  task automatic final_checks();
    int expected_events;
    if (results_seen != dispatched)
      fail($sformatf("%0d results for %0d jobs", results_seen, dispatched));
    if (ends_seen != dispatched)
      fail($sformatf("%0d end pulses for %0d jobs", ends_seen, dispatched));
    for (int j = 0; j < dispatched; j++) begin
      if (job_expects_data(j) && unloads_done[j] != 1) begin
        fail($sformatf("job %0d: %0d unload beats", j, beats_seen[j]));
      end
      if (!job_expects_data(j) && beats_seen[j] != 0) begin
        fail($sformatf("job %0d: unload beats for a job without data", j));
      end
    end
    if (events_expected.size() != 0) begin
      fail($sformatf("%0d expected events missing", events_expected.size()));
    end
    if (bf_cwbuf_req_valid || bf_output_unload_valid || bf_retry_result_valid
        || read_due.size() != 0) begin
      fail("traffic left over at the end");
    end
    expected_events = (upset_target == "") ? 0 : 1;
    if (illegal_events != expected_events) begin
      fail($sformatf("%0d FSM_ILLEGAL events, expected %0d", illegal_events, expected_events));
    end
    if (upset_target != "") begin
      if (!upset_done) fail($sformatf("the %s upset found no busy state", upset_target));
      if (upset_target == "decode" && upset_job >= 0 && !result_fault[upset_job]) begin
        fail($sformatf("job %0d: no fault result after the decode upset", upset_job));
      end
      if (upset_target == "unload" && discards != 1) begin
        fail($sformatf("%0d discard pulses after the unload upset", discards));
      end
    end
    if (upset_target != "unload" && discards != 0) begin
      fail($sformatf("%0d discard pulses without an unload upset", discards));
    end
  endtask

  // Decodes that reach their cap run whole iterations, so the difference of
  // their engine cycles over the difference of their caps is the length of
  // one iteration.
  task automatic check_capped_slope();
    int first = -1;
    int slope;
    int pairs = 0;
    for (int j = 0; j < dispatched; j++) begin
      if (jobs[j].converged || jobs[j].aborted || jobs[j].parity_error || result_fault[j]
          || result_cycles[j] == 0 || jobs[j].iterations != job_cap(
              j
          )) begin
        continue;
      end
      if (first < 0) begin
        first = j;
      end else if (jobs[j].iterations != jobs[first].iterations) begin
        slope = (result_cycles[j] - result_cycles[first]) / (jobs[j].iterations
            - jobs[first].iterations);
        pairs++;
        if (slope != BASE_COLS || (result_cycles[j] - result_cycles[first]) % (jobs[j].iterations
            - jobs[first].iterations) != 0) begin
          fail($sformatf("jobs %0d and %0d: %0d engine cycles per iteration", first, j, slope));
        end
      end else if (result_cycles[j] != result_cycles[first]) begin
        fail($sformatf(
             "jobs %0d and %0d: same cap, %0d and %0d engine cycles",
             first,
             j,
             result_cycles[first],
             result_cycles[j]
             ));
      end
    end
    if (pairs > 0) begin
      $display("cycles per iteration from the end cycles of capped decodes: %0d over %0d pairs",
               slope, pairs);
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("rsp_latency=%d", rsp_latency_max)) rsp_latency_max = 4;
    if (!$value$plusargs("req_ready=%d", req_ready_pct)) req_ready_pct = 80;
    if (!$value$plusargs("result_ready=%d", result_ready_pct)) result_ready_pct = 70;
    if (!$value$plusargs("unload_ready=%d", unload_ready_pct)) unload_ready_pct = 70;
    if (!$value$plusargs("upset=%s", upset_target)) upset_target = "";
    if (rsp_latency_max < 1) rsp_latency_max = 1;
    process::self().srandom(seed);

    regs_all_tbl_wr_valid   = 1'b0;
    regs_all_tbl_wr         = '0;
    regs_all_enable         = 1'b0;
    sched_bf_dispatch_valid = 1'b0;
    sched_bf_dispatch       = '0;
    sched_bf_dispatch_stop  = 1'b0;
    retry_engine_stop_valid = 1'b0;
    retry_engine_stop_jid   = '0;
    for (int s = 0; s < NUM_SLOTS; s++) slot_job[s] = -1;

    read_program();
    for (int j = 0; j < jobs.size(); j++) begin
      beats_seen.push_back(0);
      unloads_done.push_back(0);
      result_fault.push_back(0);
      result_converged.push_back(0);
      result_cycles.push_back(0);
    end
    $display("vectors %s: %0d jobs, %0d commands, seed %0d, upset '%s'", vector_dir, jobs.size(),
             commands.size(), seed, upset_target);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // FP_UNUSABLE reads 0 from reset until a walk finds a table it cannot use
    if (bf_regs_fp_unusable !== 1'b0) fail("FP_UNUSABLE is not 0 after reset");

    run_program();
    final_checks();

    if (iteration_gaps > 0) begin
      $display("cycles per iteration: %0d to %0d over %0d iteration starts", iteration_min,
               iteration_max, iteration_gaps);
      if (iteration_min != BASE_COLS || iteration_max != BASE_COLS) begin
        fail("an iteration did not take 148 cycles");
      end
    end
    check_capped_slope();
    for (int j = 0; j < dispatched; j++) begin
      if (result_cycles[j] != 0) begin
        $display("job %0d: %0d engine cycles, %0d iterations, charge %0d", j, result_cycles[j],
                 jobs[j].iterations, fp_capped_decode(ITER_W'(job_cap(j))));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

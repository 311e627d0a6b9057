// =============================================================================
// lsh_toprbev.sv : timed rebuild stops, faults, grant order and latency
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only some fields of the monitored buses are used
/* verilator lint_off UNUSEDSIGNAL */
module lsh_toprbev
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic       [SENSE_TID_W-1:0] m_axis_rcmd_tid,
    input logic                         m_axis_rcmd_tvalid,
    input logic                         m_axis_rcmd_tready,
    input logic       [           39:0] m_axi_awaddr,
    input logic       [            7:0] m_axi_awlen,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic       [          255:0] m_axi_wdata,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic                         output_retry_verdict_valid,
    input lsh_verdict_t                 output_retry_verdict
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int EV_ABORT_XOR = 1;
  localparam int EV_ABORT_FINAL = 2;
  localparam int EV_WDOG_XOR = 3;
  localparam int EV_WDOG_FINAL = 4;
  localparam int EV_FLIP = 5;
  localparam int EV_FLIP_FINAL = 6;
  localparam int EV_UPSET_OWNER = 7;
  localparam int EV_UPSET_OWNER_FINAL = 8;
  localparam int EV_UPSET_RETRY = 9;
  localparam int EV_UPSET_PASS = 10;
  localparam int EV_UPSET_RETRY_FINAL = 11;

  localparam int MAX_EVENTS = 64;
  localparam int MAX_GROUPS = 16;
  localparam int MAX_GROUP_JOBS = 16;
  localparam longint EVENT_TIMEOUT = 64'd400_000;
  localparam int END_MARK_JOB = MAX_JOBS - 2;
  localparam logic [15:0] REG_QUEUE_ABORT = 16'h0024;
  localparam real CLOCK_PERIOD_NS = 2.353;

  // accumulator tiles: 132 rows of 288 bits on 2 x 5 register files of 128 x 64
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ROWS = 2;
  localparam int TILE_COLS = 5;

  localparam logic [5:0] PASS_XOR = 6'b000010;
  localparam logic [5:0] PASS_ILLEGAL = 6'b000110;

  function automatic void fail(string message);
    errors++;
    $error("rebuild events: %s", message);
  endfunction

  function automatic int slot_job(int slot);
    return tb_lsh_top.u_nand.slot_owner[slot];
  endfunction

  function automatic int job_slot(int job);
    return tb_lsh_top.u_nand.job_slot[job];
  endfunction

  // ===========================================================================
  // Vector files
  // ===========================================================================

  int num_events;
  int event_kind[MAX_EVENTS];
  int event_job[MAX_EVENTS];
  int event_count[MAX_EVENTS];
  int event_row[MAX_EVENTS];
  int event_bit_a[MAX_EVENTS];
  int event_bit_b[MAX_EVENTS];

  int num_checks;
  int check_job[$];
  int check_fields[$];

  int num_groups;
  int group_size[MAX_GROUPS];
  int group_jobs[MAX_GROUPS][MAX_GROUP_JOBS];

  int latency_jobs[$];

  function automatic void load_files(string dir);
    int file;
    int values[9];
    int count;
    file = $fopen({dir, "/rb_events.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/rb_events.txt", dir);
    num_events = 0;
    forever begin
      count = $fscanf(file, "%d %d %d %d %d %d", values[0], values[1], values[2], values[3],
                      values[4], values[5]);
      if (count != 6) $fatal(1, "bad line in %s/rb_events.txt", dir);
      if (values[0] < 0) break;
      if (num_events == MAX_EVENTS) $fatal(1, "too many rebuild events");
      event_kind[num_events] = values[0];
      event_job[num_events] = values[1];
      event_count[num_events] = values[2];
      event_row[num_events] = values[3];
      event_bit_a[num_events] = values[4];
      event_bit_b[num_events] = values[5];
      num_events++;
    end
    $fclose(file);

    file = $fopen({dir, "/rb_checks.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/rb_checks.txt", dir);
    forever begin
      count = $fscanf(file, "%d %d %d %d %d %d %d %d %d", values[0], values[1], values[2],
                      values[3], values[4], values[5], values[6], values[7], values[8]);
      if (count != 9) $fatal(1, "bad line in %s/rb_checks.txt", dir);
      if (values[0] < 0) break;
      check_job.push_back(values[0]);
      for (int f = 1; f < 9; f++) check_fields.push_back(values[f]);
    end
    num_checks = check_job.size();
    $fclose(file);

    file = $fopen({dir, "/rb_grants.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/rb_grants.txt", dir);
    num_groups = 0;
    forever begin
      if ($fscanf(file, "%d", count) != 1) $fatal(1, "bad line in %s/rb_grants.txt", dir);
      if (count == 0) break;
      if (num_groups == MAX_GROUPS || count > MAX_GROUP_JOBS)
        $fatal(1, "too many grant groups or jobs in %s/rb_grants.txt", dir);
      group_size[num_groups] = count;
      for (int k = 0; k < count; k++) void'($fscanf(file, "%d", group_jobs[num_groups][k]));
      num_groups++;
    end
    $fclose(file);

    file = $fopen({dir, "/rb_latency.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/rb_latency.txt", dir);
    forever begin
      if ($fscanf(file, "%d", count) != 1) $fatal(1, "bad line in %s/rb_latency.txt", dir);
      if (count < 0) break;
      latency_jobs.push_back(count);
    end
    $fclose(file);
  endfunction

  // ===========================================================================
  // Rebuild progress seen inside the block
  // ===========================================================================

  // XOR passes entered and member verdicts of OK, per job, over every pass
  int xor_passes[MAX_JOBS];
  int member_oks[MAX_JOBS];
  longint xor_cycle[MAX_JOBS];
  logic [5:0] pass_state_before;

  initial begin
    for (int j = 0; j < MAX_JOBS; j++) begin
      xor_passes[j] = 0;
      member_oks[j] = 0;
      xor_cycle[j]  = -1;
    end
  end

  always @(posedge clk) begin
    int job;
    if (!rst_n) pass_state_before = '0;
    else begin
      if (u_output.u_rebuild.state_q == PASS_XOR && pass_state_before != PASS_XOR) begin
        job = slot_job(int'(u_output.u_rebuild.pass_jid_q.slot));
        if (job >= 0) begin
          xor_passes[job]++;
          xor_cycle[job] = cycle;
        end
      end
      pass_state_before = u_output.u_rebuild.state_q;
      if (output_retry_verdict_valid && output_retry_verdict.verdict == VERDICT_OK &&
          !output_retry_verdict.begun) begin
        job = slot_job(int'(output_retry_verdict.jid.slot));
        if (job >= 0) member_oks[job]++;
      end
    end
  end

  // first data burst of each job
  bit final_begun[MAX_JOBS];

  initial for (int j = 0; j < MAX_JOBS; j++) final_begun[j] = 1'b0;

  always @(posedge clk) begin
    longint unsigned address;
    longint unsigned dest;
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      address = longint'(m_axi_awaddr);
      if (address >= DATA_BASE) begin
        for (int j = 0; j < num_jobs; j++) begin
          dest = desc_dest(j);
          if (address >= dest && address < dest + RESULT_BYTES) final_begun[j] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Deposits, at a falling edge
  // ===========================================================================

  int request;
  int request_row;
  int request_bit;

  initial request = 0;

  // one accumulator bit, row and bit given
  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_flip_row
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_flip_col
      always @(negedge clk) begin
        if (request == EV_FLIP && request_row / TILE_DEPTH == r && request_bit / TILE_WIDTH == c)
        begin
          u_output.u_rebuild.u_accum_ram.g_tiles.g_row[r].g_col[c].g_macro.u_macro.mem_q[
              request_row % TILE_DEPTH][request_bit % TILE_WIDTH] ^= 1'b1;
          request = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    case (request)
      EV_UPSET_OWNER: begin
        u_output.u_rebuild.owner_a_q.owner_slot[0] = !u_output.u_rebuild.owner_a_q.owner_slot[0];
        request = 0;
      end
      EV_UPSET_PASS: begin
        if (u_output.u_rebuild.state_q == PASS_XOR) begin
          // bit by bit, because the state is of the unit's own enum type
          for (int b = 0; b < 6; b++) u_output.u_rebuild.state_q[b] = PASS_ILLEGAL[b];
          request = 0;
        end
      end
      default: ;
    endcase
  end

  // Retry sequencer: the slot's rebuild state while it waits for a member
  // verdict, and the slot's deadline, moved to a few cycles ahead so that the
  // rebuild watchdog expires at a chosen point
  localparam logic [5:0] RBS_MEMBER = 6'b010000;
  localparam logic [5:0] RBS_FINAL = 6'b100000;
  localparam logic [5:0] RBS_ILLEGAL = 6'b110000;
  localparam int EXPIRY_CYCLES = 4;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_retry_slot
    always @(negedge clk) begin
      if (request_bit == s && (request == EV_UPSET_RETRY &&
          6'(u_retry.slot_q[s].rb_state) == RBS_MEMBER || request == EV_UPSET_RETRY_FINAL &&
          6'(u_retry.slot_q[s].rb_state) == RBS_FINAL)) begin
        for (int b = 0; b < 6; b++) u_retry.slot_q[s].rb_state[b] = RBS_ILLEGAL[b];
        request = 0;
      end
      if (request == EV_WDOG_XOR && request_bit == s) begin
        if (!u_retry.slot_q[s].armed) fail($sformatf("slot %0d has no watchdog armed", s));
        u_retry.slot_q[s].deadline = u_retry.now_q + EXPIRY_CYCLES;
        request = 0;
      end
    end
  end

  task automatic deposit(int kind, int row, int bit_index);
    longint deadline;
    request_row = row;
    request_bit = bit_index;
    request = kind;
    deadline = cycle + EVENT_TIMEOUT;
    while (request != 0 && cycle < deadline) @(posedge clk);
    if (request != 0) begin
      fail($sformatf("deposit %0d found no state to change", kind));
      request = 0;
    end
  endtask

  // ===========================================================================
  // Event sequence
  // ===========================================================================

  int events_done;
  longint event_cycle[MAX_EVENTS];

  task automatic run_event(int k);
    int job;
    int kind;
    longint deadline;
    job = event_job[k];
    kind = event_kind[k];
    deadline = cycle + EVENT_TIMEOUT;

    // trigger
    case (kind)
      EV_ABORT_XOR, EV_WDOG_XOR, EV_UPSET_OWNER, EV_UPSET_RETRY, EV_UPSET_PASS:
      while (xor_passes[job] <= event_count[k] && cycle < deadline) @(negedge clk);
      EV_FLIP: while (member_oks[job] <= event_count[k] && cycle < deadline) @(negedge clk);
      default: while (!final_begun[job] && cycle < deadline) @(negedge clk);
    endcase
    if (cycle >= deadline) begin
      fail($sformatf("event %0d (kind %0d) of job %0d never reached its point", k, kind, job));
      return;
    end
    event_cycle[k] = cycle;

    // action
    case (kind)
      EV_ABORT_XOR, EV_ABORT_FINAL: begin
        tb_lsh_top.host_write(REG_QUEUE_ABORT, 32'd1 << desc_queue_of(job), 0);
        if (kind == EV_ABORT_XOR && u_output.u_rebuild.state_q != PASS_XOR)
          fail($sformatf("abort of job %0d written after its XOR pass ended", job));
      end
      EV_FLIP, EV_FLIP_FINAL: begin
        deposit(EV_FLIP, event_row[k], event_bit_a[k]);
        if (event_bit_b[k] >= 0) deposit(EV_FLIP, event_row[k], event_bit_b[k]);
      end
      EV_UPSET_OWNER, EV_UPSET_OWNER_FINAL: deposit(EV_UPSET_OWNER, 0, 0);
      EV_UPSET_PASS: deposit(EV_UPSET_PASS, 0, 0);
      EV_UPSET_RETRY, EV_UPSET_RETRY_FINAL: deposit(kind, 0, job_slot(job));
      EV_WDOG_XOR, EV_WDOG_FINAL: deposit(EV_WDOG_XOR, 0, job_slot(job));
      default: fail($sformatf("unknown event kind %0d", kind));
    endcase
    $display("%0d: rebuild event %0d (kind %0d) on job %0d, %0d XOR passes, %0d member OKs", cycle,
             k, kind, job, xor_passes[job], member_oks[job]);
    events_done++;
  endtask

  string vectors;

  initial begin
    events_done = 0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    load_files(vectors);

    // the module checks the records of its listed jobs itself
    while (desc_tail == 0 || !rst_n) @(posedge clk);
    // The listed jobs end after their final write has begun, so their data
    // bursts are expected although their status writes no data.
    foreach (check_job[n]) begin
      job_flags[check_job[n]][FLAG_EXPECTED] = 1'b0;
      job_flags[check_job[n]][FLAG_DATA] = 1'b1;
    end
    for (int k = 0; k < num_events; k++) run_event(k);
  end

  // ===========================================================================
  // Grant order
  // ===========================================================================

  longint grant_cycle[MAX_JOBS];
  longint record_cycle[MAX_JOBS];
  longint nand_cycles[MAX_JOBS];
  longint nand_open[MAX_JOBS];

  initial begin
    for (int j = 0; j < MAX_JOBS; j++) begin
      grant_cycle[j]  = -1;
      record_cycle[j] = -1;
      nand_cycles[j]  = 0;
      nand_open[j]    = -1;
    end
  end

  // The accumulator goes by round robin over queues, starting after the
  // queue granted last, and within a queue to the waiting slot that follows
  // the slot last granted for it. A grant shows as the job's first member read.
  int last_queue;
  int last_slot[NUM_QUEUES];
  bit granted[MAX_JOBS];
  int group_index;
  bit group_open;
  bit group_taken[MAX_GROUP_JOBS];
  int group_granted;
  int grants_checked;
  int worst_wait;
  logic [SENSE_TID_W-1:0] commands[$];

  initial begin
    last_queue = -1;
    for (int q = 0; q < NUM_QUEUES; q++) last_slot[q] = -1;
    for (int j = 0; j < MAX_JOBS; j++) granted[j] = 1'b0;
    group_index = 0;
    group_open = 1'b0;
    grants_checked = 0;
    worst_wait = 0;
  end

  function automatic int expected_grant();
    int queue;
    int best;
    int best_distance;
    int distance;
    int job;
    int candidates;
    if (last_queue < 0) return -2;
    for (int step = 1; step <= NUM_QUEUES; step++) begin
      queue = (last_queue + step) % NUM_QUEUES;
      best = -1;
      best_distance = NUM_SLOTS + 1;
      candidates = 0;
      for (int k = 1; k < group_size[group_index]; k++) begin
        job = group_jobs[group_index][k];
        if (group_taken[k] || desc_queue_of(job) != queue) continue;
        candidates++;
        distance = last_slot[queue] < 0 ? 0 :
            (job_slot(job) - last_slot[queue] - 1 + NUM_SLOTS) % NUM_SLOTS;
        if (distance < best_distance) begin
          best_distance = distance;
          best = k;
        end
      end
      if (candidates > 1 && last_slot[queue] < 0) return -3;
      if (best >= 0) return best;
    end
    return -1;
  endfunction

  function automatic void grant_seen(int job);
    int queue;
    int position;
    int expected;
    int own_before;
    int other_before[NUM_QUEUES];
    int rebuilds;
    queue = desc_queue_of(job);

    // a group opens at its owner's grant, and its waiters are checked in turn
    if (!group_open && group_index < num_groups && job == group_jobs[group_index][0]) begin
      group_open = 1'b1;
      group_granted = 0;
      for (int k = 0; k < MAX_GROUP_JOBS; k++) group_taken[k] = 1'b0;
    end else if (group_open) begin
      position = -1;
      for (int k = 1; k < group_size[group_index]; k++)
      if (group_jobs[group_index][k] == job) position = k;
      expected = expected_grant();
      if (position < 0)
        fail($sformatf("job %0d granted while waiters of group %0d remain", job, group_index));
      else if (expected == -2 || expected == -3)
        fail($sformatf("group %0d: the queue or slot granted last is not known", group_index));
      else if (expected != position)
        fail($sformatf(
             "group %0d: job %0d (queue %0d slot %0d) granted, round robin gives job %0d (queue %0d slot %0d)",
             group_index,
             job,
             queue,
             job_slot(job),
             group_jobs[group_index][expected],
             desc_queue_of(group_jobs[group_index][expected]),
             job_slot(group_jobs[group_index][expected])
             ));
      if (position >= 0) begin
        // at most one rebuild of each other queue for each waiter of its own queue granted before it
        own_before = 0;
        rebuilds = 0;
        for (int q = 0; q < NUM_QUEUES; q++) other_before[q] = 0;
        for (int k = 1; k < group_size[group_index]; k++) begin
          if (!group_taken[k]) continue;
          rebuilds++;
          if (desc_queue_of(group_jobs[group_index][k]) == queue) own_before++;
          else other_before[desc_queue_of(group_jobs[group_index][k])]++;
        end
        for (int q = 0; q < NUM_QUEUES; q++)
        if (other_before[q] > own_before + 1)
          fail($sformatf(
               "job %0d of queue %0d waited behind %0d rebuilds of queue %0d with %0d of its own queue before it",
               job,
               queue,
               other_before[q],
               q,
               own_before
               ));
        if (rebuilds + 1 > worst_wait) worst_wait = rebuilds + 1;
        $display("%0d: group %0d grants job %0d (queue %0d slot %0d) after %0d rebuilds and the one in progress",
                 cycle, group_index, job, queue, job_slot(job), rebuilds);
        group_taken[position] = 1'b1;
        group_granted++;
        grants_checked++;
        if (group_granted == group_size[group_index] - 1) begin
          group_open = 1'b0;
          group_index++;
        end
      end
    end
    last_queue = queue;
    last_slot[queue] = job_slot(job);
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axis_rcmd_tvalid && m_axis_rcmd_tready) commands.push_back(m_axis_rcmd_tid);
  end

  // the NAND model has taken the command at the rising edge
  always @(negedge clk) begin
    int job;
    logic [SENSE_TID_W-1:0] tid;
    while (commands.size() > 0) begin
      tid = commands.pop_front();
      job = slot_job(int'(tid[TID_SLOT_W-1:0]));
      if (job < 0 || granted[job] || member_reads_seen[job] == 0) continue;
      granted[job] = 1'b1;
      grant_cycle[job] = cycle;
      grant_seen(job);
    end
  end

  // ===========================================================================
  // Member NAND time of the measured jobs
  // ===========================================================================

  always @(negedge clk) begin
    int job;
    foreach (latency_jobs[n]) begin
      job = latency_jobs[n];
      if (grant_cycle[job] < 0 || record_cycle[job] >= 0) continue;
      if (tb_lsh_top.u_nand.job_outstanding[job] > 0 && nand_open[job] < 0) nand_open[job] = cycle;
      if (tb_lsh_top.u_nand.job_outstanding[job] == 0 && nand_open[job] >= 0) begin
        nand_cycles[job] += cycle - nand_open[job];
        nand_open[job] = -1;
      end
    end
  end

  // ===========================================================================
  // Completion records, taken from the write channel
  // ===========================================================================

  longint unsigned aw_address[$];
  int aw_length[$];
  logic [255:0] w_beat[$];
  bit record_checked[MAX_JOBS];

  initial for (int j = 0; j < MAX_JOBS; j++) record_checked[j] = 1'b0;

  function automatic bit in_ring(longint unsigned address);
    return ring_size_log2 > 0 && address >= ring_base &&
        address < ring_base + (longint'(32) << ring_size_log2);
  endfunction

  function automatic void record_seen(logic [255:0] record);
    int job;
    int seen[8];
    int differs;
    job = int'(record[15:0]);
    if (job >= num_jobs) return;
    if (record_cycle[job] < 0) record_cycle[job] = cycle;
    foreach (check_job[n]) begin
      if (check_job[n] != job) continue;
      record_checked[job] = 1'b1;
      seen[0] = int'(record[27:24]);
      seen[1] = int'(record[37:32]);
      seen[2] = int'(record[43:40]);
      seen[3] = int'(record[48:44]);
      seen[4] = int'(record[53:49]);
      seen[5] = int'(record[60:56]);
      seen[6] = int'(record[69:61]);
      seen[7] = int'(record[70]);
      differs = 0;
      for (int f = 0; f < 8; f++) if (seen[f] != check_fields[8*n+f]) differs++;
      if (differs > 0)
        fail($sformatf(
             "job %0d record status %0d iters %0d stage %0d decodes %0d stalls %0d members %0d mdecodes %0d restarted %0d, model %0d %0d %0d %0d %0d %0d %0d %0d",
             job,
             seen[0],
             seen[1],
             seen[2],
             seen[3],
             seen[4],
             seen[5],
             seen[6],
             seen[7],
             check_fields[8*n],
             check_fields[8*n+1],
             check_fields[8*n+2],
             check_fields[8*n+3],
             check_fields[8*n+4],
             check_fields[8*n+5],
             check_fields[8*n+6],
             check_fields[8*n+7]
             ));
      else
        $display("%0d: job %0d ended %0d as the model gives, %0d members %0d member decodes", cycle,
                 job, seen[0], seen[5], seen[6]);
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned address;
    if (!rst_n) begin
      aw_address.delete();
      aw_length.delete();
      w_beat.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_address.push_back(longint'(m_axi_awaddr));
        aw_length.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) w_beat.push_back(m_axi_wdata);
      while (aw_address.size() > 0 && w_beat.size() >= aw_length[0]) begin
        address = aw_address.pop_front();
        if (in_ring(address) && aw_length[0] == 1) record_seen(w_beat[0]);
        repeat (aw_length.pop_front()) void'(w_beat.pop_front());
      end
    end
  end

  // ===========================================================================
  // End of the run, marked by a hold on a job index no test uses
  // ===========================================================================

  function automatic real microseconds(longint cycles);
    return real'(cycles) * CLOCK_PERIOD_NS / 1000.0;
  endfunction

  initial begin
    int job;
    int members;
    longint total;
    longint sum_total;
    longint sum_nand;
    int count;
    wait (job_hold[END_MARK_JOB]);
    $display("rebuild events: %0d of %0d done, %0d records checked here, %0d grants checked, worst wait %0d rebuilds",
             events_done, num_events, num_checks, grants_checked, worst_wait);
    if (events_done != num_events) fail($sformatf("%0d events not done", num_events - events_done));
    foreach (check_job[n])
    if (!record_checked[check_job[n]]) fail($sformatf("job %0d has no record", check_job[n]));
    if (group_index != num_groups)
      fail($sformatf("%0d of %0d grant groups checked", group_index, num_groups));

    // latency by member count, in the order the jobs were listed
    count = 0;
    sum_total = 0;
    sum_nand = 0;
    foreach (latency_jobs[n]) begin
      job = latency_jobs[n];
      members = job_members[job];
      if (grant_cycle[job] < 0 || record_cycle[job] < 0) begin
        fail($sformatf("job %0d has no grant or record for its latency", job));
        continue;
      end
      total = record_cycle[job] - grant_cycle[job];
      $display("RB_LATENCY job %0d members %0d: %0d cycles grant to record, %0d of them NAND, %0d without",
               job, members, total, nand_cycles[job], total - nand_cycles[job]);
      sum_total += total;
      sum_nand += nand_cycles[job];
      count++;
      if (n + 1 == latency_jobs.size() || job_members[latency_jobs[n+1]] != members) begin
        $display("RB_LATENCY_MEAN members %0d over %0d jobs: %0d cycles (%0.1f us) with NAND time, %0d cycles (%0.1f us) without",
                 members, count, sum_total / count, microseconds(sum_total / count),
                 (sum_total - sum_nand) / count, microseconds((sum_total - sum_nand) / count));
        count = 0;
        sum_total = 0;
        sum_nand = 0;
      end
    end
  end

endmodule

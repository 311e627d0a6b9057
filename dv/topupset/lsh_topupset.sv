// =============================================================================
// lsh_topupset.sv : control upsets under traffic, with their checks
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only some fields of the monitored buses are used
/* verilator lint_off UNUSEDSIGNAL */
module lsh_topupset
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   intake_regs_event_valid,
    input lsh_event_t             intake_regs_event,
    input logic                   sched_regs_event_valid,
    input lsh_event_t             sched_regs_event,
    input logic                   retry_regs_event_valid,
    input lsh_event_t             retry_regs_event,
    input logic                   assembler_regs_event_valid,
    input lsh_event_t             assembler_regs_event,
    input logic                   cwbuf_regs_event_valid,
    input lsh_event_t             cwbuf_regs_event,
    input logic                   engine_regs_event_valid    [NUM_ENGINES],
    input lsh_event_t             engine_regs_event          [NUM_ENGINES],
    input logic                   output_regs_event_valid,
    input lsh_event_t             output_regs_event,
    input logic                   engine_retry_result_valid  [NUM_ENGINES],
    input logic                   retry_engine_result_ready  [NUM_ENGINES],
    input lsh_dec_result_t        engine_retry_result        [NUM_ENGINES],
    input logic                   sched_engine_dispatch_valid[NUM_ENGINES],
    input logic                   engine_sched_dispatch_ready[NUM_ENGINES],
    input lsh_job_ctx_t           sched_engine_dispatch      [NUM_ENGINES],
    input logic                   retry_engine_stop_valid,
    input lsh_jid_t               retry_engine_stop_jid,
    input logic [           15:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [           31:0] s_axil_rdata,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [            2:0] s_axis_sense_tuser,
    input logic                   s_axis_sense_tlast,
    input logic                   s_axis_sense_tvalid,
    input logic                   s_axis_sense_tready,
    input logic [           63:0] m_axis_rcmd_tdata,
    input logic [SENSE_TID_W-1:0] m_axis_rcmd_tid,
    input logic                   m_axis_rcmd_tvalid,
    input logic                   m_axis_rcmd_tready,
    input logic [           39:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [          255:0] m_axi_wdata,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready
);

  // ===========================================================================
  // Targets and settings
  // ===========================================================================

  localparam int T_SLOT = 1;
  localparam int T_ISSUE = 2;
  localparam int T_ASSEMBLER = 3;
  localparam int T_PEEK = 4;
  localparam int T_ADMIT = 5;
  localparam int T_DECODE = 6;
  localparam int T_LOAD = 7;
  localparam int T_STAGE = 8;
  localparam int T_RECORDS = 9;
  localparam int T_WRITER = 10;
  localparam int T_QUEUE_PTR = 11;
  localparam int T_QFIFO_PTR = 12;

  // copies of a duplicated pointer set
  localparam int P_WR_A = 0;
  localparam int P_WR_B = 1;
  localparam int P_RD_A = 2;
  localparam int P_RD_B = 3;
  localparam int P_COUNT = 4;

  // sub of an upset aimed at a neighbor stage or checked against a neighbor packet
  localparam int SUB_NEIGHBOR = 1;

  // jobs in hand after an upset
  localparam int HAND_NONE = 0;
  localparam int HAND_JOB = 1;
  localparam int HAND_ALL = 2;
  localparam int HAND_ENGINE = 3;

  localparam int MAX_UPSETS = 256;
  localparam int EVENT_WINDOW = 64;
  localparam longint STATE_TIMEOUT = 64'd40_000;
  localparam int END_MARK_JOB = MAX_JOBS - 1;
  localparam longint REUSE_CYCLES = 64'd200;
  localparam logic [15:0] REG_ERRLOG = 16'h0060;
  localparam logic [15:0] REG_QUEUE_ENABLE = 16'h0020;
  localparam logic [15:0] REG_QUEUE_ABORT = 16'h0024;
  localparam logic [15:0] REG_ABORT_DONE = 16'h0028;
  localparam int ABORT_POLLS = 4000;
  localparam int ABORT_POLL_GAP = 16;
  localparam int CODE_CTRL_FAULT = 10;

  // ===========================================================================
  // Upset list
  // ===========================================================================

  int num_upsets;
  int upset_target[MAX_UPSETS];
  int upset_index[MAX_UPSETS];
  int upset_sub[MAX_UPSETS];
  int upset_state[MAX_UPSETS];
  int upset_gap[MAX_UPSETS];

  // request to the deposit blocks, 0 when idle
  int request_target;
  int request_index;
  int request_sub;
  int request_state;
  longint request_cycle;
  bit request_reuse;
  bit request_zero;

  // outcome of the last deposit
  int hit_slot;
  int hit_job;
  int hit_hand;
  int hit_unit;
  int hit_code;
  longint hit_cycle;

  int done_count;
  int fault_records;
  int relaxed_count;
  bit relaxed[MAX_JOBS];
  int hand_count[MAX_JOBS];
  bit engine_armed[NUM_ENGINES];
  int original_flags[MAX_JOBS];
  bit record_checked[MAX_JOBS];
  int results_seen[MAX_JOBS];
  int stalls_seen[MAX_JOBS];
  int decodes_at_hard_read[MAX_JOBS];

  function automatic void fail(string message);
    errors++;
    $error("upset: %s", message);
  endfunction

  function automatic void load_upsets(string path);
    int file;
    int count;
    int target;
    int index;
    int sub;
    int state;
    int gap;
    num_upsets = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(file, "%d %d %d %d %d", target, index, sub, state, gap);
      if (count != 5 || target < 0) break;
      if (num_upsets == MAX_UPSETS) $fatal(1, "too many upsets in %s", path);
      upset_target[num_upsets] = target;
      upset_index[num_upsets] = index;
      upset_sub[num_upsets] = sub;
      upset_state[num_upsets] = state;
      upset_gap[num_upsets] = gap;
      num_upsets++;
    end
    $fclose(file);
    if (num_upsets == 0) $fatal(1, "no upsets in %s", path);
  endfunction

  // jobs that the testbench aborts, with their queue, once they load
  bit abort_at_load[MAX_JOBS];
  int abort_engine[MAX_JOBS];
  int num_aborts;

  function automatic void load_aborts(string path);
    int file;
    int job;
    num_aborts = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fscanf(file, "%d", job) != 1) $fatal(1, "%s ends without -1", path);
      if (job < 0) break;
      if (job >= MAX_JOBS) $fatal(1, "job %0d out of range in %s", job, path);
      abort_at_load[job] = 1'b1;
      num_aborts++;
    end
    $fclose(file);
  endfunction

  // neighbor stages of each job's retry table, one bit a stage
  logic [15:0] neighbor_stages[MAX_JOBS];

  function automatic void load_neighbor_stages(string path);
    int file;
    int job;
    int mask;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fscanf(file, "%d %d", job, mask) != 2) $fatal(1, "%s ends without -1", path);
      if (job < 0) break;
      if (job >= MAX_JOBS) $fatal(1, "job %0d out of range in %s", job, path);
      neighbor_stages[job] = 16'(mask);
    end
    $fclose(file);
  endfunction

  // ===========================================================================
  // Jobs in hand
  // ===========================================================================

  function automatic int slot_job(int slot);
    int job;
    job = int'(u_retry.slot_q[slot].tag);
    if (job < num_jobs && job_sent[job] && !record_landed[job]) return job;
    return -1;
  endfunction

  // The testbench skips its exact record check for a relaxed job, and this
  // module then accepts either the model's record or CTRL_FAULT.
  function automatic void relax(int job);
    if (job < 0) return;
    hand_count[job]++;
    if (relaxed[job]) return;
    relaxed[job] = 1'b1;
    relaxed_count++;
    original_flags[job] = job_flags[job];
    job_flags[job][FLAG_EXPECTED] = 1'b0;
  endfunction

  function automatic void relax_in_flight();
    for (int j = 0; j < num_jobs; j++) if (job_sent[j] && !record_landed[j]) relax(j);
  endfunction

  // Stage F reads no neighbor, whatever stage the slot names beside it.
  function automatic bit in_neighbor_stage(int slot);
    int job;
    job = slot_job(slot);
    return job >= 0 && !lsh_retry_pkg::first_pass_of(u_retry.slot_q[slot]) &&
        neighbor_stages[job][u_retry.slot_q[slot].stage];
  endfunction

  // upsets that landed in a neighbor stage, by slot phase and in the stage issue
  int neighbor_phase_hits[lsh_retry_pkg::PHASE_W];
  int neighbor_issue_hits;

  // ===========================================================================
  // Sense beats at the port
  // ===========================================================================

  // strobe of the packet of each of the last three beats taken, newest first,
  // and whether the beat ended its packet
  logic [2:0] beat_strobe[3];
  bit beat_last[3];
  int beats_taken;
  logic [2:0] open_strobe;
  bit packet_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_taken = 0;
      packet_open = 1'b0;
    end else if (s_axis_sense_tvalid && s_axis_sense_tready) begin
      if (!packet_open) open_strobe = s_axis_sense_tuser;
      packet_open = !s_axis_sense_tlast;
      for (int n = 2; n > 0; n--) begin
        beat_strobe[n] = beat_strobe[n-1];
        beat_last[n]   = beat_last[n-1];
      end
      beat_strobe[0] = open_strobe;
      beat_last[0] = s_axis_sense_tlast;
      beats_taken++;
    end
  end

  // The assembler holds at most one beat taken from the port and not yet in
  // its packet state, and two while it holds tready low. In its body state the
  // last beat it took in did not end a packet, so the packet in hand is one of
  // those of the last beats taken that ended none.
  function automatic void check_neighbor_packet();
    int window;
    int candidates;
    int others;
    string strobes;
    window = s_axis_sense_tready ? 2 : 3;
    candidates = 0;
    others = 0;
    strobes = "";
    for (int n = 0; n < window && n < beats_taken; n++) begin
      if (beat_last[n]) continue;
      candidates++;
      strobes = {strobes, $sformatf(" %0d", beat_strobe[n])};
      if (int'(beat_strobe[n]) != lsh_tb_pkg::NEIGHBOR_STROBE) others++;
    end
    if (candidates == 0) fail($sformatf("assembler upset at cycle %0d with no packet open", cycle));
    else if (others != 0)
      fail($sformatf("assembler upset at cycle %0d in a packet of strobe%s, not a neighbor packet",
                     cycle, strobes));
    else $display("%0d: the packet in the assembler at its upset carried strobe %0d", cycle,
                  lsh_tb_pkg::NEIGHBOR_STROBE);
  endfunction

  // ===========================================================================
  // Deposits, at a falling edge while the state is held
  // ===========================================================================

  function automatic logic [7:0] illegal_of(logic [7:0] state, int width, bit zero);
    logic [7:0] rotated;
    if (zero) return '0;
    rotated = (state << 1) | (state >> (width - 1));
    return (state | rotated) & ((8'd1 << width) - 8'd1);
  endfunction

  function automatic void deposited(int unit, int code, int slot, int hand);
    hit_unit = unit;
    hit_code = code;
    hit_slot = slot;
    hit_hand = hand;
    hit_cycle = cycle;
    if (hand != HAND_JOB) hit_job = -1;
    request_target = 0;
  endfunction

  // retry slot phase
  always @(negedge clk) begin
    logic [lsh_retry_pkg::PHASE_W-1:0] wanted;
    logic [lsh_retry_pkg::PHASE_W-1:0] value;
    int job;
    bit neighbor;
    if (rst_n && request_target == T_SLOT) begin
      wanted = 1 << request_state;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        job = slot_job(s);
        neighbor = request_state != 0 && in_neighbor_stage(s);
        // A job already upset is taken only after a wait, or at once when the
        // upset follows another one without a gap.
        if (u_retry.slot_q[s].phase == wanted && (request_state == 0 || (job >= 0 &&
            (!relaxed[job] || request_reuse || cycle - request_cycle > REUSE_CYCLES))) &&
            (request_sub != SUB_NEIGHBOR || neighbor)) begin
          value = lsh_retry_pkg::PHASE_W'(illegal_of(8'(wanted), lsh_retry_pkg::PHASE_W, request_zero));
          u_retry.slot_q[s].phase = value;
          if (neighbor) begin
            neighbor_phase_hits[request_state]++;
            $display("%0d: slot %0d upset in stage %0d of job %0d, a neighbor stage", cycle, s,
                     u_retry.slot_q[s].stage, job);
          end
          if (request_state == 0) deposited(UNIT_RETRY, EV_FSM_ILLEGAL, s, HAND_NONE);
          else begin
            relax(job);
            hit_job = job;
            deposited(UNIT_RETRY, EV_FSM_ILLEGAL, s, HAND_JOB);
          end
          break;
        end
      end
    end
  end

  // retry stage issue
  always @(negedge clk) begin
    logic [3:0] wanted;
    int job;
    bit neighbor;
    if (rst_n && request_target == T_ISSUE) begin
      wanted = 4'd1 << request_state;
      neighbor = request_state != 0 && in_neighbor_stage(int'(u_retry.u_issue.issue_slot_q));
      if (u_retry.u_issue.issue_state_q == wanted &&
          (request_sub != SUB_NEIGHBOR || neighbor)) begin
        u_retry.u_issue.issue_state_q = 4'(illegal_of(8'(wanted), 4, request_zero));
        if (neighbor) begin
          neighbor_issue_hits++;
          $display("%0d: stage issue upset in stage %0d of slot %0d, a neighbor stage", cycle,
                   u_retry.slot_q[u_retry.u_issue.issue_slot_q].stage,
                   u_retry.u_issue.issue_slot_q);
        end
        if (request_state == 0) deposited(UNIT_RETRY, EV_FSM_ILLEGAL, -1, HAND_NONE);
        else begin
          job = slot_job(int'(u_retry.u_issue.issue_slot_q));
          relax(job);
          hit_job = job;
          // The restart takes a new epoch, and the one the upset stage took
          // may have gone out with no read, so the NAND model accepts a skip.
          if (job >= 0) tb_lsh_top.u_nand.job_epoch_skip[job] = 1'b1;
          deposited(UNIT_RETRY, EV_FSM_ILLEGAL, -1, HAND_JOB);
        end
      end
    end
  end

  // assembler packet state
  always @(negedge clk) begin
    logic [1:0] wanted;
    if (rst_n && request_target == T_ASSEMBLER) begin
      wanted = 2'd1 << request_state;
      if (u_assembler.state_q == wanted) begin
        if (request_sub == SUB_NEIGHBOR) check_neighbor_packet();
        u_assembler.state_q = 2'(illegal_of(8'(wanted), 2, request_zero));
        if (request_state == 0) deposited(UNIT_ASSEMBLER, EV_FSM_ILLEGAL, -1, HAND_NONE);
        else begin
          hit_job = slot_job(int'(u_assembler.packet_jid_q.slot));
          relax(hit_job);
          deposited(UNIT_ASSEMBLER, EV_FSM_ILLEGAL, -1, HAND_JOB);
        end
      end
    end
  end

  // intake peek
  always @(negedge clk) begin
    logic [2:0] wanted;
    if (rst_n && request_target == T_PEEK) begin
      wanted = 3'd1 << request_state;
      if (u_intake.peek_state_q == wanted) begin
        u_intake.peek_state_q = 3'(illegal_of(8'(wanted), 3, request_zero));
        if (request_state != 0) relax_in_flight();
        deposited(UNIT_INTAKE, EV_FSM_ILLEGAL, -1, request_state == 0 ? HAND_NONE : HAND_ALL);
      end
    end
  end

  // scheduler admission
  always @(negedge clk) begin
    logic [2:0] wanted;
    if (rst_n && request_target == T_ADMIT) begin
      wanted = 3'd1 << request_state;
      if (u_sched.admit_state_q == wanted) begin
        u_sched.admit_state_q = 3'(illegal_of(8'(wanted), 3, request_zero));
        if (request_state != 0) relax_in_flight();
        deposited(UNIT_SCHED, EV_FSM_ILLEGAL, -1, request_state == 0 ? HAND_NONE : HAND_ALL);
      end
    end
  end

  // output record and writer FSMs
  always @(negedge clk) begin
    logic [3:0] wanted;
    logic [3:0] value;
    if (rst_n && request_target == T_RECORDS) begin
      wanted = 4'd1 << request_state;
      if (4'(u_output.u_records.state_q) == wanted) begin
        value = 4'(illegal_of(8'(wanted), 4, request_zero));
        for (int b = 0; b < 4; b++) u_output.u_records.state_q[b] = value[b];
        if (request_state != 0) relax_in_flight();
        deposited(UNIT_OUTPUT, EV_FSM_ILLEGAL, -1, request_state == 0 ? HAND_NONE : HAND_ALL);
      end
    end
    if (rst_n && request_target == T_WRITER) begin
      wanted = 4'd1 << request_state;
      if (2'(u_output.u_writer.issue_state_q) == wanted[1:0]) begin
        value = 4'(illegal_of(8'(wanted), 2, request_zero));
        for (int b = 0; b < 2; b++) u_output.u_writer.issue_state_q[b] = value[b];
        if (request_state != 0) relax_in_flight();
        deposited(UNIT_OUTPUT, EV_FSM_ILLEGAL, -1, request_state == 0 ? HAND_NONE : HAND_ALL);
      end
    end
  end

  // engines and output stages, one block per engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_fsm
    always @(negedge clk) begin
      logic [4:0] wanted;
      logic [4:0] value;
      int hand;
      hand = request_state == 0 ? HAND_NONE : HAND_ENGINE;
      wanted = 5'd1 << request_state;
      if (rst_n && request_index == e && request_target == T_DECODE &&
          4'(g_engine[e].u_engine.u_ctrl.dec_state_q) == wanted[3:0]) begin
        value = 5'(illegal_of(8'(wanted), 4, request_zero));
        for (int b = 0; b < 4; b++) g_engine[e].u_engine.u_ctrl.dec_state_q[b] = value[b];
        engine_armed[e] = hand == HAND_ENGINE;
        deposited(UNIT_ENGINE0 + e, EV_FSM_ILLEGAL, -1, hand);
      end
      if (rst_n && request_index == e && request_target == T_LOAD &&
          4'(g_engine[e].u_engine.u_llrmap.state_q) == wanted[3:0]) begin
        value = 5'(illegal_of(8'(wanted), 4, request_zero));
        for (int b = 0; b < 4; b++) g_engine[e].u_engine.u_llrmap.state_q[b] = value[b];
        engine_armed[e] = hand == HAND_ENGINE;
        deposited(UNIT_ENGINE0 + e, EV_FSM_ILLEGAL, -1, hand);
      end
      if (rst_n && request_index == e && request_target == T_STAGE &&
          5'(u_output.g_stage[e].u_stage.buf_state_q[request_sub]) == wanted) begin
        value = 5'(illegal_of(8'(wanted), 5, request_zero));
        for (int b = 0; b < 5; b++) u_output.g_stage[e].u_stage.buf_state_q[request_sub][b] = value[b];
        if (hand != HAND_NONE) relax_in_flight();
        deposited(UNIT_OUTPUT, EV_FSM_ILLEGAL, -1, hand == HAND_NONE ? HAND_NONE : HAND_ALL);
      end
    end
  end

  // ===========================================================================
  // Pointer copies, changed by one in the lowest bit while entries are held
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ptrs
    always @(negedge clk) begin
      if (rst_n && request_target == T_QUEUE_PTR && request_index == q &&
          u_intake.g_queue[q].u_ptrs.count_q != 0) begin
        case (request_sub)
          P_WR_A: u_intake.g_queue[q].u_ptrs.wr_ptr_copy_a_q[0] = !u_intake.g_queue[q].u_ptrs.wr_ptr_copy_a_q[0];
          P_WR_B: u_intake.g_queue[q].u_ptrs.wr_ptr_copy_b_q[0] = !u_intake.g_queue[q].u_ptrs.wr_ptr_copy_b_q[0];
          P_RD_A: u_intake.g_queue[q].u_ptrs.rd_ptr_copy_a_q[0] = !u_intake.g_queue[q].u_ptrs.rd_ptr_copy_a_q[0];
          P_RD_B: u_intake.g_queue[q].u_ptrs.rd_ptr_copy_b_q[0] = !u_intake.g_queue[q].u_ptrs.rd_ptr_copy_b_q[0];
          default: u_intake.g_queue[q].u_ptrs.count_q[0] = !u_intake.g_queue[q].u_ptrs.count_q[0];
        endcase
        deposited(UNIT_INTAKE, EV_PTR_REPAIRED, q, HAND_NONE);
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_qfifo
    always @(negedge clk) begin
      if (rst_n && request_target == T_QFIFO_PTR && request_index == e &&
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.count_q != 0) begin
        case (request_sub)
          P_WR_A:
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q[0] =
              !g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q[0];
          P_WR_B:
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_b_q[0] =
              !g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_b_q[0];
          P_RD_A:
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_a_q[0] =
              !g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_a_q[0];
          P_RD_B:
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_b_q[0] =
              !g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.rd_ptr_copy_b_q[0];
          default:
          g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.count_q[0] =
              !g_engine[e].u_engine.u_datapath.u_update.u_qfifo_ptrs.count_q[0];
        endcase
        deposited(UNIT_ENGINE0 + e, EV_PTR_REPAIRED, -1, HAND_NONE);
      end
    end
  end

  // ===========================================================================
  // Sequence of upsets
  // ===========================================================================

  string vectors;
  bit awaiting_event;
  bit event_seen;
  int event_slot;

  // events that the log must show, ticked off by ERRLOG reads
  int logged_unit[$];
  int logged_code[$];

  string target_names[25] = '{
      "none",
      "retry slot phase",
      "retry stage issue",
      "assembler packet",
      "intake peek",
      "scheduler admission",
      "engine decode",
      "engine load",
      "output stage buffer",
      "output records",
      "output writer",
      "intake queue pointers",
      "engine Q FIFO pointers",
      "engine unload",
      "",
      "",
      "",
      "",
      "",
      "",
      "codeword buffer hold",
      "first-pass decode",
      "first-pass load",
      "first-pass unload",
      "first-pass column walk"
  };

  function automatic string describe(int k);
    return $sformatf("upset %0d (%s %0d.%0d state %0d)", k, target_names[upset_target[k]],
                     upset_index[k], upset_sub[k], upset_state[k]);
  endfunction

  initial begin
    longint deadline;
    request_target = 0;
    done_count = 0;
    fault_records = 0;
    relaxed_count = 0;
    awaiting_event = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) engine_armed[e] = 1'b0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      abort_at_load[j] = 1'b0;
      abort_engine[j] = -1;
      relaxed[j] = 1'b0;
      hand_count[j] = 0;
      record_checked[j] = 1'b0;
      results_seen[j] = 0;
      stalls_seen[j] = 0;
      decodes_at_hard_read[j] = -1;
      neighbor_stages[j] = '0;
    end
    for (int p = 0; p < lsh_retry_pkg::PHASE_W; p++) neighbor_phase_hits[p] = 0;
    neighbor_issue_hits = 0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    load_upsets({vectors, "/upsets.txt"});
    load_aborts({vectors, "/aborts.txt"});
    load_neighbor_stages({vectors, "/neighbor_stages.txt"});

    // the first descriptor starts the sequence
    while (desc_tail == 0 || !rst_n) @(posedge clk);
    for (int k = 0; k < num_upsets; k++) begin
      request_index = upset_index[k];
      request_sub = upset_sub[k];
      request_state = upset_state[k];
      request_zero = upset_state[k] == 0 && upset_target[k] != T_QUEUE_PTR &&
          upset_target[k] != T_QFIFO_PTR;
      event_seen = 1'b0;
      request_cycle = cycle;
      request_reuse = k > 0 && upset_gap[k-1] == 0;
      request_target = upset_target[k];
      deadline = cycle + STATE_TIMEOUT;
      while (request_target != 0 && cycle < deadline) @(posedge clk);
      if (request_target != 0) begin
        request_target = 0;
        fail($sformatf("%s: state not reached in %0d cycles", describe(k), STATE_TIMEOUT));
        continue;
      end
      awaiting_event = 1'b1;
      for (int wait_cycles = 0; wait_cycles < EVENT_WINDOW && !event_seen; wait_cycles++)
        @(posedge clk);
      awaiting_event = 1'b0;
      if (!event_seen)
        fail($sformatf("%s at cycle %0d: no event %0d from unit %0d", describe(k), hit_cycle,
                       hit_code, hit_unit));
      else if (hit_slot >= 0 && event_slot != hit_slot)
        fail($sformatf("%s: event names slot %0d, expected %0d", describe(k), event_slot,
                       hit_slot));
      done_count++;
      if (hit_hand == HAND_ENGINE && engine_armed[upset_index[k]])
        $display("%0d: no fault result yet from engine %0d", cycle, upset_index[k]);
      $display("%0d: %s done, job in hand %0d, %0d jobs relaxed so far", hit_cycle, describe(k),
               hit_job, relaxed_count);
      repeat (upset_gap[k]) @(posedge clk);
    end
  end

  // ===========================================================================
  // Event buses and the event log
  // ===========================================================================

  always @(posedge clk) begin
    logic valid[9];
    lsh_event_t event_of[9];
    valid[UNIT_REGS] = 1'b0;
    event_of[UNIT_REGS] = '0;
    valid[UNIT_INTAKE] = intake_regs_event_valid;
    event_of[UNIT_INTAKE] = intake_regs_event;
    valid[UNIT_SCHED] = sched_regs_event_valid;
    event_of[UNIT_SCHED] = sched_regs_event;
    valid[UNIT_RETRY] = retry_regs_event_valid;
    event_of[UNIT_RETRY] = retry_regs_event;
    valid[UNIT_ASSEMBLER] = assembler_regs_event_valid;
    event_of[UNIT_ASSEMBLER] = assembler_regs_event;
    valid[UNIT_CWBUF] = cwbuf_regs_event_valid;
    event_of[UNIT_CWBUF] = cwbuf_regs_event;
    valid[UNIT_ENGINE0] = engine_regs_event_valid[0];
    event_of[UNIT_ENGINE0] = engine_regs_event[0];
    valid[UNIT_ENGINE1] = engine_regs_event_valid[1];
    event_of[UNIT_ENGINE1] = engine_regs_event[1];
    valid[UNIT_OUTPUT] = output_regs_event_valid;
    event_of[UNIT_OUTPUT] = output_regs_event;
    if (rst_n) begin
      for (int u = 0; u < 9; u++) begin
        if (!valid[u]) continue;
        if (event_of[u].code == EV_PTR_FATAL)
          fail($sformatf("PTR_FATAL from unit %0d at cycle %0d", u, cycle));
        if (event_of[u].code != EV_FSM_ILLEGAL && event_of[u].code != EV_PTR_REPAIRED) continue;
        if (awaiting_event && !event_seen && u == hit_unit && int'(event_of[u].code) == hit_code)
        begin
          event_seen = 1'b1;
          event_slot = int'(event_of[u].slot);
          logged_unit.push_back(u);
          logged_code.push_back(int'(event_of[u].code));
        end else
          fail($sformatf("event %0d from unit %0d slot %0d at cycle %0d, not from the upset",
                         event_of[u].code, u, event_of[u].slot, cycle));
      end
    end
  end

  // ERRLOG reads seen on s_axil
  bit errlog_read;

  always @(posedge clk) begin
    int unit;
    int code;
    bit found;
    if (!rst_n) errlog_read = 1'b0;
    else begin
      if (s_axil_arvalid && s_axil_arready) errlog_read = {s_axil_araddr[15:2], 2'b00} == REG_ERRLOG;
      if (s_axil_rvalid && s_axil_rready && errlog_read && s_axil_rdata[31]) begin
        unit = int'(s_axil_rdata[19:16]);
        code = int'(s_axil_rdata[3:0]);
        if (code == EV_FSM_ILLEGAL || code == EV_PTR_REPAIRED || code == EV_PTR_FATAL) begin
          found = 1'b0;
          foreach (logged_unit[n]) begin
            if (logged_unit[n] == unit && logged_code[n] == code) begin
              logged_unit.delete(n);
              logged_code.delete(n);
              found = 1'b1;
              break;
            end
          end
          if (!found)
            fail($sformatf("ERRLOG shows event %0d of unit %0d that no upset caused", code, unit));
        end
      end
    end
  end

  // ===========================================================================
  // Restarted stages and decode results
  // ===========================================================================

  // A hard read of a stage whose decode count has not moved since the last
  // hard read repeats that stage, so the NAND model is told before it takes it.
  always @(negedge clk) begin
    int slot;
    int job;
    int decodes;
    if (rst_n && m_axis_rcmd_tvalid && m_axis_rcmd_tready && m_axis_rcmd_tdata[44:42] == 3'd0)
    begin
      slot = int'(m_axis_rcmd_tid[TID_SLOT_W-1:0]);
      job = slot_job(slot);
      if (job >= 0) begin
        decodes = int'(u_retry.slot_q[slot].decodes);
        if (relaxed[job] && decodes_at_hard_read[job] == decodes) begin
          tb_lsh_top.u_nand.job_restart[job] = 1'b1;
          $display("%0d: job %0d repeats its stage after an upset", cycle, job);
        end
        decodes_at_hard_read[job] = decodes;
      end
    end
  end

  // The engine reports a fault on its job in hand with the decode result, so
  // after an engine upset that job is the one the next fault result names.
  always @(posedge clk) begin
    int job;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (rst_n && engine_retry_result_valid[e] && retry_engine_result_ready[e] &&
          engine_retry_result[e].fault) begin
        job = slot_job(int'(engine_retry_result[e].jid.slot));
        if (!engine_armed[e])
          fail($sformatf("engine %0d reports a fault for slot %0d with no upset pending", e,
                         engine_retry_result[e].jid.slot));
        else begin
          $display("%0d: engine %0d reports a fault for job %0d", cycle, e, job);
          relax(job);
          engine_armed[e] = 1'b0;
        end
      end
      // a fault, abort or parity result reports no decode
      if (rst_n && engine_retry_result_valid[e] && retry_engine_result_ready[e] &&
          !engine_retry_result[e].fault && !engine_retry_result[e].aborted &&
          !engine_retry_result[e].parity_error) begin
        job = slot_job(int'(engine_retry_result[e].jid.slot));
        if (job >= 0) results_seen[job]++;
        if (job >= 0 && engine_retry_result[e].stalled) stalls_seen[job]++;
      end
    end
  end

  // ===========================================================================
  // Completion records, taken from the write channel
  // ===========================================================================

  longint unsigned aw_address[$];
  int aw_length[$];
  logic [255:0] w_beat[$];

  function automatic bit in_ring(longint unsigned address);
    return ring_size_log2 > 0 && address >= ring_base &&
        address < ring_base + (longint'(32) << ring_size_log2);
  endfunction

  function automatic void check_relaxed(logic [255:0] record);
    int job;
    int status;
    job = int'(record[15:0]);
    status = int'(record[27:24]);
    if (job >= num_jobs || !relaxed[job]) return;
    record_checked[job] = 1'b1;
    if (!original_flags[job][FLAG_EXPECTED]) return;
    if (status == CODE_CTRL_FAULT) begin
      fault_records++;
      $display("%0d: job %0d ended CTRL_FAULT, in hand of %0d upsets", cycle, job,
               hand_count[job]);
      if (hand_count[job] < 2)
        fail($sformatf("job %0d ended CTRL_FAULT after a single fault", job));
      return;
    end
    if (status != job_status[job] || int'(record[37:32]) != job_iters[job] ||
        int'(record[43:40]) != job_stage[job] || int'(record[48:44]) != job_decodes[job] ||
        int'(record[53:49]) != job_stalls[job]) begin
      fail($sformatf(
           "job %0d in hand of an upset: status %0d iters %0d stage %0d decodes %0d stalls %0d, model %0d %0d %0d %0d %0d or CTRL_FAULT",
           job, status, record[37:32], record[43:40], record[48:44], record[53:49], job_status[job],
           job_iters[job], job_stage[job], job_decodes[job], job_stalls[job]));
      return;
    end
    if (status == 0) tb_lsh_top.check_result_data(job);
  endfunction

  function automatic void check_results(logic [255:0] record);
    int job;
    int status;
    job = int'(record[15:0]);
    status = int'(record[27:24]);
    if (job >= num_jobs || !job_flags[job][FLAG_EXPECTED] && !relaxed[job]) return;
    if (status == CODE_CTRL_FAULT) return;
    if (results_seen[job] != int'(record[48:44]))
      fail($sformatf("job %0d: %0d decodes reported to the retry sequencer, record says %0d",
                     job, results_seen[job], record[48:44]));
    if (stalls_seen[job] != int'(record[53:49]))
      fail($sformatf("job %0d: %0d stalled decodes reported to the retry sequencer, record says %0d",
                     job, stalls_seen[job], record[53:49]));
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
        if (in_ring(address) && aw_length[0] == 1) begin
          check_relaxed(w_beat[0]);
          check_results(w_beat[0]);
        end
        repeat (aw_length.pop_front()) void'(w_beat.pop_front());
      end
    end
  end

  // ===========================================================================
  // Queue aborts timed to a load
  // ===========================================================================

  // A listed job's queue is aborted as soon as the job is dispatched into an
  // engine, so the stop reaches the engine during the load's row reads. The
  // queue holds no other job then, so the model ends only that job, ABORTED.
  int abort_pending[$];
  int enable_pending[$];
  int aborts_issued;
  int aborts_finished;
  int stops_while_reading[NUM_ENGINES];
  int stops_later[NUM_ENGINES];
  int drains_seen[NUM_ENGINES];

  always @(posedge clk) begin
    int job;
    int queue;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (rst_n && sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
        job = slot_job(int'(sched_engine_dispatch[e].jid.slot));
        if (job >= 0 && abort_at_load[job] && abort_engine[job] < 0) begin
          abort_engine[job] = e;
          queue = desc_queue_of(job);
          for (int j = 0; j < num_jobs; j++)
          if (j != job && job_sent[j] && !record_landed[j] && desc_queue_of(j) == queue)
            fail($sformatf("job %0d is in queue %0d when job %0d loads for its abort", j, queue,
                           job));
          $display("%0d: job %0d loads into engine %0d, queue %0d is aborted", cycle, job, e,
                   queue);
          abort_pending.push_back(queue);
        end
      end
    end
  end

  // QUEUE_ABORT written at once, in dispatch order
  initial begin
    int queue;
    aborts_issued = 0;
    forever begin
      @(posedge clk);
      while (abort_pending.size() > 0) begin
        queue = abort_pending.pop_front();
        tb_lsh_top.host_write(REG_QUEUE_ABORT, 32'd1 << queue, 0);
        aborts_issued++;
        enable_pending.push_back(queue);
      end
    end
  end

  // ABORT_DONE cleared and the queue enabled again, one queue at a time
  initial begin
    int queue;
    int polls;
    logic [31:0] data;
    logic [1:0] response;
    aborts_finished = 0;
    forever begin
      @(posedge clk);
      if (enable_pending.size() == 0) continue;
      queue = enable_pending[0];
      polls = 0;
      do begin
        repeat (ABORT_POLL_GAP) @(posedge clk);
        tb_lsh_top.axil_read(REG_ABORT_DONE, data, response);
        polls++;
      end while (!data[queue] && polls < ABORT_POLLS);
      if (!data[queue])
        fail($sformatf("ABORT_DONE of queue %0d not set after %0d polls", queue, polls));
      tb_lsh_top.host_write(REG_ABORT_DONE, 32'd1 << queue, 0);
      tb_lsh_top.axil_read(REG_QUEUE_ENABLE, data, response);
      if (data[queue]) fail($sformatf("queue %0d still enabled after its abort", queue));
      tb_lsh_top.host_write(REG_QUEUE_ENABLE, data | (32'd1 << queue), 0);
      void'(enable_pending.pop_front());
      aborts_finished++;
    end
  end

  // where each stop finds the load, and how often the load drains
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_load_watch
    logic draining_before;
    always @(posedge clk) begin
      logic [3:0] state;
      int job;
      state = 4'(g_engine[e].u_engine.u_llrmap.state_q);
      if (!rst_n) begin
        draining_before = 1'b0;
        stops_while_reading[e] = 0;
        stops_later[e] = 0;
        drains_seen[e] = 0;
      end else begin
        if (state[3] && !draining_before) drains_seen[e]++;
        draining_before = state[3];
        if (retry_engine_stop_valid) begin
          job = slot_job(int'(retry_engine_stop_jid.slot));
          if (job >= 0 && abort_at_load[job] && abort_engine[job] == e) begin
            if (state[1]) stops_while_reading[e]++;
            else stops_later[e]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // End of the run, marked by a hold on the last job index
  // ===========================================================================

  initial begin
    string phase_counts;
    wait (job_hold[END_MARK_JOB]);
    $display("upsets: %0d of %0d done, %0d jobs relaxed, %0d ended CTRL_FAULT", done_count,
             num_upsets, relaxed_count, fault_records);
    if (done_count != num_upsets) fail($sformatf("%0d upsets not done", num_upsets - done_count));
    if (num_aborts > 0) begin
      for (int e = 0; e < NUM_ENGINES; e++)
      $display("engine %0d: %0d load drains, %0d aborts stopped a reading load, %0d a later one",
               e, drains_seen[e], stops_while_reading[e], stops_later[e]);
      $display("aborts: %0d listed, %0d written, %0d finished", num_aborts, aborts_issued,
               aborts_finished);
    end
    for (int j = 0; j < num_jobs; j++)
    if (abort_at_load[j] && job_sent[j] && abort_engine[j] < 0)
      fail($sformatf("job %0d was to be aborted as it loaded but never loaded", j));
    if (aborts_finished != aborts_issued)
      fail($sformatf("%0d queue aborts not finished", aborts_issued - aborts_finished));
    if (fault_records > num_upsets)
      fail($sformatf("%0d jobs ended CTRL_FAULT after %0d upsets", fault_records, num_upsets));
    for (int j = 0; j < num_jobs; j++)
    if (relaxed[j] && !record_checked[j] && job_sent[j])
      fail($sformatf("job %0d in hand of an upset has no record", j));
    foreach (logged_unit[n])
    fail($sformatf("event %0d of unit %0d was not read from ERRLOG", logged_code[n], logged_unit[n]));

    phase_counts = $sformatf("start %0d, issue %0d, sense %0d, queued %0d, recover %0d",
                             phase_hits(lsh_retry_pkg::PH_START),
                             phase_hits(lsh_retry_pkg::PH_ISSUE),
                             phase_hits(lsh_retry_pkg::PH_SENSE),
                             phase_hits(lsh_retry_pkg::PH_QUEUED),
                             phase_hits(lsh_retry_pkg::PH_RECOVER));
    $display("neighbor-stage upsets: slot phase %s, verdict %0d, stage issue %0d", phase_counts,
             phase_hits(lsh_retry_pkg::PH_VERDICT), neighbor_issue_hits);
    if ($test$plusargs("neighbor_phases")) begin
      require_neighbor_phase("issue", lsh_retry_pkg::PH_ISSUE);
      require_neighbor_phase("queued", lsh_retry_pkg::PH_QUEUED);
      require_neighbor_phase("verdict", lsh_retry_pkg::PH_VERDICT);
    end
  end

  function automatic int phase_hits(logic [lsh_retry_pkg::PHASE_W-1:0] phase);
    for (int p = 0; p < lsh_retry_pkg::PHASE_W; p++) if (phase[p]) return neighbor_phase_hits[p];
    return 0;
  endfunction

  function automatic void require_neighbor_phase(string name,
                                                 logic [lsh_retry_pkg::PHASE_W-1:0] phase);
    if (phase_hits(phase) == 0)
      fail($sformatf("no upset of the %s phase landed in a neighbor stage", name));
  endfunction

endmodule

// =============================================================================
// lsh_topupset_bf.sv : first-pass engine FSM upsets under traffic
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only some fields of the monitored buses are used
/* verilator lint_off UNUSEDSIGNAL */
module lsh_topupset_bf
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sched_bf_dispatch_valid,
    input logic                    bf_sched_dispatch_ready,
    input lsh_job_ctx_t            sched_bf_dispatch,
    input logic                    bf_cwbuf_req_valid,
    input logic                    cwbuf_bf_req_ready,
    input lsh_buf_req_t            bf_cwbuf_req,
    input logic                    bf_retry_result_valid,
    input logic                    retry_bf_result_ready,
    input lsh_dec_result_t         bf_retry_result,
    input logic                    bf_output_unload_valid,
    input logic                    output_bf_unload_ready,
    input logic                    bf_output_unload_last,
    input lsh_unload_hdr_t         bf_output_unload_hdr,
    input logic                    bf_output_unload_discard,
    input logic                    bf_regs_event_valid,
    input lsh_event_t              bf_regs_event,
    input logic            [ 39:0] m_axi_awaddr,
    input logic            [  7:0] m_axi_awlen,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic            [255:0] m_axi_wdata,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Target numbers in the upset lists, after those of the other upset modules
  localparam int T_BF_DECODE = 21;
  localparam int T_BF_LOAD = 22;
  localparam int T_BF_UNLOAD = 23;
  localparam int T_BF_WALK = 24;

  localparam int SUB_SECOND = 1;
  localparam int HAND_NONE = 0;
  localparam int HAND_JOB = 1;
  localparam int CODE_CTRL_FAULT = 10;
  localparam int EVENT_WINDOW = 64;
  localparam longint REBUILD_WINDOW = 64'd20_000;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  // slots handed to the engine in dispatch order, each until its result
  int held_slot[$];
  int rows_read[NUM_SLOTS];
  int load_slot;

  // jobs in hand of an upset, and faults reported per job
  bit in_hand[MAX_JOBS];
  int faults_seen[MAX_JOBS];
  bit second_fault[MAX_JOBS];
  bit ended_fault[MAX_JOBS];
  bit record_seen[MAX_JOBS];

  // decode upset in a busy state: the job to be returned and the job kept
  bit decode_armed;
  int decode_slot;
  int returned_job;
  int kept_slot;
  int kept_job;

  // load upset: the slot whose next row read must be row 0, after the row
  // read that the drain lets finish when it was offered at the upset
  int restart_slot;
  int drain_row;

  // unload upset: the next beat must name the job in hand, and a discard
  // must come before the next last beat
  bit unload_armed;
  bit discard_seen;
  bit unload_named;
  int converged_slot;
  int unload_slot;

  // walk upset: the walk must pass its read state again
  bit walk_armed;
  longint walk_cycle;

  int decode_upsets;
  int load_upsets;
  int unload_upsets;
  int walk_upsets;
  int decode_returns;
  int kept_checked;
  int load_restarts;
  int unload_discards;
  int walk_rebuilds;
  int second_faults;
  int bf_events;

  initial begin
    load_slot = -1;
    decode_armed = 1'b0;
    returned_job = -1;
    kept_slot = -1;
    kept_job = -1;
    restart_slot = -1;
    drain_row = -1;
    unload_armed = 1'b0;
    unload_named = 1'b0;
    converged_slot = -1;
    unload_slot = -1;
    discard_seen = 1'b0;
    walk_armed = 1'b0;
    walk_cycle = 0;
    decode_upsets = 0;
    load_upsets = 0;
    unload_upsets = 0;
    walk_upsets = 0;
    decode_returns = 0;
    kept_checked = 0;
    load_restarts = 0;
    unload_discards = 0;
    walk_rebuilds = 0;
    second_faults = 0;
    bf_events = 0;
    for (int s = 0; s < NUM_SLOTS; s++) rows_read[s] = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      in_hand[j] = 1'b0;
      faults_seen[j] = 0;
      second_fault[j] = 1'b0;
      ended_fault[j] = 1'b0;
      record_seen[j] = 1'b0;
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("first-pass upset: %s", message);
  endfunction

  function automatic bit fresh_job(int job);
    return job >= 0 && !in_hand[job] && !u_topupset.relaxed[job];
  endfunction

  function automatic void deposit(int slot, int hand, int job);
    u_topupset.hit_job = job;
    u_topupset.deposited(UNIT_FIRST, EV_FSM_ILLEGAL, slot, hand);
  endfunction

  // ===========================================================================
  // Deposits, at a falling edge while the state is held
  // ===========================================================================

  // decode FSM
  always @(negedge clk) begin
    logic [DEC_STATES-1:0] wanted;
    logic [DEC_STATES-1:0] value;
    int job;
    int other;
    bit take;
    if (rst_n && u_topupset.request_target == T_BF_DECODE) begin
      wanted = DEC_STATES'(1) << u_topupset.request_state;
      take = 1'b0;
      job = -1;
      other = -1;
      if (u_bf.u_decode.state_q == wanted) begin
        if (u_topupset.request_state == DEC_IDLE) take = 1'b1;
        else if (held_slot.size() > 0) begin
          job = u_topupset.slot_job(held_slot[0]);
          if (u_topupset.request_sub == SUB_SECOND) take = job >= 0 && job == returned_job;
          else begin
            // The other bank must hold a job whose load has begun, which the
            // fault may not touch.
            if (held_slot.size() > 1 && rows_read[held_slot[1]] > 0)
              other = u_topupset.slot_job(held_slot[1]);
            take = fresh_job(job) && other >= 0;
          end
        end
      end
      if (take) begin
        value = DEC_STATES'(u_topupset.illegal_of(8'(wanted), DEC_STATES, u_topupset.request_zero));
        for (int b = 0; b < DEC_STATES; b++) u_bf.u_decode.state_q[b] = value[b];
        decode_upsets++;
        if (u_topupset.request_state == DEC_IDLE) begin
          $display("%0d: first-pass decode FSM upset from %b to %b while idle", cycle, wanted,
                   value);
          deposit(-1, HAND_NONE, -1);
        end else begin
          decode_armed = 1'b1;
          decode_slot  = held_slot[0];
          in_hand[job] = 1'b1;
          if (u_topupset.request_sub == SUB_SECOND) begin
            // A second fault ends the job CTRL_FAULT with no first-pass result,
            // so its status is checked here and its first-pass flags are clear.
            second_fault[job] = 1'b1;
            u_topupset.relax(job);
            u_topupset.relax(job);
            job_fp_ran[job] = 0;
            job_fp_decoded[job] = 0;
            kept_slot = -1;
            kept_job = -1;
            $display("%0d: first-pass decode FSM upset from %b to %b, job %0d decoding again",
                     cycle, wanted, value, job);
          end else begin
            kept_slot = held_slot[1];
            kept_job  = other;
            $display("%0d: first-pass decode FSM upset from %b to %b, job %0d decoding, job %0d %s",
                     cycle, wanted, value, job, kept_job,
                     u_bf.u_load.state_q[LOAD_IDLE] ? "loaded" : "loading");
          end
          deposit(decode_slot, HAND_JOB, job);
        end
      end
    end
  end

  // load FSM
  always @(negedge clk) begin
    logic [LOAD_STATES-1:0] wanted;
    logic [LOAD_STATES-1:0] value;
    int job;
    bit take;
    if (rst_n && u_topupset.request_target == T_BF_LOAD) begin
      wanted = LOAD_STATES'(1) << u_topupset.request_state;
      job = load_slot >= 0 ? u_topupset.slot_job(load_slot) : -1;
      take = u_topupset.request_state == LOAD_IDLE || fresh_job(job);
      if (u_bf.u_load.state_q == wanted && take) begin
        value =
            LOAD_STATES'(u_topupset.illegal_of(8'(wanted), LOAD_STATES, u_topupset.request_zero));
        for (int b = 0; b < LOAD_STATES; b++) u_bf.u_load.state_q[b] = value[b];
        load_upsets++;
        if (u_topupset.request_state == LOAD_IDLE) begin
          $display("%0d: first-pass load FSM upset from %b to %b while idle", cycle, wanted, value);
          deposit(-1, HAND_NONE, -1);
        end else begin
          in_hand[job] = 1'b1;
          restart_slot = load_slot;
          drain_row = bf_cwbuf_req_valid && int'(bf_cwbuf_req.slot) == load_slot ?
              int'(bf_cwbuf_req.row) : -1;
          $display("%0d: first-pass load FSM upset from %b to %b, job %0d loading", cycle, wanted,
                   value, job);
          deposit(load_slot, HAND_JOB, job);
        end
      end
    end
  end

  // unload FSM, whose job is the last one that converged
  always @(negedge clk) begin
    logic [UNLOAD_STATES-1:0] wanted;
    logic [UNLOAD_STATES-1:0] value;
    int job;
    bit take;
    if (rst_n && u_topupset.request_target == T_BF_UNLOAD) begin
      wanted = UNLOAD_STATES'(1) << u_topupset.request_state;
      job = converged_slot >= 0 ? u_topupset.slot_job(converged_slot) : -1;
      take = u_topupset.request_state == UNLOAD_IDLE || fresh_job(job);
      if (u_bf.u_unload.state_q == wanted && take) begin
        value = UNLOAD_STATES
            '(u_topupset.illegal_of(8'(wanted), UNLOAD_STATES, u_topupset.request_zero));
        for (int b = 0; b < UNLOAD_STATES; b++) u_bf.u_unload.state_q[b] = value[b];
        unload_upsets++;
        if (u_topupset.request_state == UNLOAD_IDLE) begin
          $display("%0d: first-pass unload FSM upset from %b to %b while idle", cycle, wanted,
                   value);
          deposit(-1, HAND_NONE, -1);
        end else begin
          unload_armed = 1'b1;
          unload_named = 1'b0;
          discard_seen = 1'b0;
          unload_slot  = converged_slot;
          in_hand[job] = 1'b1;
          $display("%0d: first-pass unload FSM upset from %b to %b, job %0d unloading", cycle,
                   wanted, value, job);
          deposit(unload_slot, HAND_JOB, job);
        end
      end
    end
  end

  // column walk FSM
  always @(negedge clk) begin
    logic [WALK_STATES-1:0] wanted;
    logic [WALK_STATES-1:0] value;
    if (rst_n && u_topupset.request_target == T_BF_WALK) begin
      wanted = WALK_STATES'(1) << u_topupset.request_state;
      if (u_bf.u_walk.state_q == wanted) begin
        value =
            WALK_STATES'(u_topupset.illegal_of(8'(wanted), WALK_STATES, u_topupset.request_zero));
        for (int b = 0; b < WALK_STATES; b++) u_bf.u_walk.state_q[b] = value[b];
        walk_upsets++;
        walk_armed = 1'b1;
        walk_cycle = cycle;
        $display("%0d: first-pass walk FSM upset from %b to %b", cycle, wanted, value);
        deposit(-1, HAND_NONE, -1);
      end
    end
  end

  // ===========================================================================
  // Engine traffic
  // ===========================================================================

  always @(posedge clk) begin
    int slot;
    int job;
    if (!rst_n) begin
      held_slot.delete();
      load_slot = -1;
    end else begin
      // dispatch
      if (sched_bf_dispatch_valid && bf_sched_dispatch_ready) begin
        slot = int'(sched_bf_dispatch.jid.slot);
        if (slot == kept_slot)
          fail($sformatf(
               "job %0d is dispatched again while it stays loaded after a decode upset", kept_job));
        if (!u_bf.u_walk.state_q[WALK_IDLE])
          fail($sformatf("slot %0d dispatched while the column walk runs", slot));
        held_slot.push_back(slot);
        load_slot = slot;
        rows_read[slot] = 0;
      end

      // row reads of a load
      if (bf_cwbuf_req_valid && cwbuf_bf_req_ready) begin
        slot = int'(bf_cwbuf_req.slot);
        rows_read[slot]++;
        if (slot == kept_slot && bf_cwbuf_req.row == '0)
          fail($sformatf(
               "load of job %0d starts again after a decode upset in the other bank", kept_job));
        if (slot == restart_slot && int'(bf_cwbuf_req.row) == drain_row) begin
          drain_row = -1;
        end else if (slot == restart_slot) begin
          if (bf_cwbuf_req.row != '0)
            fail($sformatf("load of slot %0d resumes at row %0d", slot, bf_cwbuf_req.row));
          else load_restarts++;
          restart_slot = -1;
        end
      end

      // results
      if (bf_retry_result_valid && retry_bf_result_ready) begin
        slot = int'(bf_retry_result.jid.slot);
        job  = u_topupset.slot_job(slot);
        if (held_slot.size() == 0) fail($sformatf("result for slot %0d with no job held", slot));
        else begin
          if (held_slot[0] != slot)
            fail($sformatf(
                 "result for slot %0d, the oldest job held is slot %0d", slot, held_slot[0]));
          void'(held_slot.pop_front());
        end
        if (bf_retry_result.converged && !bf_retry_result.fault) converged_slot = slot;
        if (bf_retry_result.fault) begin
          if (!decode_armed || slot != decode_slot)
            fail($sformatf("fault result for slot %0d with no decode upset on it", slot));
          else begin
            decode_returns++;
            if (job >= 0) faults_seen[job]++;
            returned_job = job;
            $display("%0d: first-pass engine returns job %0d with a fault, fault %0d of the job",
                     cycle, job, job >= 0 ? faults_seen[job] : 0);
          end
          decode_armed = 1'b0;
        end else if (decode_armed && slot == decode_slot)
          fail($sformatf("slot %0d decoding at its upset ends without a fault result", slot));
        if (slot == kept_slot && !bf_retry_result.fault) begin
          if (bf_retry_result.aborted || bf_retry_result.parity_error)
            fail($sformatf("job %0d kept loaded through a decode upset ends aborted", kept_job));
          kept_checked++;
          kept_slot = -1;
          kept_job  = -1;
        end
        if (slot == restart_slot) begin
          fail($sformatf("slot %0d decoded with no row read after its load upset", slot));
          restart_slot = -1;
        end
      end

      // discard ahead of the next last beat after an unload upset
      if (bf_output_unload_discard && unload_armed) begin
        if (!discard_seen) unload_discards++;
        discard_seen = 1'b1;
      end
      if (bf_output_unload_valid && output_bf_unload_ready && unload_armed && !unload_named) begin
        slot = int'(bf_output_unload_hdr.jid.slot);
        if (slot != unload_slot)
          fail($sformatf(
               "unload goes on with slot %0d after its upset, not slot %0d", slot, unload_slot));
        unload_named = 1'b1;
      end
      if (bf_output_unload_valid && output_bf_unload_ready && bf_output_unload_last && unload_armed)
      begin
        if (!discard_seen) fail("unload completed after its upset with no discard to the output");
        unload_armed = 1'b0;
      end

      // the view is built again after a walk upset
      if (walk_armed && u_bf.u_walk.state_q[WALK_READ]) begin
        walk_rebuilds++;
        walk_armed = 1'b0;
      end else if (walk_armed && cycle - walk_cycle > REBUILD_WINDOW) begin
        fail($sformatf("column view not walked again within %0d cycles", REBUILD_WINDOW));
        walk_armed = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Event bus of the first-pass engine
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && bf_regs_event_valid) begin
      if (bf_regs_event.code == EV_FSM_ILLEGAL || bf_regs_event.code == EV_PTR_REPAIRED ||
          bf_regs_event.code == EV_PTR_FATAL || bf_regs_event.code == EV_FP_UNUSABLE) begin
        if (bf_regs_event.code == EV_FSM_ILLEGAL && !u_topupset.event_seen &&
            u_topupset.hit_unit == int'(UNIT_FIRST) && u_topupset.hit_code == int'(EV_FSM_ILLEGAL) &&
            cycle - u_topupset.hit_cycle <= EVENT_WINDOW) begin
          u_topupset.event_seen = 1'b1;
          u_topupset.event_slot = int'(bf_regs_event.slot);
          u_topupset.logged_unit.push_back(int'(UNIT_FIRST));
          u_topupset.logged_code.push_back(int'(EV_FSM_ILLEGAL));
          bf_events++;
        end else
          fail($sformatf(
               "first-pass event %0d, slot %0d, not from an upset",
               bf_regs_event.code,
               bf_regs_event.slot
               ));
      end
    end
  end

  // ===========================================================================
  // Completion records of the jobs in hand
  // ===========================================================================

  longint unsigned aw_address[$];
  int aw_length[$];
  logic [255:0] w_beat[$];

  // The record checks apply only to a run that upsets the first-pass engine,
  // because the upsets of other units end jobs CTRL_FAULT of their own.
  bit bf_run = 1'b0;

  always @(posedge clk) begin
    if (u_topupset.request_target >= T_BF_DECODE && u_topupset.request_target <= T_BF_WALK)
      bf_run = 1'b1;
  end

  function automatic void take_record(logic [255:0] record);
    int job;
    int status;
    job = int'(record[15:0]);
    status = int'(record[27:24]);
    if (job >= num_jobs || !bf_run) return;
    record_seen[job] = 1'b1;
    ended_fault[job] = status == CODE_CTRL_FAULT;
    if (second_fault[job]) begin
      if (status != CODE_CTRL_FAULT)
        fail($sformatf("job %0d ends with status %0d after a second fault", job, status));
      else second_faults++;
    end else if (status == CODE_CTRL_FAULT)
      fail($sformatf("job %0d ends CTRL_FAULT after %0d first-pass faults", job, faults_seen[job]));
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
        if (u_topupset.in_ring(address) && aw_length[0] == 1) take_record(w_beat[0]);
        repeat (aw_length.pop_front()) void'(w_beat.pop_front());
      end
    end
  end

  // ===========================================================================
  // End of the run
  // ===========================================================================

  initial begin
    wait (job_hold[MAX_JOBS-1]);
    $display("first-pass upsets: decode %0d, load %0d, unload %0d, walk %0d, events %0d",
             decode_upsets, load_upsets, unload_upsets, walk_upsets, bf_events);
    $display("first-pass recovery: %0d jobs returned, %0d loaded jobs kept, %0d loads restarted",
             decode_returns, kept_checked, load_restarts);
    $display(
        "first-pass recovery: %0d unload discards, %0d views walked again, %0d CTRL_FAULT ends",
        unload_discards, walk_rebuilds, second_faults);
    if (decode_armed)
      fail($sformatf("slot %0d never returned after its decode upset", decode_slot));
    if (kept_slot >= 0) fail($sformatf("job %0d kept loaded never decoded", kept_job));
    if (restart_slot >= 0)
      fail($sformatf("slot %0d never loaded again after its upset", restart_slot));
    if (unload_armed) fail("no unload ended after the last unload upset");
    if (walk_armed) fail("column view not walked again after the last walk upset");
    for (int j = 0; j < num_jobs; j++) begin
      if (in_hand[j] && job_sent[j] && !record_seen[j])
        fail($sformatf("job %0d in hand of an upset has no record", j));
      if (second_fault[j] && faults_seen[j] != 2)
        fail($sformatf("job %0d upset twice reports %0d faults", j, faults_seen[j]));
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */

bind lsh_top lsh_topupset_bf u_topupset_bf (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .sched_bf_dispatch_valid (sched_bf_dispatch_valid),
    .bf_sched_dispatch_ready (bf_sched_dispatch_ready),
    .sched_bf_dispatch       (sched_bf_dispatch),
    .bf_cwbuf_req_valid      (bf_cwbuf_req_valid),
    .cwbuf_bf_req_ready      (cwbuf_bf_req_ready),
    .bf_cwbuf_req            (bf_cwbuf_req),
    .bf_retry_result_valid   (bf_retry_result_valid),
    .retry_bf_result_ready   (retry_bf_result_ready),
    .bf_retry_result         (bf_retry_result),
    .bf_output_unload_valid  (bf_output_unload_valid),
    .output_bf_unload_ready  (output_bf_unload_ready),
    .bf_output_unload_last   (bf_output_unload_last),
    .bf_output_unload_hdr    (bf_output_unload_hdr),
    .bf_output_unload_discard(bf_output_unload_discard),
    .bf_regs_event_valid     (bf_regs_event_valid),
    .bf_regs_event           (bf_regs_event),
    .m_axi_awaddr            (m_axi_awaddr),
    .m_axi_awlen             (m_axi_awlen),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_wdata             (m_axi_wdata),
    .m_axi_wvalid            (m_axi_wvalid),
    .m_axi_wready            (m_axi_wready)
);

// =============================================================================
// lsh_retry_formal.sv : proof harness of job ends and slot release
// =============================================================================

module lsh_retry_formal
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
#(
    parameter int ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input logic                 regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t          regs_all_tbl_wr,
    input logic        [  31:0] regs_retry_watchdog,
    input logic        [  31:0] regs_retry_rebuild_watchdog,
    input logic                 regs_retry_commit,

    // Scheduler
    input logic                      sched_retry_admit_valid,
    input lsh_admit_t                sched_retry_admit,
    input logic                      sched_retry_admit_abort,
    input logic     [NUM_QUEUES-1:0] sched_retry_abort,
    input logic                      sched_retry_drop_valid,
    input logic     [    SLOT_W-1:0] sched_retry_drop_slot,

    // Read channel and assembler
    input logic                  m_axis_rcmd_tready,
    input logic                  assembler_retry_pkt_valid,
    input lsh_pkt_report_t       assembler_retry_pkt,
    input logic                  assembler_retry_done_valid,
    input lsh_sense_done_t       assembler_retry_done,

    // Engines
    input logic            [ENGINES-1:0] engine_result_valid_in,
    input lsh_dec_result_t [ENGINES-1:0] engine_result_in,

    // First-pass engine
    input logic            bf_result_valid_in,
    input lsh_dec_result_t bf_result_in,

    // Output
    input logic                      output_retry_verdict_valid,
    input lsh_verdict_t              output_retry_verdict,
    input logic                      retry_output_end_ready,
    input logic                      output_retry_end_done_valid,
    input logic         [SLOT_W-1:0] output_retry_end_done_slot,
    input logic                      output_retry_rb_ready,
    input logic                      output_retry_rb_fault_valid,
    input logic                      output_retry_rb_fault_begun,

    // upset of one slot's phase register or of the issue state
    input logic [NUM_SLOTS-1:0] upset_phase,
    input logic                 upset_issue
);

  localparam int DECODE_W = STAGE_CNT_W + 1;
  localparam int COUNT_W = STAGE_CNT_W + 2;
  localparam int FIRST_PASS_LIMIT = 3;

  // result sources, the first-pass engine last
  localparam int SOURCES = ENGINES + 1;
  localparam int BF = ENGINES;

  // issue states, as coded in lsh_retry_issue
  localparam logic [3:0] ISSUE_IDLE = 4'b0001;
  localparam logic [3:0] ISSUE_TABLE = 4'b0010;
  localparam logic [3:0] ISSUE_EXPECT = 4'b0100;
  localparam logic [3:0] ISSUE_EMIT = 4'b1000;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic            [SLOT_CNT_W-1:0] retry_regs_bank_use      [2];
  logic                             retry_regs_event_valid;
  lsh_event_t                       retry_regs_event;
  logic                             retry_sched_ready_valid;
  lsh_job_ctx_t                     retry_sched_ready;
  logic                             retry_sched_release_valid;
  logic            [    SLOT_W-1:0] retry_sched_release_slot;
  logic                             retry_sched_stop_valid;
  logic            [    SLOT_W-1:0] retry_sched_stop_slot;
  logic            [    RCMD_W-1:0] m_axis_rcmd_tdata;
  logic                             m_axis_rcmd_tvalid;
  logic                             retry_assembler_expect_valid;
  lsh_expect_t                      retry_assembler_expect;
  logic                             engine_retry_result_valid[ENGINES];
  logic                             retry_engine_result_ready[ENGINES];
  lsh_dec_result_t                  engine_retry_result      [ENGINES];
  logic                             retry_engine_stop_valid;
  lsh_jid_t                         retry_engine_stop_jid;
  logic                             retry_bf_result_ready;
  logic            [   SOURCES-1:0] source_valid;
  logic            [   SOURCES-1:0] source_ready;
  lsh_dec_result_t [   SOURCES-1:0] source_result;
  logic                             retry_output_end_valid;
  lsh_job_end_t                     retry_output_end;
  /* verilator lint_off UNUSEDSIGNAL */
  // No job of the proof enters a rebuild, so no command goes out.
  logic                             retry_output_rb_valid;
  lsh_rb_cmd_t                      retry_output_rb;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign engine_retry_result_valid[e] = engine_result_valid_in[e];
    assign engine_retry_result[e]       = engine_result_in[e];
    assign source_valid[e]              = engine_result_valid_in[e];
    assign source_ready[e]              = retry_engine_result_ready[e];
    assign source_result[e]             = engine_result_in[e];
  end

  assign source_valid[BF]  = bf_result_valid_in;
  assign source_ready[BF]  = retry_bf_result_ready;
  assign source_result[BF] = bf_result_in;

  lsh_retry #(
      .NUM_ENGINES(ENGINES)
  ) u_retry (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_all_tbl_wr_valid       (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr             (regs_all_tbl_wr),
      .regs_retry_watchdog         (regs_retry_watchdog),
      .regs_retry_rebuild_watchdog (regs_retry_rebuild_watchdog),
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
      .bf_retry_result_valid       (bf_result_valid_in),
      .retry_bf_result_ready       (retry_bf_result_ready),
      .bf_retry_result             (bf_result_in),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot),
      .retry_output_rb_valid       (retry_output_rb_valid),
      .retry_output_rb             (retry_output_rb),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun)
  );

  // ===========================================================================
  // Ghost state of every job
  // ===========================================================================

  // Sense data is free, because the slot takes only that of its present
  // epoch and phase. Results, drops and verdicts follow the jobs given out,
  // with free flags and timing.
  logic first_q = 1'b1;
  logic end_fire;

  // The proof script names one upset enable per slot and the bits of the
  // flattened slot_q it loads, slot 0 at the top. The positions are taken
  // from slot_state_t here, and the build stops if they leave those slices.
  localparam int SLOT_BITS = $bits(slot_state_t);
  localparam int PHASE_LSB = phase_lsb();
  localparam int UPSET_WIDTH = 8;
  localparam int UPSET_LSB[4] = '{612, 457, 302, 147};

  function automatic int phase_lsb();
    slot_state_t                 probe;
    logic        [SLOT_BITS-1:0] flat;
    int                          lsb;
    probe       = '0;
    probe.phase = '1;
    flat        = probe;
    lsb         = -1;
    for (int b = SLOT_BITS - 1; b >= 0; b--) begin
      if (flat[b]) begin
        lsb = b;
      end
    end
    if ($countones(flat) != PHASE_W) begin
      lsb = -1;
    end
    return lsb;
  endfunction

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_layout_check
    if (NUM_SLOTS != 4 || PHASE_W != UPSET_WIDTH || PHASE_LSB < 0
        || (NUM_SLOTS - 1 - s) * SLOT_BITS + PHASE_LSB != UPSET_LSB[s]) begin : g_mismatch
      $error(
          "slot %0d phase at bit %0d, retry_jobs.sby loads bits %0d to %0d",
          s,
          (NUM_SLOTS - 1 - s) * SLOT_BITS + PHASE_LSB,
          UPSET_LSB[s] + UPSET_WIDTH - 1,
          UPSET_LSB[s]
      );
    end
  end

  logic upset_slot_0;
  logic upset_slot_1;
  logic upset_slot_2;
  logic upset_slot_3;

  assign upset_slot_0 = upset_phase[0];
  assign upset_slot_1 = upset_phase[1];
  assign upset_slot_2 = upset_phase[2];
  assign upset_slot_3 = upset_phase[3];

  assign end_fire = retry_output_end_valid && retry_output_end_ready;

  logic [NUM_SLOTS-1:0] owned_q;
  logic [NUM_SLOTS-1:0] end_sent_q;
  logic [NUM_SLOTS-1:0] end_taken_q;
  logic [NUM_SLOTS-1:0] record_done_q;
  logic [NUM_SLOTS-1:0] upset_q;
  logic                 upset_issue_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Jobs out with the scheduler and engines, from the ready message to the
  // result or drop, and with the output, from a converged result to its
  // verdict, with the epoch each was given.
  logic            [NUM_SLOTS-1:0] engine_has_q;
  logic            [NUM_SLOTS-1:0] first_has_q;
  logic            [NUM_SLOTS-1:0] stop_sent_q;
  logic            [NUM_SLOTS-1:0] output_has_q;
  logic            [  EPOCH_W-1:0] engine_epoch_q      [NUM_SLOTS];
  logic            [  EPOCH_W-1:0] output_epoch_q      [NUM_SLOTS];
  logic            [  SOURCES-1:0] result_taken;
  logic            [  SOURCES-1:0] result_decoded;
  logic            [  SOURCES-1:0] result_waiting_q;
  lsh_dec_result_t [  SOURCES-1:0] result_waiting_data_q;

  for (genvar e = 0; e < SOURCES; e++) begin : g_result
    assign result_taken[e] = source_valid[e] && source_ready[e];
    assign result_decoded[e] = source_result[e].converged && !source_result[e].stalled
        && !source_result[e].aborted && !source_result[e].fault
        && !source_result[e].parity_error;
  end

  // an engine holds a result that was not taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_waiting_q      <= '0;
      result_waiting_data_q <= '0;
    end else begin
      for (int e = 0; e < SOURCES; e++) begin
        result_waiting_q[e]      <= source_valid[e] && !source_ready[e];
        result_waiting_data_q[e] <= source_result[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_has_q <= '0;
      first_has_q  <= '0;
      stop_sent_q  <= '0;
      output_has_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        engine_epoch_q[s] <= '0;
        output_epoch_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_retry.ready_pick_fire && u_retry.ready_pick_slot == SLOT_W'(s)) begin
          engine_has_q[s]   <= 1'b1;
          first_has_q[s]    <= first_pass_of(u_retry.slot_q[s]);
          stop_sent_q[s]    <= 1'b0;
          engine_epoch_q[s] <= u_retry.slot_q[s].epoch;
        end
        if (u_retry.stop_pick_fire && u_retry.stop_pick_slot == SLOT_W'(s)) begin
          stop_sent_q[s] <= 1'b1;
        end
        if (sched_retry_drop_valid && sched_retry_drop_slot == SLOT_W'(s)) begin
          engine_has_q[s] <= 1'b0;
        end
        for (int e = 0; e < SOURCES; e++) begin
          if (result_taken[e] && source_result[e].jid.slot == SLOT_W'(s)) begin
            engine_has_q[s] <= 1'b0;
            if (result_decoded[e]) begin
              output_has_q[s]   <= 1'b1;
              output_epoch_q[s] <= source_result[e].jid.epoch;
            end
          end
        end
        if (output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_W'(s)) begin
          output_has_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q       <= '0;
      end_sent_q    <= '0;
      end_taken_q   <= '0;
      record_done_q <= '0;
      upset_q       <= '0;
      upset_issue_q <= 1'b0;
    end else begin
      upset_q       <= upset_phase;
      upset_issue_q <= upset_issue;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        // admission and release
        if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s)) begin
          owned_q[s]       <= 1'b1;
          end_sent_q[s]    <= 1'b0;
          end_taken_q[s]   <= 1'b0;
          record_done_q[s] <= 1'b0;
        end
        if (retry_sched_release_valid && retry_sched_release_slot == SLOT_W'(s)) begin
          owned_q[s] <= 1'b0;
        end

        // end, its hand-over and its record
        if (u_retry.end_pick_fire && u_retry.end_pick_slot == SLOT_W'(s)) begin
          end_sent_q[s] <= 1'b1;
        end
        if (end_fire && retry_output_end.jid.slot == SLOT_W'(s)) begin
          end_taken_q[s] <= 1'b1;
        end
        if (output_retry_end_done_valid && output_retry_end_done_slot == SLOT_W'(s)) begin
          record_done_q[s] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Neighbour rules
  // ===========================================================================

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    // the scheduler admits into a slot it has seen released, and the proof
    // runs jobs with rebuild clear
    if (sched_retry_admit_valid) begin
      assume (!owned_q[sched_retry_admit.slot]);
      assume (!sched_retry_admit.desc.rebuild);
    end

    // the output writes one record per job end it took
    if (output_retry_end_done_valid) begin
      assume (end_taken_q[output_retry_end_done_slot]
              && !record_done_q[output_retry_end_done_slot]);
    end

    // An engine returns one result for each job it was given and holds it
    // until it is taken. The scheduler drops only a job it holds after a
    // stop for it. The output gives one verdict for each converged decode.
    // The first-pass engine decodes only the jobs handed out for a first
    // pass, and the min-sum engines only the others.
    for (int e = 0; e < SOURCES; e++) begin
      if (source_valid[e]) begin
        assume (engine_has_q[source_result[e].jid.slot]
                && source_result[e].jid.epoch == engine_epoch_q[source_result[e].jid.slot]);
        assume (first_has_q[source_result[e].jid.slot] == (e == BF));
      end
      if (result_waiting_q[e]) begin
        assume (source_valid[e] && source_result[e] == result_waiting_data_q[e]);
      end
      for (int f = e + 1; f < SOURCES; f++) begin
        if (source_valid[e] && source_valid[f]) begin
          assume (source_result[e].jid.slot != source_result[f].jid.slot);
        end
      end
      if (sched_retry_drop_valid && source_valid[e]) begin
        assume (source_result[e].jid.slot != sched_retry_drop_slot);
      end
    end
    if (bf_result_valid_in) begin
      assume (!bf_result_in.stalled);
    end
    if (sched_retry_drop_valid) begin
      assume (engine_has_q[sched_retry_drop_slot] && stop_sent_q[sched_retry_drop_slot]);
    end

    // a read returns only after its command went out
    if (assembler_retry_pkt_valid && assembler_retry_pkt.jid.slot == u_retry.u_issue.issue_slot_q
        && assembler_retry_pkt.jid.epoch == u_retry.u_issue.issue_epoch_q) begin
      assume (u_retry.u_issue.issue_state_q != ISSUE_EXPECT);
      assume (u_retry.slot_q[assembler_retry_pkt.jid.slot].outstanding
              > READS_W'($countones(u_retry.u_issue.issue_unsent_q)));
    end
    if (assembler_retry_done_valid
        && assembler_retry_done.jid.slot == u_retry.u_issue.issue_slot_q
        && assembler_retry_done.jid.epoch == u_retry.u_issue.issue_epoch_q) begin
      assume (u_retry.u_issue.issue_state_q != ISSUE_EXPECT
              && u_retry.u_issue.issue_unsent_q == '0);
    end
    if (output_retry_verdict_valid) begin
      assume (output_has_q[output_retry_verdict.jid.slot]
              && output_retry_verdict.jid.epoch == output_epoch_q[output_retry_verdict.jid.slot]);
    end

    // an upset leaves an illegal phase in one slot or in the issue state
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (upset_q[s]) begin
        assume ($countones(u_retry.slot_q[s].phase) != 1);
      end
    end
    if (upset_issue_q) begin
      assume ($countones(u_retry.u_issue.issue_state_q) != 1);
    end
    assume ($countones({upset_phase, upset_issue}) <= 1);
    if (!rst_n) begin
      assume (upset_phase == '0 && !upset_issue);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [STAGE_CNT_W-1:0] stage_limit[NUM_SLOTS];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      stage_limit[s] = (u_retry.slot_q[s].length == '0) ? STAGE_CNT_W'(1) : u_retry.slot_q[s].length;
    end
  end

  // Hand-outs and stage starts of the job in each slot, for the walk and
  // for the first pass
  logic [COUNT_W-1:0] walk_handout_count_q [NUM_SLOTS];
  logic [COUNT_W-1:0] walk_start_count_q   [NUM_SLOTS];
  logic [COUNT_W-1:0] first_handout_count_q[NUM_SLOTS];
  logic [COUNT_W-1:0] first_start_count_q  [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] first_pass_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_job_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        walk_handout_count_q[s]  <= '0;
        walk_start_count_q[s]    <= '0;
        first_handout_count_q[s] <= '0;
        first_start_count_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s)) begin
          first_pass_job_q[s]      <= sched_retry_admit.desc.opcode == DESC_OP_FIRST_PASS;
          walk_handout_count_q[s]  <= '0;
          walk_start_count_q[s]    <= '0;
          first_handout_count_q[s] <= '0;
          first_start_count_q[s]   <= '0;
        end else if (first_pass_of(u_retry.slot_q[s])) begin
          if (u_retry.ready_pick_fire && u_retry.ready_pick_slot == SLOT_W'(s)) begin
            first_handout_count_q[s] <= first_handout_count_q[s] + 1'b1;
          end
          if (u_retry.issue_pick_valid && u_retry.issue_pick_slot == SLOT_W'(s)) begin
            first_start_count_q[s] <= first_start_count_q[s] + 1'b1;
          end
        end else begin
          if (u_retry.ready_pick_fire && u_retry.ready_pick_slot == SLOT_W'(s)) begin
            walk_handout_count_q[s] <= walk_handout_count_q[s] + 1'b1;
          end
          if (u_retry.issue_pick_valid && u_retry.issue_pick_slot == SLOT_W'(s)) begin
            walk_start_count_q[s] <= walk_start_count_q[s] + 1'b1;
          end
        end
      end
    end
  end

  // Each repeat is paid for by the parity or fault mark it set, and a job
  // that ends early owes one hand-out or stage that was never counted. The
  // recovery phase has set the fault mark before its hand-out comes back.
  // The marks are shared by the first pass and the walk.
  logic [  COUNT_W-1:0] marks        [NUM_SLOTS];
  logic [  COUNT_W-1:0] walk_budget  [NUM_SLOTS];
  logic [  COUNT_W-1:0] first_budget [NUM_SLOTS];
  logic [  COUNT_W-1:0] handout_count[NUM_SLOTS];
  logic [  COUNT_W-1:0] start_count  [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] ended_early;
  logic [NUM_SLOTS-1:0] stage_open;
  logic [NUM_SLOTS-1:0] recovering;
  logic [NUM_SLOTS-1:0] in_first;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      in_first[s] = first_pass_of(u_retry.slot_q[s]);
      ended_early[s] = u_retry.slot_q[s].ended
          && DECODE_W'(u_retry.slot_q[s].decodes) < DECODE_W'(stage_limit[s]);
      marks[s] = COUNT_W'(u_retry.slot_q[s].parity_seen) + COUNT_W'(u_retry.slot_q[s].fault_seen);
      walk_budget[s] = COUNT_W'(u_retry.slot_q[s].decodes) + marks[s] + COUNT_W'(ended_early[s]);
      first_budget[s] = COUNT_W'(u_retry.slot_q[s].fp_ran) + marks[s]
          + COUNT_W'(u_retry.slot_q[s].ended && !u_retry.slot_q[s].fp_ran);
      handout_count[s] = walk_handout_count_q[s] + first_handout_count_q[s];
      start_count[s] = walk_start_count_q[s] + first_start_count_q[s];
      recovering[s] = u_retry.slot_q[s].phase == PH_RECOVER;
      stage_open[s] = !u_retry.slot_q[s].ended && !u_retry.slot_q[s].output_held
          && u_retry.slot_q[s].phase != PH_START && u_retry.slot_q[s].phase != PH_VERDICT
          && u_retry.slot_q[s].phase != PH_ENDED && u_retry.slot_q[s].phase != PH_IDLE
          && !recovering[s];
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      // The proof upsets no first-pass flag, so its copies always agree.
      // This holds the induction to the states that the flag check allows.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (u_retry.slot_q[s].first_pass_copy == {2{u_retry.slot_q[s].first_pass}});
      end

      // a slot is released once per job, after its end was handed over and
      // its record written, with no read of it in flight
      if (retry_sched_release_valid) begin
        assert (owned_q[retry_sched_release_slot]);
      end
      if (u_retry.release_pick_valid) begin
        assert (end_sent_q[u_retry.release_pick_slot] && end_taken_q[u_retry.release_pick_slot]
                && record_done_q[u_retry.release_pick_slot]);
        assert (u_retry.slot_q[u_retry.release_pick_slot].outstanding == '0);
        assert (!(retry_sched_release_valid
                  && retry_sched_release_slot == u_retry.release_pick_slot));
      end

      // every job ends once, and its end is handed over once
      if (u_retry.end_pick_fire) begin
        assert (owned_q[u_retry.end_pick_slot] && !end_sent_q[u_retry.end_pick_slot]);
      end
      if (end_fire) begin
        assert (end_sent_q[retry_output_end.jid.slot] && !end_taken_q[retry_output_end.jid.slot]);
      end

      for (int s = 0; s < NUM_SLOTS; s++) begin
        // a job in hand is never dropped without its end
        if (owned_q[s] && ($countones(u_retry.slot_q[s].phase) == 1)) begin
          assert (u_retry.slot_q[s].phase != PH_IDLE
                  || (retry_sched_release_valid && retry_sched_release_slot == SLOT_W'(s)));
        end

        // one counted decode per stage of the table, across upsets
        if (owned_q[s]) begin
          assert (DECODE_W'(u_retry.slot_q[s].decodes) <= DECODE_W'(stage_limit[s]));
        end

        // stalled decodes are counted among the decodes
        assert (u_retry.slot_q[s].stalls <= u_retry.slot_q[s].decodes);

        // at most two repeats on top, one for a parity error and one for a
        // control or engine fault, and one counted first-pass decode
        if (owned_q[s]) begin
          assert (walk_handout_count_q[s] <= COUNT_W'(stage_limit[s]) + COUNT_W'(2));
          assert (walk_start_count_q[s] <= COUNT_W'(stage_limit[s]) + COUNT_W'(2));
          assert (first_handout_count_q[s] <= COUNT_W'(FIRST_PASS_LIMIT));
          assert (first_start_count_q[s] <= COUNT_W'(FIRST_PASS_LIMIT));
          assert (handout_count[s] <= COUNT_W'(stage_limit[s]) + COUNT_W'(2)
                  + COUNT_W'(u_retry.slot_q[s].fp_ran));
          assert (start_count[s] <= COUNT_W'(stage_limit[s]) + COUNT_W'(2)
                  + COUNT_W'(u_retry.slot_q[s].fp_ran));
        end
      end

      // No slot leaves the walk for a rebuild, and the accumulator stays free.
      assert (!u_retry.owner.valid && !u_retry.retry_output_rb_valid);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (u_retry.slot_q[s].rb_state == RBS_NONE && !u_retry.slot_q[s].rb_restart
                && !u_retry.slot_q[s].rb_own_pending && !u_retry.slot_q[s].rb_entered
                && !u_retry.slot_q[s].rb_restarted);
        if (u_retry.slot_q[s].owned) begin
          assert (!u_retry.slot_q[s].rebuild);
        end
      end

      // ghost state against the slot state, for the induction
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_retry.slot_q[s].owned) begin
          assert (walk_handout_count_q[s] + COUNT_W'(recovering[s] && !in_first[s])
                  <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].engine_held && !in_first[s]));
          assert (walk_start_count_q[s]
                  <= walk_budget[s] + COUNT_W'(stage_open[s] && !in_first[s]));
          assert (first_handout_count_q[s] + COUNT_W'(recovering[s] && in_first[s])
                  <= first_budget[s] + COUNT_W'(u_retry.slot_q[s].engine_held && in_first[s]));
          assert (first_start_count_q[s]
                  <= first_budget[s] + COUNT_W'(stage_open[s] && in_first[s]));
          assert (handout_count[s] + COUNT_W'(recovering[s])
                  <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].fp_ran)
                     + COUNT_W'(u_retry.slot_q[s].engine_held));
          assert (start_count[s] <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].fp_ran)
                  + COUNT_W'(stage_open[s]));

          // first-pass state of the job
          if (!first_pass_job_q[s]) begin
            assert (!in_first[s] && !u_retry.slot_q[s].fp_ran && first_handout_count_q[s] == '0
                    && first_start_count_q[s] == '0);
          end
          if (in_first[s]) begin
            assert (u_retry.slot_q[s].decodes == '0 && walk_handout_count_q[s] == '0
                    && walk_start_count_q[s] == '0);
            if (!u_retry.slot_q[s].ended) begin
              assert (u_retry.slot_q[s].fp_ran == u_retry.slot_q[s].output_held);
            end
          end
          if (u_retry.slot_q[s].engine_held) begin
            assert (first_has_q[s] == in_first[s]);
          end
          if (u_retry.slot_q[s].fp_decoded) begin
            assert (u_retry.slot_q[s].fp_ran && u_retry.slot_q[s].ended);
          end
        end
        assert (engine_has_q[s] == u_retry.slot_q[s].engine_held);
        assert (output_has_q[s] == u_retry.slot_q[s].output_held);
        assert (stop_sent_q[s] == u_retry.slot_q[s].stop_sent || !engine_has_q[s]);
        assert (owned_q[s] == (u_retry.slot_q[s].owned
                || (retry_sched_release_valid && retry_sched_release_slot == SLOT_W'(s))));
        if (u_retry.slot_q[s].owned) begin
          assert (end_sent_q[s] == (u_retry.slot_q[s].ended && !u_retry.slot_q[s].end_pending));
          assert (record_done_q[s] == u_retry.slot_q[s].record_done);
          if (u_retry.slot_q[s].end_pending) begin
            assert (u_retry.slot_q[s].ended);
          end
          if ($countones(u_retry.slot_q[s].phase) == 1) begin
            assert (u_retry.slot_q[s].phase != PH_IDLE);
          end
          if (!u_retry.slot_q[s].ended && !u_retry.slot_q[s].output_held) begin
            assert (DECODE_W'(u_retry.slot_q[s].decodes) < DECODE_W'(stage_limit[s]));
          end
          if (u_retry.slot_q[s].phase == PH_VERDICT) begin
            assert (u_retry.slot_q[s].output_held);
          end
          if (u_retry.slot_q[s].ended) begin
            assert (!u_retry.slot_q[s].engine_held && !u_retry.slot_q[s].output_held);
          end
          if (u_retry.slot_q[s].engine_held) begin
            assert (!u_retry.slot_q[s].output_held && !u_retry.slot_q[s].ready_pending);
            assert (u_retry.slot_q[s].epoch == engine_epoch_q[s]);
            assert (u_retry.slot_q[s].phase == PH_QUEUED || u_retry.slot_q[s].phase == PH_RECOVER
                    || ($countones(u_retry.slot_q[s].phase) != 1));
            if (stop_sent_q[s]) begin
              assert (u_retry.slot_q[s].stop_pending || u_retry.slot_q[s].phase != PH_QUEUED);
            end
          end
          if (u_retry.slot_q[s].output_held) begin
            assert (u_retry.slot_q[s].epoch == output_epoch_q[s]);
          end
          if (u_retry.slot_q[s].output_held) begin
            assert (u_retry.slot_q[s].phase == PH_VERDICT
                    || ($countones(u_retry.slot_q[s].phase) != 1));
          end
          if (u_retry.slot_q[s].ended && ($countones(u_retry.slot_q[s].phase) == 1)) begin
            assert (u_retry.slot_q[s].phase == PH_ENDED);
          end
          if (u_retry.slot_q[s].record_done) begin
            assert (u_retry.slot_q[s].ended && !u_retry.slot_q[s].end_pending);
          end
        end else begin
          assert (!u_retry.slot_q[s].end_pending && !u_retry.slot_q[s].ended);
          assert (!u_retry.slot_q[s].engine_held && !u_retry.slot_q[s].output_held);
          if ($countones(u_retry.slot_q[s].phase) == 1) begin
            assert (u_retry.slot_q[s].phase == PH_IDLE);
          end
        end
        if (end_taken_q[s]) begin
          assert (end_sent_q[s]);
        end
        if (!owned_q[s]) begin
          assert (end_sent_q[s] == end_taken_q[s] && end_taken_q[s] == record_done_q[s]);
        end
        if (record_done_q[s]) begin
          assert (end_taken_q[s]);
        end
      end
      if (retry_output_end_valid) begin
        assert (u_retry.slot_q[retry_output_end.jid.slot].owned);
        assert (end_sent_q[retry_output_end.jid.slot]);
        assert (!end_taken_q[retry_output_end.jid.slot]);
        assert (!record_done_q[retry_output_end.jid.slot]);
      end

      // the issue sequence against the slot it serves
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!u_retry.slot_q[s].owned) begin
          assert (u_retry.slot_q[s].outstanding == '0);
        end
        if (u_retry.slot_q[s].phase == PH_ISSUE) begin
          assert (u_retry.u_issue.issue_slot_q == SLOT_W'(s)
                  && (u_retry.u_issue.issue_state_q == ISSUE_TABLE
                      || u_retry.u_issue.issue_state_q == ISSUE_EXPECT
                      || $countones(u_retry.u_issue.issue_state_q) != 1));
        end
      end
      if (u_retry.u_issue.issue_state_q == ISSUE_TABLE) begin
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].owned
                && !u_retry.slot_q[u_retry.u_issue.issue_slot_q].ended);
      end
      if (u_retry.u_issue.issue_state_q == ISSUE_EXPECT) begin
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].owned
                && !u_retry.slot_q[u_retry.u_issue.issue_slot_q].record_done);
      end
      if (u_retry.u_issue.issue_state_q == ISSUE_EMIT) begin
        assert (u_retry.u_issue.issue_strobe_q <= u_retry.u_issue.issue_last_strobe_q);
        for (int k = 0; k < MASK_W; k++) begin
          assert (u_retry.u_issue.issue_unsent_q[k]
                  == (k >= int'(u_retry.u_issue.issue_strobe_q)
                      && k <= int'(u_retry.u_issue.issue_last_strobe_q)));
        end
      end
      if (u_retry.u_issue.issue_state_q == ISSUE_IDLE
          || u_retry.u_issue.issue_state_q == ISSUE_TABLE
          || u_retry.u_issue.issue_state_q == ISSUE_EXPECT) begin
        assert (u_retry.u_issue.issue_unsent_q == '0);
      end
      if (u_retry.u_issue.issue_state_q == ISSUE_TABLE
          || u_retry.u_issue.issue_state_q == ISSUE_EXPECT) begin
        assert (u_retry.u_issue.issue_epoch_q
                == u_retry.slot_q[u_retry.u_issue.issue_slot_q].epoch + 1'b1);
      end
      if (u_retry.u_issue.issue_unsent_q != '0) begin
        assert (u_retry.u_issue.issue_epoch_q
                == u_retry.slot_q[u_retry.u_issue.issue_slot_q].epoch);
        assert (!u_retry.slot_q[u_retry.u_issue.issue_slot_q].engine_held
                && !u_retry.slot_q[u_retry.u_issue.issue_slot_q].output_held);
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_SENSE
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_START
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_ENDED
                || $countones(u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase) != 1);
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].owned
                && u_retry.slot_q[u_retry.u_issue.issue_slot_q].outstanding
                   >= READS_W'($countones(u_retry.u_issue.issue_unsent_q)));
      end

      // no stage and no decode starts for a stopped job
      if (u_retry.issue_pick_valid) begin
        assert (!u_retry.slot_q[u_retry.issue_pick_slot].stop_pending);
      end
      if (u_retry.ready_pick_fire) begin
        assert (!u_retry.slot_q[u_retry.ready_pick_slot].stop_pending);
      end

      // stages start and jobs are handed out only for live jobs
      if (u_retry.issue_pick_valid) begin
        assert (u_retry.slot_q[u_retry.issue_pick_slot].owned
                && !u_retry.slot_q[u_retry.issue_pick_slot].ended
                && u_retry.slot_q[u_retry.issue_pick_slot].phase == PH_START);
      end
      if (u_retry.ready_pick_fire) begin
        assert (u_retry.slot_q[u_retry.ready_pick_slot].owned
                && !u_retry.slot_q[u_retry.ready_pick_slot].ended
                && !u_retry.slot_q[u_retry.ready_pick_slot].engine_held);
      end
    end
  end

endmodule

// =============================================================================
// lsh_retry_formal.sv : proof harness of job ends, bounds and rebuilds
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
  logic            [     TID_W-1:0] m_axis_rcmd_tid;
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
  logic                             retry_output_rb_valid;
  lsh_rb_cmd_t                      retry_output_rb;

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
      .m_axis_rcmd_tid             (m_axis_rcmd_tid),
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
  localparam int UPSET_LSB[4] = '{656, 490, 324, 158};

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

  logic [NUM_SLOTS-1:0] owner_here;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owner_here[s] = u_retry.owner.valid && u_retry.owner.slot == SLOT_W'(s);
    end
  end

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
  logic            [  SOURCES-1:0] result_clean;
  logic            [  SOURCES-1:0] result_waiting_q;
  lsh_dec_result_t [  SOURCES-1:0] result_waiting_data_q;

  for (genvar e = 0; e < SOURCES; e++) begin : g_result
    assign result_taken[e] = source_valid[e] && source_ready[e];
    assign result_clean[e] = !source_result[e].aborted && !source_result[e].fault
        && !source_result[e].parity_error;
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

        // The final pass goes to the output with the owner's epoch, and an
        // output fault drops the owner's pass with no verdict.
        if (u_retry.rebuild_step.final_sent && owner_here[s]) begin
          output_has_q[s]   <= 1'b1;
          output_epoch_q[s] <= u_retry.slot_q[s].epoch;
        end
        if (output_retry_rb_fault_valid && owner_here[s]) begin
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
  // Ghost state of rebuilds
  // ===========================================================================

  localparam int MEMBER_COUNT_W = STRIPE_ENTRY_W + 1;
  localparam int WALKS_W = MEMBER_COUNT_W + 1;
  localparam int MEMBER_DECODES_W = RB_DECODES_W + 1;
  localparam int PRODUCT_W = MEMBER_DECODES_W + 3;
  localparam int CHECK_LATENCY = 3;
  localparam int GRANT_LATENCY = 3;

  logic                 check_done_valid;
  logic [   SLOT_W-1:0] check_done_slot;
  logic                 check_read;
  logic [NUM_SLOTS-1:0] member_start;
  logic [NUM_SLOTS-1:0] own_sent;
  logic [NUM_SLOTS-1:0] member_counted;
  logic                 rb_command_fire;

  assign check_done_valid = u_retry.u_rebuild.stripe_check_done_valid;
  assign check_done_slot  = u_retry.u_rebuild.stripe_check_done_slot;
  assign check_read       = u_retry.rebuild_step.check_fire;
  assign rb_command_fire  = retry_output_rb_valid && output_retry_rb_ready;

  // A member decode is counted for each clean result of a member stage.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      member_start[s]   = u_retry.rebuild_step.member_start && owner_here[s];
      own_sent[s]       = u_retry.rebuild_step.own_sent && owner_here[s];
      member_counted[s] = 1'b0;
      for (int e = 0; e < SOURCES; e++) begin
        if (result_taken[e] && source_result[e].jid.slot == SLOT_W'(s) && result_clean[e]
            && u_retry.slot_q[s].rb_state == RBS_MEMBER) begin
          member_counted[s] = 1'b1;
        end
      end
    end
  end

  // Map answer, owner commands, member walks and member decodes of each job
  logic [       NUM_SLOTS-1:0] rebuild_job_q;
  logic [       NUM_SLOTS-1:0] check_known_q;
  logic [       NUM_SLOTS-1:0] check_usable_q;
  logic [  STRIPE_ENTRIES-1:0] check_members_q      [NUM_SLOTS];
  logic [                 1:0] own_count_q          [NUM_SLOTS];
  logic [         WALKS_W-1:0] walks_q              [NUM_SLOTS];
  logic [         WALKS_W-1:0] pass_walks_q         [NUM_SLOTS];
  logic [MEMBER_DECODES_W-1:0] member_decodes_q     [NUM_SLOTS];
  logic [        DECODE_W-1:0] walk_member_decodes_q[NUM_SLOTS];
  logic [       NUM_SLOTS-1:0] final_has_q;
  logic [       NUM_SLOTS-1:0] granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_job_q  <= '0;
      check_known_q  <= '0;
      check_usable_q <= '0;
      final_has_q    <= '0;
      granted_q      <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        check_members_q[s]       <= '0;
        own_count_q[s]           <= '0;
        walks_q[s]               <= '0;
        pass_walks_q[s]          <= '0;
        member_decodes_q[s]      <= '0;
        walk_member_decodes_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (sched_retry_admit_valid && sched_retry_admit.slot == SLOT_W'(s)) begin
          rebuild_job_q[s]         <= sched_retry_admit.desc.rebuild;
          check_known_q[s]         <= 1'b0;
          check_usable_q[s]        <= 1'b0;
          check_members_q[s]       <= '0;
          own_count_q[s]           <= '0;
          walks_q[s]               <= '0;
          pass_walks_q[s]          <= '0;
          member_decodes_q[s]      <= '0;
          walk_member_decodes_q[s] <= '0;
          final_has_q[s]           <= 1'b0;
          granted_q[s]             <= 1'b0;
        end else begin
          if (u_retry.rebuild_step.grant_fire && u_retry.rebuild_step.grant_slot == SLOT_W'(s)) begin
            granted_q[s] <= 1'b1;
          end

          // first map answer
          if (check_done_valid && check_done_slot == SLOT_W'(s) && !check_known_q[s]) begin
            check_known_q[s]   <= 1'b1;
            check_usable_q[s]  <= u_retry.u_rebuild.stripe_check_done_usable;
            check_members_q[s] <= u_retry.u_rebuild.stripe_check_done_members;
          end

          // passes and member walks
          if (own_sent[s]) begin
            own_count_q[s]  <= own_count_q[s] + 1'b1;
            pass_walks_q[s] <= '0;
          end
          if (member_start[s]) begin
            walks_q[s]               <= walks_q[s] + 1'b1;
            pass_walks_q[s]          <= pass_walks_q[s] + 1'b1;
            walk_member_decodes_q[s] <= '0;
          end
          if (member_counted[s]) begin
            member_decodes_q[s]      <= member_decodes_q[s] + 1'b1;
            walk_member_decodes_q[s] <= walk_member_decodes_q[s] + 1'b1;
          end

          // final pass with the output
          if (u_retry.rebuild_step.final_sent && owner_here[s]) begin
            final_has_q[s] <= 1'b1;
          end
          if ((output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_W'(s))
              || (output_retry_rb_fault_valid && owner_here[s])) begin
            final_has_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Map checks in flight, from the job-table read to the answer
  logic [CHECK_LATENCY-1:0] check_valid_q;
  logic [       SLOT_W-1:0] check_slot_q [CHECK_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= '0;
      for (int k = 0; k < CHECK_LATENCY; k++) begin
        check_slot_q[k] <= '0;
      end
    end else begin
      check_valid_q   <= {check_valid_q[CHECK_LATENCY-2:0], check_read};
      check_slot_q[0] <= u_retry.rebuild_step.check_slot;
      for (int k = 1; k < CHECK_LATENCY; k++) begin
        check_slot_q[k] <= check_slot_q[k-1];
      end
    end
  end

  // Waiting slots and a free accumulator over the grant latency
  logic                     accumulator_free;
  logic [GRANT_LATENCY-1:0] free_history_q;
  logic [    NUM_SLOTS-1:0] wait_history_q[GRANT_LATENCY];

  assign accumulator_free = !u_retry.owner.valid && !retry_output_rb_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_history_q <= '0;
      for (int k = 0; k < GRANT_LATENCY; k++) begin
        wait_history_q[k] <= '0;
      end
    end else begin
      free_history_q    <= {free_history_q[GRANT_LATENCY-2:0], accumulator_free};
      wait_history_q[0] <= u_retry.u_rebuild.stripe_wait_mask;
      for (int k = 1; k < GRANT_LATENCY; k++) begin
        wait_history_q[k] <= wait_history_q[k-1];
      end
    end
  end

  // Accumulator as the output sees it, from the owner command to the release
  logic              accumulator_held_q;
  logic [SLOT_W-1:0] accumulator_slot_q;
  logic              command_wait_q;
  lsh_rb_cmd_t       command_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_held_q <= 1'b0;
      accumulator_slot_q <= '0;
      command_wait_q     <= 1'b0;
      command_last_q     <= '0;
    end else begin
      if (rb_command_fire && retry_output_rb.op == RB_OWN) begin
        accumulator_held_q <= 1'b1;
        accumulator_slot_q <= retry_output_rb.jid.slot;
      end else if (rb_command_fire && retry_output_rb.op == RB_RELEASE) begin
        accumulator_held_q <= 1'b0;
      end
      command_wait_q <= retry_output_rb_valid && !output_retry_rb_ready;
      command_last_q <= retry_output_rb;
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

    // The registers take retry table lengths of 1 to 16 only.
    if (regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_RETRY_LEN) begin
      assume (regs_all_tbl_wr.data[STAGE_CNT_W-1:0] != '0
              && regs_all_tbl_wr.data[STAGE_CNT_W-1:0] <= STAGE_CNT_W'(MAX_STAGES));
    end

    // the scheduler admits into a slot it has seen released
    if (sched_retry_admit_valid) begin
      assume (!owned_q[sched_retry_admit.slot]);
    end

    // The map check reads a free map. Its answer is the same for every check
    // of one job, as the map and the job's die do not change, and a usable
    // map has a member other than the job's own entry.
    if (check_done_valid && u_retry.u_rebuild.stripe_check_done_usable) begin
      assume (u_retry.u_rebuild.stripe_check_done_members != '0
              && u_retry.u_rebuild.stripe_check_done_members != '1);
    end
    if (check_done_valid && check_known_q[check_done_slot]) begin
      assume (u_retry.u_rebuild.stripe_check_done_usable == check_usable_q[check_done_slot]
              && u_retry.u_rebuild.stripe_check_done_members == check_members_q[check_done_slot]);
    end

    // A fault after the final write began comes only while the output holds
    // the owner's final pass.
    if (output_retry_rb_fault_begun) begin
      assume (output_retry_rb_fault_valid && u_retry.owner.valid
              && final_has_q[u_retry.owner.slot]);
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
        end else if (!u_retry.slot_q[s].rb_entered) begin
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
  logic [NUM_SLOTS-1:0] in_walk;
  logic [NUM_SLOTS-1:0] before_rebuild;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      in_first[s] = first_pass_of(u_retry.slot_q[s]);
      before_rebuild[s] = !u_retry.slot_q[s].rb_entered;
      in_walk[s] = !in_first[s] && before_rebuild[s];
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

      // ghost state against the slot state, for the induction
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_retry.slot_q[s].owned) begin
          assert (walk_handout_count_q[s] + COUNT_W'(recovering[s] && in_walk[s])
                  <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].engine_held && in_walk[s]));
          assert (walk_start_count_q[s]
                  <= walk_budget[s] + COUNT_W'(stage_open[s] && in_walk[s]));
          assert (first_handout_count_q[s] + COUNT_W'(recovering[s] && in_first[s])
                  <= first_budget[s] + COUNT_W'(u_retry.slot_q[s].engine_held && in_first[s]));
          assert (first_start_count_q[s]
                  <= first_budget[s] + COUNT_W'(stage_open[s] && in_first[s]));
          assert (handout_count[s] + COUNT_W'(recovering[s] && before_rebuild[s])
                  <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].fp_ran)
                     + COUNT_W'(u_retry.slot_q[s].engine_held && before_rebuild[s]));
          assert (start_count[s] <= walk_budget[s] + COUNT_W'(u_retry.slot_q[s].fp_ran)
                  + COUNT_W'(stage_open[s] && before_rebuild[s]));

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
          if (!u_retry.slot_q[s].ended && !u_retry.slot_q[s].output_held && before_rebuild[s]) begin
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
              assert (u_retry.slot_q[s].stop_pending || u_retry.slot_q[s].rb_restart
                      || u_retry.slot_q[s].phase != PH_QUEUED);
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
      if (u_retry.u_issue.issue_state_q == ISSUE_TABLE
          || u_retry.u_issue.issue_state_q == ISSUE_EXPECT) begin
        assert (!u_retry.slot_q[u_retry.u_issue.issue_slot_q].engine_held
                && !u_retry.slot_q[u_retry.u_issue.issue_slot_q].output_held);
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_ISSUE
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_START
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase == PH_ENDED
                || $countones(u_retry.slot_q[u_retry.u_issue.issue_slot_q].phase) != 1);
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_NONE
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_SETUP
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_MEMBER);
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
                == sense_epoch_of(u_retry.slot_q[u_retry.u_issue.issue_slot_q]) + 1'b1);
      end
      if (u_retry.u_issue.issue_unsent_q != '0) begin
        assert (u_retry.u_issue.issue_epoch_q
                == sense_epoch_of(u_retry.slot_q[u_retry.u_issue.issue_slot_q]));
        assert (u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_NONE
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_SETUP
                || u_retry.slot_q[u_retry.u_issue.issue_slot_q].rb_state == RBS_MEMBER);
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

  // ===========================================================================
  // Rebuild properties
  // ===========================================================================

  localparam int BOUND_W = PRODUCT_W;

  logic [      NUM_SLOTS-1:0] owner_state;
  logic [      NUM_SLOTS-1:0] parked;
  logic [      NUM_SLOTS-1:0] check_in_flight;
  logic [ MEMBER_COUNT_W-1:0] member_count     [NUM_SLOTS];
  logic [        BOUND_W-1:0] walk_limit       [NUM_SLOTS];
  logic [        BOUND_W-1:0] decode_limit     [NUM_SLOTS];
  logic [        BOUND_W-1:0] walks_decodes    [NUM_SLOTS];
  logic [        BOUND_W-1:0] pass_limit       [NUM_SLOTS];
  logic [ MEMBER_COUNT_W-1:0] remaining_count;
  logic [STRIPE_ENTRIES-1:0]  owner_members;
  slot_state_t                owner_slot;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owner_state[s] = u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended
          && (u_retry.slot_q[s].rb_state == RBS_SETUP || u_retry.slot_q[s].rb_state == RBS_MEMBER
              || u_retry.slot_q[s].rb_state == RBS_FINAL);
      parked[s] = u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended
          && (u_retry.slot_q[s].rb_state == RBS_CHECK || u_retry.slot_q[s].rb_state == RBS_WAIT);
      check_in_flight[s] = 1'b0;
      for (int k = 0; k < CHECK_LATENCY; k++) begin
        if (check_valid_q[k] && check_slot_q[k] == SLOT_W'(s)) begin
          check_in_flight[s] = 1'b1;
        end
      end
      member_count[s] = MEMBER_COUNT_W'($countones(check_members_q[s]));
      walk_limit[s] = BOUND_W'(2) * BOUND_W'(member_count[s]);
      decode_limit[s] = BOUND_W'(2) * BOUND_W'(stage_limit[s]) * BOUND_W'(member_count[s]);
      walks_decodes[s] = BOUND_W'(stage_limit[s]) * BOUND_W'(walks_q[s]);
      pass_limit[s] = (own_count_q[s] == '0) ? '0
          : BOUND_W'(own_count_q[s] - 1'b1) * BOUND_W'(member_count[s]) + BOUND_W'(pass_walks_q[s]);
    end
    owner_slot = u_retry.slot_q[u_retry.owner.slot];
    owner_members = check_members_q[u_retry.owner.slot];
    remaining_count = MEMBER_COUNT_W'($countones(u_retry.u_rebuild.remaining_q));
  end

  always_comb begin
    if (rst_n && !first_q) begin
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < NUM_PAGE_TYPES; p++) begin
          assert (u_retry.length_q[b][p] != '0
                  && u_retry.length_q[b][p] <= STAGE_CNT_W'(MAX_STAGES));
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert ($countones(u_retry.slot_q[s].rb_state) == 1);
        if (u_retry.slot_q[s].owned) begin
          assert (u_retry.slot_q[s].length != '0
                  && u_retry.slot_q[s].length <= STAGE_CNT_W'(MAX_STAGES));
        end

        // only jobs with rebuild set enter a rebuild, and only after the walk
        if (u_retry.slot_q[s].owned) begin
          assert (u_retry.slot_q[s].rebuild == rebuild_job_q[s]);
          if (!rebuild_job_q[s]) begin
            assert (u_retry.slot_q[s].rb_state == RBS_NONE && !u_retry.slot_q[s].rb_entered
                    && !owner_here[s] && walks_q[s] == '0 && member_decodes_q[s] == '0);
          end
          if (!u_retry.slot_q[s].ended) begin
            assert ((u_retry.slot_q[s].rb_state == RBS_NONE) == before_rebuild[s]);
          end
          if (!before_rebuild[s]) begin
            assert (DECODE_W'(u_retry.slot_q[s].decodes) == DECODE_W'(stage_limit[s])
                    && !in_first[s]);
          end
        end
        // Owner steps come only after the grant.
        if (owned_q[s] && !granted_q[s]) begin
          assert (!u_retry.slot_q[s].rb_own_pending && !u_retry.slot_q[s].rb_restart
                  && !u_retry.slot_q[s].rb_restarted && !owner_here[s] && !final_has_q[s]
                  && own_count_q[s] == '0 && walks_q[s] == '0 && pass_walks_q[s] == '0
                  && member_decodes_q[s] == '0 && walk_member_decodes_q[s] == '0);
        end
        if (check_known_q[s] && check_usable_q[s]) begin
          assert (check_members_q[s] != '0 && check_members_q[s] != '1);
        end
        if (owned_q[s] && granted_q[s]) begin
          assert (!before_rebuild[s] && check_known_q[s] && check_usable_q[s]);
          assert (u_retry.slot_q[s].rb_state == RBS_SETUP || u_retry.slot_q[s].rb_state == RBS_MEMBER
                  || u_retry.slot_q[s].rb_state == RBS_FINAL);
          assert (owner_here[s] == !end_sent_q[s]);
          assert (own_count_q[s] != '0 || u_retry.slot_q[s].rb_own_pending);
        end
        if (owned_q[s] && !granted_q[s]) begin
          assert (u_retry.slot_q[s].rb_state == RBS_NONE || u_retry.slot_q[s].rb_state == RBS_CHECK
                  || u_retry.slot_q[s].rb_state == RBS_WAIT);
        end
        if (parked[s]) begin
          assert (!granted_q[s]);
        end

        // one owner of the accumulator, a job in flight
        if (owner_state[s]) begin
          assert (owner_here[s]);
        end
        if (owner_here[s]) begin
          assert (owned_q[s] && !end_sent_q[s] && !before_rebuild[s]);
          assert (owner_state[s] || (u_retry.slot_q[s].ended && u_retry.slot_q[s].end_pending));
          assert (WALKS_W'(u_retry.owner.members) == walks_q[s]
                  && MEMBER_DECODES_W'(u_retry.owner.decodes) == member_decodes_q[s]);
        end
        if (u_retry.slot_q[s].rb_own_pending && u_retry.slot_q[s].owned
            && !u_retry.slot_q[s].ended) begin
          assert (owner_state[s] && u_retry.slot_q[s].rb_state == RBS_SETUP);
        end
        if (u_retry.slot_q[s].rb_restart && u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended) begin
          assert (owner_state[s] && !u_retry.slot_q[s].rb_restarted && u_retry.slot_q[s].fault_seen);
        end

        // A parked job has its map check due or in flight and its watchdog
        // held, and an owner runs under REBUILD_WDOG until it is stopped.
        if (parked[s] && u_retry.slot_q[s].rb_state == RBS_CHECK
            && u_retry.slot_q[s].rb_check_sent) begin
          assert (check_in_flight[s]);
        end
        if (parked[s]) begin
          assert (!u_retry.slot_q[s].armed);
        end
        if (owner_state[s]) begin
          assert (u_retry.slot_q[s].armed || u_retry.slot_q[s].stop_pending);
        end
        if (u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended
            && (u_retry.slot_q[s].rb_state == RBS_WAIT || owner_state[s])) begin
          assert (check_known_q[s] && check_usable_q[s]);
        end

        // A parked job and an owner between members wait in PH_START, and the
        // final pass is held by the output from its command to its verdict.
        if (parked[s] || (owner_state[s] && u_retry.slot_q[s].rb_state == RBS_SETUP)) begin
          assert (!u_retry.slot_q[s].engine_held && !u_retry.slot_q[s].output_held
                  && !u_retry.slot_q[s].ready_pending);
          assert (u_retry.slot_q[s].phase == PH_START
                  || $countones(u_retry.slot_q[s].phase) != 1);
        end
        if (owner_state[s] && u_retry.slot_q[s].rb_state == RBS_FINAL) begin
          assert (!u_retry.slot_q[s].engine_held && !u_retry.slot_q[s].ready_pending
                  && !u_retry.slot_q[s].rb_own_pending);
          assert (u_retry.slot_q[s].output_held == u_retry.u_rebuild.final_q
                  && u_retry.slot_q[s].output_held == final_has_q[s]);
          if ($countones(u_retry.slot_q[s].phase) == 1) begin
            assert (u_retry.slot_q[s].phase == (u_retry.slot_q[s].output_held ? PH_VERDICT
                                                                                : PH_START));
          end
        end
        if (final_has_q[s]) begin
          assert (owner_state[s] && u_retry.slot_q[s].rb_state == RBS_FINAL && output_has_q[s]);
        end

        // a queued job is on its way to an engine or held by one
        if (u_retry.slot_q[s].ready_pending) begin
          assert (u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended
                  && !u_retry.slot_q[s].output_held
                  && (u_retry.slot_q[s].phase == PH_QUEUED
                      || $countones(u_retry.slot_q[s].phase) != 1));
        end
        if (u_retry.slot_q[s].owned && !u_retry.slot_q[s].ended) begin
          if (u_retry.slot_q[s].phase == PH_QUEUED) begin
            assert (u_retry.slot_q[s].ready_pending || u_retry.slot_q[s].engine_held);
          end
          if (u_retry.slot_q[s].phase == PH_RECOVER) begin
            assert (u_retry.slot_q[s].engine_held && u_retry.slot_q[s].fault_seen);
          end
        end

        // Owner commands are the grant and one restart, and each pass walks
        // every member once. A member walk counts at most L decodes.
        if (owned_q[s]) begin
          assert (3'(own_count_q[s]) + 3'(u_retry.slot_q[s].rb_own_pending)
                  <= 3'd1 + 3'(u_retry.slot_q[s].rb_restarted));
          assert (pass_walks_q[s] <= WALKS_W'(member_count[s]));
          assert (BOUND_W'(walks_q[s]) <= pass_limit[s] && pass_walks_q[s] <= walks_q[s]);
          assert (MEMBER_DECODES_W'(walk_member_decodes_q[s]) <= member_decodes_q[s]);
          assert (BOUND_W'(walks_q[s]) <= walk_limit[s]);
          if (walks_q[s] == '0) begin
            assert (member_decodes_q[s] == '0 && walk_member_decodes_q[s] == '0);
          end else begin
            assert (BOUND_W'(member_decodes_q[s]) + BOUND_W'(stage_limit[s])
                    <= walks_decodes[s] + BOUND_W'(walk_member_decodes_q[s]));
          end
          assert (walk_member_decodes_q[s] <= DECODE_W'(stage_limit[s]));
          assert (BOUND_W'(member_decodes_q[s]) <= decode_limit[s]);
          if (owner_state[s] && u_retry.slot_q[s].rb_state == RBS_MEMBER
              && !u_retry.slot_q[s].output_held) begin
            assert (walk_member_decodes_q[s] < DECODE_W'(stage_limit[s]));
          end
        end

        // the slot counts a member decode for each clean member result
        assert (u_retry.slot_member_counted[s] == member_counted[s]);
      end

      // The owner's pass walks the members of its map in turn and has one
      // left between walks.
      if (u_retry.owner.valid && !owner_slot.rb_own_pending) begin
        if (u_retry.u_rebuild.members_valid_q) begin
          assert (pass_walks_q[u_retry.owner.slot] + WALKS_W'(remaining_count)
                  == WALKS_W'(member_count[u_retry.owner.slot]));
          assert ((u_retry.u_rebuild.remaining_q & ~owner_members) == '0);
        end else begin
          assert (pass_walks_q[u_retry.owner.slot] == '0);
        end
      end
      if (u_retry.owner.valid && owner_state[u_retry.owner.slot] && !owner_slot.rb_own_pending) begin
        if (owner_slot.rb_state == RBS_SETUP) begin
          assert (pass_walks_q[u_retry.owner.slot] < WALKS_W'(member_count[u_retry.owner.slot]));
        end
        if (owner_slot.rb_state == RBS_MEMBER) begin
          assert (pass_walks_q[u_retry.owner.slot] != '0);
        end
        if (owner_slot.rb_state == RBS_FINAL) begin
          assert (pass_walks_q[u_retry.owner.slot] == WALKS_W'(member_count[u_retry.owner.slot]));
        end
      end
      if (u_retry.owner.valid && owner_state[u_retry.owner.slot]) begin
        if (owner_slot.rb_state == RBS_SETUP && !owner_slot.rb_own_pending
            && u_retry.u_rebuild.members_valid_q) begin
          assert (u_retry.u_rebuild.remaining_q != '0);
        end
        if (owner_slot.rb_state != RBS_FINAL && !owner_slot.rb_own_pending) begin
          assert (!u_retry.u_rebuild.final_q);
        end
        if (owner_slot.rb_state == RBS_MEMBER) begin
          assert (!owner_slot.rb_own_pending && u_retry.u_rebuild.members_valid_q);
          assert (u_retry.u_rebuild.last_member_q == (u_retry.u_rebuild.remaining_q == '0));
          assert (DECODE_W'(u_retry.u_rebuild.member_decodes_q)
                  == walk_member_decodes_q[u_retry.owner.slot]);
        end
        if (owner_slot.rb_state == RBS_FINAL && !owner_slot.rb_own_pending) begin
          assert (u_retry.u_rebuild.members_valid_q && u_retry.u_rebuild.remaining_q == '0);
        end
      end

      // Map checks are answered three cycles after their read, and
      // a waiting job is granted once the accumulator has been free over the
      // grant latency, unless a job that waited then has left.
      if (check_valid_q[CHECK_LATENCY-1]) begin
        assert (check_done_valid && check_done_slot == check_slot_q[CHECK_LATENCY-1]);
      end
      if (accumulator_free && free_history_q == '1 && wait_history_q[GRANT_LATENCY-1] != '0
          && (wait_history_q[GRANT_LATENCY-1] & ~u_retry.u_rebuild.stripe_wait_mask) == '0) begin
        assert (u_retry.rebuild_step.grant_fire);
      end
      if (u_retry.rebuild_step.grant_fire) begin
        assert (accumulator_free && !accumulator_held_q
                && u_retry.u_rebuild.stripe_wait_mask[u_retry.rebuild_step.grant_slot]);
      end

      // Commands name the owner, and the accumulator is held by the owner
      // or waits for its release.
      if (retry_output_rb_valid && retry_output_rb.op == RB_RELEASE) begin
        assert (!u_retry.owner.valid);
      end
      if (retry_output_rb_valid && retry_output_rb.op != RB_RELEASE) begin
        assert (u_retry.owner.valid && retry_output_rb.jid.slot == u_retry.owner.slot);
      end
      if (rb_command_fire && retry_output_rb.op == RB_OWN) begin
        assert (!accumulator_held_q || accumulator_slot_q == retry_output_rb.jid.slot);
      end
      if (accumulator_held_q) begin
        assert ((u_retry.owner.valid && u_retry.owner.slot == accumulator_slot_q)
                || (retry_output_rb_valid && retry_output_rb.op == RB_RELEASE
                    && retry_output_rb.jid.slot == accumulator_slot_q));
      end
      if (command_wait_q) begin
        assert (retry_output_rb_valid && retry_output_rb == command_last_q);
      end

      // rebuild counts in the record
      if (retry_output_end_valid) begin
        assert (WALKS_W'(retry_output_end.rb_members) == walks_q[retry_output_end.jid.slot]
                && MEMBER_DECODES_W'(retry_output_end.rb_decodes)
                   == member_decodes_q[retry_output_end.jid.slot]);
      end
    end
  end

endmodule

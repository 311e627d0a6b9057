// =============================================================================
// lsh_output_checker.sv : unload, verdict and record rules of the output unit
// =============================================================================

module lsh_output_checker
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            source_output_unload_valid  [NUM_SOURCES],
    input logic                            output_source_unload_ready  [NUM_SOURCES],
    input logic            [   DATA_W-1:0] source_output_unload_data   [NUM_SOURCES],
    input logic                            source_output_unload_last   [NUM_SOURCES],
    input lsh_unload_hdr_t                 source_output_unload_hdr    [NUM_SOURCES],
    input logic                            source_output_unload_discard[NUM_SOURCES],
    input logic                            output_retry_verdict_valid,
    input lsh_verdict_t                    output_retry_verdict,
    input logic                            retry_output_end_valid,
    input logic                            retry_output_end_ready,
    input lsh_job_end_t                    retry_output_end,
    input logic                            intake_output_reject_valid,
    input logic                            intake_output_reject_ready,
    input lsh_reject_t                     intake_output_reject,
    input logic                            intake_output_ring_space,
    input logic                            output_intake_ring_advance,
    input logic                            output_retry_end_done_valid,
    input logic                            output_regs_busy,
    input logic                            output_regs_count_valid,
    input logic            [NUM_SLOTS-1:0] slot_busy_q,
    input logic            [NUM_SLOTS-1:0] record_slot_busy,
    input logic                            record_writer_valid,
    input lsh_out_record_t                 record_writer_record,
    input logic                            retry_output_rb_valid,
    input logic                            output_retry_rb_ready,
    input lsh_rb_cmd_t                     retry_output_rb,
    input logic                            output_retry_rb_fault_valid,
    input logic                            output_retry_rb_fault_begun,
    input logic                            output_writer_job_valid,
    input logic                            writer_output_job_ready,
    input lsh_out_job_t                    output_writer_job,
    input logic                            take_good,
    input logic                            take_bad,
    input logic                            take_member,
    input logic                            select_member,
    input lsh_out_job_t                    select_job,
    input logic                            rebuild_stage_read_en,
    input logic            [ COLUMN_W-1:0] rebuild_stage_read_column,
    input logic                            rebuild_output_xor_done,
    input logic                            rebuild_output_abandon_valid,
    input logic                            rebuild_output_accum_write,
    input logic                            rebuild_output_owner_fault,
    input logic                            rebuild_output_fsm_illegal,
    input logic                            rebuild_output_parity_valid
);

  // Model of the rebuild commands, kept from the ports. A fault drops the
  // owner and the final pass in hand. A fault or an RB_OWN makes the member
  // still awaited void, and a void member is dropped when it unloads.
  logic                      command;
  logic                      owner_valid_q;
  logic     [    SLOT_W-1:0] owner_slot_q;
  logic                      empty_q;
  logic                      member_valid_q;
  logic                      member_live_q;
  lsh_jid_t                  member_jid_q;
  logic                      member_adjust_q;
  logic                      void_valid_q;
  lsh_jid_t                  void_jid_q;
  logic                      unload_member_q         [NUM_SOURCES];
  logic                      unload_adjust_q         [NUM_SOURCES];
  logic                      member_pending_q;
  lsh_jid_t                  member_pending_jid_q;
  logic                      member_pending_adjust_q;
  logic                      void_pending_q;
  lsh_jid_t                  void_pending_jid_q;
  logic                      final_pending_q;
  lsh_jid_t                  final_jid_q;
  logic                      member_verdict;
  logic                      void_verdict;
  logic                      final_verdict;
  logic                      member_last;
  lsh_jid_t                  member_last_jid;
  logic                      member_last_adjust;
  logic                      member_done;
  logic                      void_last;
  lsh_jid_t                  void_last_jid;
  logic                      void_passed;
  logic                      take_owned;
  logic                      pass_dropped_q;
  lsh_jid_t                  pass_jid_q;
  logic     [DATA_BEATS-1:0] columns_q;


  // ===========================================================================
  // Unload stream
  // ===========================================================================

  // Unloads completed and not yet answered, by slot
  logic     [ NUM_SLOTS-1:0] completed_q;
  logic     [ NUM_SLOTS-1:0] completed_set;
  logic                      unload_first            [NUM_SOURCES];

  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_source

    logic            [BEAT_W-1:0] beat_q;
    logic                         valid;
    logic                         ready;
    logic            [DATA_W-1:0] data;
    logic                         last;
    lsh_unload_hdr_t              hdr;
    logic                         discard;

    assign valid   = source_output_unload_valid[e];
    assign ready   = output_source_unload_ready[e];
    assign data    = source_output_unload_data[e];
    assign last    = source_output_unload_last[e];
    assign hdr     = source_output_unload_hdr[e];
    assign discard = source_output_unload_discard[e];

    // The previous cycle is kept by hand, because $stable of a wide signal
    // inside a generate loop misfires in one simulator.
    logic                         held_q;
    logic            [DATA_W-1:0] data_q;
    logic                         last_q;
    lsh_unload_hdr_t              hdr_q;

    always_ff @(posedge clk) begin
      data_q <= data;
      last_q <= last;
      hdr_q  <= hdr;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= valid && !ready;
      end
    end

    // A discard restarts the count at column 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (discard) begin
        beat_q <= '0;
      end else if (valid && ready) begin
        beat_q <= last ? '0 : beat_q + 1'b1;
      end
    end

    assign completed_set[e] = valid && ready && last;
    assign unload_first[e]  = valid && ready && (beat_q == '0);

    a_unload_quiet :
    assert property (@(posedge clk) !rst_n |-> !ready);

    // A source may withdraw a waiting beat only with a discard
    a_unload_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q && !discard |-> valid && data == data_q && last == last_q && hdr == hdr_q);

    a_unload_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !discard |-> last == (beat_q == BEAT_W'(DATA_BEATS - 1)));

    a_unload_hdr :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ready && beat_q == '0 |-> hdr.dest_addr[BEAT_SHIFT-1:0] == '0);

    a_discard_no_beat :
    assert property (@(posedge clk) disable iff (!rst_n) discard |-> !ready);

    // A completed unload gets its verdict before its job unloads again
    a_completed_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ready && last |-> !completed_q[hdr.jid.slot]);

    c_discard_staged :
    cover property (@(posedge clk) disable iff (!rst_n) discard && beat_q != '0);

    c_discard_then_complete :
    cover property (@(posedge clk) disable iff (!rst_n)
        discard && beat_q != '0 ##[1:$] valid && ready && last);

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic set;
        set = 1'b0;
        for (int e = 0; e < NUM_SOURCES; e++) begin
          set = set || (completed_set[e] && source_output_unload_hdr[e].jid.slot == SLOT_W'(s));
        end
        if (set) begin
          completed_q[s] <= 1'b1;
        end else if ((output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_W'(s)) ||
                     (rebuild_output_abandon_valid && pass_jid_q.slot == SLOT_W'(s))) begin
          completed_q[s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Verdicts and records
  // ===========================================================================

  // The verdict of a rebuild's final pass answers a command, not an unload
  a_verdict_for_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid && !final_verdict |-> slot_busy_q[output_retry_verdict.jid.slot]);

  // One verdict per completed unload, and none for a discarded one
  a_verdict_for_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid && !final_verdict |-> completed_q[output_retry_verdict.jid.slot]);

  a_verdict_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid && !member_verdict && !void_verdict && !final_verdict |->
          output_retry_verdict.verdict inside {VERDICT_OK, VERDICT_CRC, VERDICT_DMA} &&
          !output_retry_verdict.begun);

  a_record_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid |-> intake_output_ring_space);

  a_record_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && record_writer_record.slot_valid |->
          !record_slot_busy[record_writer_record.slot]);

  a_record_stalls_within_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid |-> record_writer_record.data.stalls <= record_writer_record.data.decodes);

  // Records of rejected descriptors carry no decode fields
  a_reject_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && !record_writer_record.slot_valid |->
          record_writer_record.data.iterations == '0 && record_writer_record.data.stage == '0
          && record_writer_record.data.decodes == '0 && record_writer_record.data.stalls == '0
          && !record_writer_record.data.fp_ran && !record_writer_record.data.fp_decoded);

  // A first-pass decode that succeeded ran before it
  a_record_fp_decoded_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && record_writer_record.data.fp_decoded |->
          record_writer_record.data.fp_ran);

  a_record_single_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(retry_output_end_ready && intake_output_reject_ready));

  a_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_output_end_valid && !retry_output_end_ready |=>
          retry_output_end_valid && $stable(
      retry_output_end
  ));

  a_reject_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_output_reject_valid && !intake_output_reject_ready |=>
          intake_output_reject_valid && $stable(
      intake_output_reject
  ));

  a_advance_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_intake_ring_advance |-> output_regs_count_valid);

  a_end_done_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_end_done_valid |-> output_intake_ring_advance);

  a_busy_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_intake_ring_advance |-> output_regs_busy);

  // ===========================================================================
  // Rebuild commands and passes
  // ===========================================================================

  assign command = retry_output_rb_valid && output_retry_rb_ready;
  assign member_verdict = output_retry_verdict_valid && member_pending_q &&
      (output_retry_verdict.jid == member_pending_jid_q);
  assign void_verdict = output_retry_verdict_valid && void_pending_q &&
      (output_retry_verdict.jid == void_pending_jid_q);
  assign final_verdict = output_retry_verdict_valid && final_pending_q &&
      (output_retry_verdict.jid == final_jid_q);

  // Only the live member of the owner may enter the accumulator
  assign take_owned = take_member && owner_valid_q && member_live_q &&
      (select_job.jid == member_jid_q);

  always_comb begin
    member_last        = 1'b0;
    member_last_jid    = '0;
    member_last_adjust = 1'b0;
    void_last          = 1'b0;
    void_last_jid      = '0;
    void_passed        = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (completed_set[e] && unload_member_q[e]) begin
        if (void_valid_q && source_output_unload_hdr[e].jid == void_jid_q) begin
          void_last     = 1'b1;
          void_last_jid = source_output_unload_hdr[e].jid;
        end else begin
          member_last        = 1'b1;
          member_last_jid    = source_output_unload_hdr[e].jid;
          member_last_adjust = unload_adjust_q[e];
        end
      end
    end
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (unload_first[e] && source_output_unload_hdr[e].jid.slot == void_jid_q.slot &&
          source_output_unload_hdr[e].jid != void_jid_q) begin
        void_passed = 1'b1;
      end
    end
  end

  // The member awaited has finished its unload
  assign member_done = member_last && member_last_jid == member_jid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q    <= 1'b0;
      owner_slot_q     <= '0;
      empty_q          <= 1'b0;
      member_valid_q   <= 1'b0;
      member_live_q    <= 1'b0;
      void_valid_q     <= 1'b0;
      member_pending_q <= 1'b0;
      void_pending_q   <= 1'b0;
      final_pending_q  <= 1'b0;
      pass_dropped_q   <= 1'b0;
      for (int e = 0; e < NUM_SOURCES; e++) begin
        unload_member_q[e] <= 1'b0;
        unload_adjust_q[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (unload_first[e]) begin
          unload_member_q[e] <= (member_valid_q && (source_output_unload_hdr[e].jid == member_jid_q)) ||
              (void_valid_q && (source_output_unload_hdr[e].jid == void_jid_q));
          unload_adjust_q[e] <= member_adjust_q;
        end
      end

      // Members completed and answered
      if (member_done) begin
        member_valid_q <= 1'b0;
      end
      if (member_last) begin
        member_pending_q        <= 1'b1;
        member_pending_jid_q    <= member_last_jid;
        member_pending_adjust_q <= member_last_adjust;
      end else if (member_verdict ||
                   (rebuild_output_abandon_valid && pass_jid_q == member_pending_jid_q)) begin
        member_pending_q <= 1'b0;
      end
      if (void_last) begin
        void_valid_q       <= 1'b0;
        void_pending_q     <= 1'b1;
        void_pending_jid_q <= void_last_jid;
      end else if (void_verdict || (rebuild_output_abandon_valid && pass_jid_q == void_pending_jid_q)) begin
        void_pending_q <= 1'b0;
      end
      if (void_passed && !(owner_valid_q && owner_slot_q == void_jid_q.slot)) begin
        void_valid_q <= 1'b0;
      end

      // Pass in hand
      if (take_member) begin
        pass_jid_q     <= select_job.jid;
        pass_dropped_q <= !take_owned;
      end else if (rebuild_output_xor_done || rebuild_output_abandon_valid) begin
        pass_dropped_q <= 1'b0;
      end
      if (take_owned) begin
        empty_q <= 1'b0;
      end
      if (final_verdict) begin
        final_pending_q <= 1'b0;
      end

      // Faults and commands
      if (rebuild_output_fsm_illegal) begin
        owner_valid_q   <= 1'b0;
        final_pending_q <= 1'b0;
        member_valid_q  <= 1'b0;
        member_live_q   <= 1'b0;
        if (member_valid_q && !member_done) begin
          void_valid_q <= 1'b1;
          void_jid_q   <= member_jid_q;
        end
      end
      if (command) begin
        unique case (retry_output_rb.op)
          RB_OWN: begin
            owner_valid_q  <= 1'b1;
            owner_slot_q   <= retry_output_rb.jid.slot;
            empty_q        <= 1'b1;
            member_valid_q <= 1'b0;
            member_live_q  <= 1'b0;
            if (member_valid_q && !member_done) begin
              void_valid_q <= 1'b1;
              void_jid_q   <= member_jid_q;
            end
          end
          RB_MEMBER: begin
            member_valid_q  <= 1'b1;
            member_live_q   <= 1'b1;
            member_jid_q    <= retry_output_rb.jid;
            member_adjust_q <= retry_output_rb.crc_adjust;
            if (void_jid_q == retry_output_rb.jid) begin
              void_valid_q <= 1'b0;
            end
          end
          RB_FINAL: begin
            final_pending_q <= 1'b1;
            final_jid_q     <= retry_output_rb.jid;
          end
          default: begin
            owner_valid_q  <= 1'b0;
            member_valid_q <= 1'b0;
            member_live_q  <= 1'b0;
          end
        endcase
      end
    end
  end

  // Columns read by the XOR pass in hand
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      columns_q <= '0;
    end else if (take_member) begin
      columns_q <= '0;
    end else if (rebuild_stage_read_en) begin
      columns_q[rebuild_stage_read_column] <= 1'b1;
    end
  end

  a_rb_quiet :
  assert property (@(posedge clk) !rst_n |-> !output_retry_rb_ready && !output_retry_rb_fault_valid);

  a_rb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_output_rb_valid && !output_retry_rb_ready |=> retry_output_rb_valid && $stable(
      retry_output_rb
  ));

  a_rb_member_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      command && retry_output_rb.op == RB_MEMBER && owner_valid_q |->
          retry_output_rb.jid.slot == owner_slot_q);

  a_rb_release_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      command && retry_output_rb.op == RB_RELEASE && owner_valid_q |->
          retry_output_rb.jid.slot == owner_slot_q);

  // Every final pass is answered, or dropped by a fault, before the next
  // one and before the owner lets the accumulator go
  a_final_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      command && retry_output_rb.op inside {RB_FINAL, RB_OWN, RB_RELEASE} |-> !final_pending_q);

  // Every member unload is answered, or dropped by a fault, before the next
  a_member_answered :
  assert property (@(posedge clk) disable iff (!rst_n) member_last |-> !member_pending_q);

  a_void_answered :
  assert property (@(posedge clk) disable iff (!rst_n) void_last |-> !void_pending_q);

  a_member_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_verdict |-> !output_retry_verdict.begun &&
          output_retry_verdict.verdict inside {VERDICT_OK, VERDICT_CRC, VERDICT_PARITY});

  a_final_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_verdict |-> (output_retry_verdict.begun ?
          output_retry_verdict.verdict inside {VERDICT_OK, VERDICT_DMA, VERDICT_PARITY} :
          output_retry_verdict.verdict inside {VERDICT_CRC, VERDICT_PARITY}));

  // A member unload never reaches the writer, and the rebuilt write is the
  // final pass in hand
  a_member_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_writer_job_valid && writer_output_job_ready &&
          output_writer_job.source != SOURCE_W'(SOURCE_ACCUM) |->
          !(member_pending_q && output_writer_job.jid == member_pending_jid_q) && !(take_good && select_member));

  // A void member, or one staged before a restart, never reaches the
  // writer or the accumulator, and is answered CRC
  a_void_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_writer_job_valid && writer_output_job_ready && void_pending_q |->
          output_writer_job.jid != void_pending_jid_q);

  a_void_not_summed :
  assert property (@(posedge clk) disable iff (!rst_n) pass_dropped_q |-> !rebuild_output_accum_write);

  a_void_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      void_verdict |-> output_retry_verdict.verdict == VERDICT_CRC && !output_retry_verdict.begun);

  a_rebuilt_write_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_writer_job_valid && writer_output_job_ready &&
          output_writer_job.source == SOURCE_W'(SOURCE_ACCUM) |->
          final_pending_q && output_writer_job.jid == final_jid_q && owner_valid_q);

  a_member_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) take_member |-> member_pending_q || void_pending_q);

  // The XOR pass reads each column once, and all of them unless a fault
  // drops it
  a_xor_column_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_stage_read_en |-> rebuild_stage_read_column < COLUMN_W'(DATA_BEATS) &&
          !columns_q[ACCUM_ADDR_W'(rebuild_stage_read_column)]);

  a_xor_every_column :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_output_xor_done |-> &columns_q);

  a_accum_owner_write :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_output_accum_write |-> owner_valid_q);

  a_fault_begun :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_rb_fault_begun |-> output_retry_rb_fault_valid);

  a_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_output_fsm_illegal |=> output_retry_rb_fault_valid);

  c_member_match :
  cover property (@(posedge clk) disable iff (!rst_n) take_owned);

  c_member_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) take_bad && select_member);

  c_member_adjust :
  cover property (@(posedge clk) disable iff (!rst_n) take_owned && member_pending_adjust_q);

  c_first_member_write :
  cover property (@(posedge clk) disable iff (!rst_n) take_owned && empty_q);

  c_xor_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_owned && !empty_q ##[1:$] rebuild_output_xor_done);

  c_final_match :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_verdict && output_retry_verdict.begun && output_retry_verdict.verdict == VERDICT_OK);

  c_final_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_verdict && output_retry_verdict.verdict == VERDICT_CRC);

  c_parity_xor :
  cover property (@(posedge clk) disable iff (!rst_n)
      member_verdict && output_retry_verdict.verdict == VERDICT_PARITY);

  c_parity_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_verdict && !output_retry_verdict.begun && output_retry_verdict.verdict == VERDICT_PARITY);

  c_parity_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_verdict && output_retry_verdict.begun && output_retry_verdict.verdict == VERDICT_PARITY);

  c_parity_event :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_output_parity_valid);

  c_owner_fault :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_output_owner_fault);

  c_pass_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      rebuild_output_fsm_illegal && !rebuild_output_owner_fault);

  c_fault_begun :
  cover property (@(posedge clk) disable iff (!rst_n) output_retry_rb_fault_begun);

  c_void_member :
  cover property (@(posedge clk) disable iff (!rst_n) void_verdict && owner_valid_q);

endmodule

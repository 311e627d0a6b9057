// =============================================================================
// lsh_output_records.sv : completion records for job ends and rejects
// =============================================================================

module lsh_output_records
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // job ends and rejected descriptors
    input  logic                            retry_output_end_valid,
    output logic                            retry_output_end_ready,
    input  lsh_job_end_t                    retry_output_end,
    input  logic                            intake_output_reject_valid,
    output logic                            intake_output_reject_ready,
    input  lsh_reject_t                     intake_output_reject,
    // ring position
    input  logic            [   ADDR_W-1:0] intake_output_ring_addr,
    input  logic                            intake_output_ring_phase,
    input  logic                            intake_output_ring_space,
    output logic                            output_intake_ring_advance,
    // Slots with data pending
    input  logic            [NUM_SLOTS-1:0] output_record_slot_busy,
    // writer
    output logic                            record_writer_valid,
    input  logic                            writer_record_ready,
    output lsh_out_record_t                 record_writer_record,
    input  logic                            writer_record_done_valid,
    input  logic                            writer_record_done_error,
    // record written
    output logic                            output_retry_end_done_valid,
    output logic            [   SLOT_W-1:0] output_retry_end_done_slot,
    output logic                            output_regs_busy,
    output logic                            output_regs_count_valid,
    output lsh_count_t                      output_regs_count,
    output logic                            record_output_ring_error,
    output logic            [   SLOT_W-1:0] record_output_ring_error_slot,
    // control fault
    output logic                            record_output_fsm_illegal,
    output logic            [   SLOT_W-1:0] record_output_fsm_slot
);

  typedef enum logic [3:0] {
    REC_IDLE   = 4'b0001,
    REC_HELD   = 4'b0010,
    REC_FLIGHT = 4'b0100,
    REC_SETTLE = 4'b1000
  } rec_state_e;

  // The ring address, phase and space from intake follow an advance within
  // this many cycles, so the next record waits that long.
  localparam int SETTLE_CYCLES = 2;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  rec_state_e                      state_q;
  logic                            state_illegal;
  logic                            alive_q;
  logic                            turn_reject_q;
  lsh_out_pending_t                pending_q;
  logic             [SETTLE_W-1:0] settle_q;
  logic                            take_end;
  logic                            take_reject;
  logic                            slot_blocked;
  logic                            record_done;
  logic                            holding_q;
  logic                            issued_q;
  logic                            holding_next;
  logic                            issued_next;

  lsh_fsm_check #(
      .WIDTH($bits(rec_state_e))
  ) u_fsm_check (
      .state  (state_q),
      .illegal(state_illegal)
  );

  assign record_output_fsm_illegal = state_illegal;
  assign record_output_fsm_slot = pending_q.slot;

  // ===========================================================================
  // Intake of ends and rejects
  // ===========================================================================

  // The two sources take turns cycle by cycle, so each ready depends on
  // flops only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q       <= 1'b0;
      turn_reject_q <= 1'b0;
    end else begin
      alive_q       <= 1'b1;
      turn_reject_q <= !turn_reject_q;
    end
  end

  assign retry_output_end_ready = alive_q && (state_q == REC_IDLE) && !turn_reject_q;
  assign intake_output_reject_ready = alive_q && (state_q == REC_IDLE) && turn_reject_q;
  assign take_end = retry_output_end_valid && retry_output_end_ready;
  assign take_reject = intake_output_reject_valid && intake_output_reject_ready;

  always_ff @(posedge clk) begin
    if (take_end) begin
      pending_q.job_end    <= 1'b1;
      pending_q.slot       <= retry_output_end.jid.slot;
      pending_q.tag        <= retry_output_end.tag;
      pending_q.queue_id   <= retry_output_end.queue;
      pending_q.status     <= retry_output_end.status;
      pending_q.iterations <= retry_output_end.iterations;
      pending_q.stage      <= retry_output_end.stage;
      pending_q.decodes    <= retry_output_end.decodes;
      pending_q.stalls     <= retry_output_end.stalls;
      pending_q.fp_ran     <= retry_output_end.fp_ran;
      pending_q.fp_decoded <= retry_output_end.fp_decoded;
      pending_q.rb_members <= retry_output_end.rb_members;
      pending_q.rb_decodes <= retry_output_end.rb_decodes;
      pending_q.rb_restarted <= retry_output_end.rb_restarted;
    end else if (take_reject) begin
      pending_q.job_end    <= 1'b0;
      pending_q.slot       <= '0;
      pending_q.tag        <= intake_output_reject.tag;
      pending_q.queue_id   <= intake_output_reject.queue;
      pending_q.status     <= intake_output_reject.status;
      pending_q.iterations <= '0;
      pending_q.stage      <= '0;
      pending_q.decodes    <= '0;
      pending_q.stalls     <= '0;
      pending_q.fp_ran     <= 1'b0;
      pending_q.fp_decoded <= 1'b0;
      pending_q.rb_members <= '0;
      pending_q.rb_decodes <= '0;
      pending_q.rb_restarted <= 1'b0;
    end
  end

  // ===========================================================================
  // Record issue
  // ===========================================================================

  // The checkpoint takes the answer rather than the state, so an upset cannot
  // lose it.
  assign record_done = issued_q && writer_record_done_valid;

  // A job end waits while its slot still has data staged or in flight.
  assign slot_blocked = pending_q.job_end && output_record_slot_busy[pending_q.slot];
  assign record_writer_valid = (state_q == REC_HELD) && intake_output_ring_space && !slot_blocked;

  always_comb begin
    record_writer_record                 = '0;
    record_writer_record.addr            = intake_output_ring_addr;
    record_writer_record.slot_valid      = pending_q.job_end;
    record_writer_record.slot            = pending_q.slot;
    record_writer_record.data.tag        = pending_q.tag;
    record_writer_record.data.queue_id   = pending_q.queue_id;
    record_writer_record.data.status     = pending_q.status;
    record_writer_record.data.phase      = intake_output_ring_phase;
    record_writer_record.data.iterations = pending_q.iterations;
    record_writer_record.data.stage      = pending_q.stage;
    record_writer_record.data.decodes    = pending_q.decodes;
    record_writer_record.data.stalls     = pending_q.stalls;
    record_writer_record.data.fp_ran     = pending_q.fp_ran;
    record_writer_record.data.fp_decoded = pending_q.fp_decoded;
    record_writer_record.data.rb_members = pending_q.rb_members;
    record_writer_record.data.rb_decodes = pending_q.rb_decodes;
    record_writer_record.data.rb_restarted = pending_q.rb_restarted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= REC_IDLE;
      settle_q <= '0;
    end else if (state_illegal) begin
      settle_q <= '0;
      // With no record in hand the state may have been a settle, so the
      // settle time is waited out before the next record takes the ring.
      if (!holding_next) begin
        state_q  <= REC_SETTLE;
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (issued_next) begin
        state_q <= REC_FLIGHT;
      end else begin
        state_q <= REC_HELD;
      end
    end else begin
      unique case (state_q)
        REC_IDLE: begin
          if (take_end || take_reject) begin
            state_q <= REC_HELD;
          end
        end
        REC_HELD: begin
          if (record_writer_valid && writer_record_ready) begin
            state_q <= REC_FLIGHT;
          end
        end
        REC_FLIGHT: begin
          if (writer_record_done_valid) begin
            state_q  <= REC_SETTLE;
            settle_q <= SETTLE_W'(SETTLE_CYCLES);
          end
        end
        REC_SETTLE: begin
          if (settle_q == '0) begin
            state_q <= REC_IDLE;
          end else begin
            settle_q <= settle_q - 1'b1;
          end
        end
        default: state_q <= REC_IDLE;
      endcase
    end
  end

  // Checkpoint of the record in hand, kept apart from the state so that a
  // record survives an upset of the state register. The state is rebuilt
  // from the values after this cycle's events.
  always_comb begin
    holding_next = holding_q;
    issued_next  = issued_q;
    if (take_end || take_reject) begin
      holding_next = 1'b1;
    end else if (record_done) begin
      holding_next = 1'b0;
    end
    if (record_writer_valid && writer_record_ready) begin
      issued_next = 1'b1;
    end else if (record_done) begin
      issued_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_q <= 1'b0;
      issued_q  <= 1'b0;
    end else begin
      holding_q <= holding_next;
      issued_q  <= issued_next;
    end
  end

  // ===========================================================================
  // Record written
  // ===========================================================================


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_intake_ring_advance  <= 1'b0;
      output_retry_end_done_valid <= 1'b0;
      output_regs_count_valid     <= 1'b0;
      record_output_ring_error    <= 1'b0;
      output_regs_busy            <= 1'b0;
    end else begin
      output_intake_ring_advance  <= record_done;
      output_retry_end_done_valid <= record_done && pending_q.job_end;
      output_regs_count_valid     <= record_done;
      record_output_ring_error    <= record_done && writer_record_done_error;
      output_regs_busy            <= (state_q != REC_IDLE) || take_end || take_reject;
    end
  end

  always_ff @(posedge clk) begin
    if (record_done) begin
      output_retry_end_done_slot    <= pending_q.slot;
      record_output_ring_error_slot <= pending_q.slot;
      output_regs_count.queue       <= pending_q.queue_id;
      output_regs_count.iterations  <= pending_q.iterations;
      output_regs_count.decodes     <= pending_q.decodes;
      output_regs_count.stalls      <= pending_q.stalls;
      output_regs_count.failed      <= !(pending_q.status inside {ST_OK, ST_REBUILT});
      output_regs_count.rebuilt     <= pending_q.status == ST_REBUILT;
      output_regs_count.rb_failed   <= pending_q.status inside {ST_REBUILD_MEMBER, ST_REBUILD_CRC};
      output_regs_count.fp_failed   <= pending_q.fp_ran && !pending_q.fp_decoded;
    end
  end

endmodule

// =============================================================================
// lsh_output_rebuild.sv : rebuild accumulator, owner register and passes
// =============================================================================

module lsh_output_rebuild
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // commands from the retry sequencer
    input  logic                            retry_output_rb_valid,
    output logic                            output_retry_rb_ready,
    input  lsh_rb_cmd_t                     retry_output_rb,
    output logic                            output_retry_rb_fault_valid,
    output logic                            output_retry_rb_fault_begun,
    // member awaited by the stages
    output logic                            rebuild_stage_member_valid,
    output lsh_jid_t                        rebuild_stage_member_jid,
    output logic                            rebuild_stage_member_adjust,
    output logic                            rebuild_stage_void_valid,
    output lsh_jid_t                        rebuild_stage_void_jid,
    input  logic                            stage_rebuild_member_filled [NUM_SOURCES],
    input  logic                            stage_rebuild_start_valid   [NUM_SOURCES],
    input  lsh_jid_t                        output_rebuild_unload_jid   [NUM_SOURCES],
    // staged member whose CRC matched
    output logic                            rebuild_output_member_ready,
    input  logic                            output_rebuild_member_take,
    input  lsh_jid_t                        output_rebuild_member_jid,
    input  logic         [    SOURCE_W-1:0] output_rebuild_member_source,
    input  logic         [ STAGE_BUF_W-1:0] output_rebuild_member_buffer,
    // staging reads of the XOR pass
    output logic                            rebuild_stage_hold,
    output logic         [    SOURCE_W-1:0] rebuild_stage_source,
    output logic                            rebuild_stage_read_en,
    output logic         [STAGE_ADDR_W-1:0] rebuild_stage_read_addr,
    output logic         [    COLUMN_W-1:0] rebuild_stage_read_column,
    input  logic         [      DATA_W-1:0] stage_rebuild_read_data     [NUM_SOURCES],
    output logic                            rebuild_stage_release_valid,
    output logic         [ STAGE_BUF_W-1:0] rebuild_stage_release_buffer,
    // writer
    output logic                            rebuild_writer_job_valid,
    output lsh_out_job_t                    rebuild_writer_job,
    input  logic                            writer_output_job_ready,
    input  logic                            writer_accum_read_en,
    input  logic         [ACCUM_ADDR_W-1:0] writer_accum_read_addr,
    output logic         [      DATA_W-1:0] accum_writer_read_data,
    output logic                            accum_writer_read_error,
    output logic                            rebuild_writer_abort,
    input  logic                            writer_accum_done_valid,
    input  logic                            writer_accum_done_error,
    input  logic                            writer_accum_done_parity,
    // verdicts
    output logic                            rebuild_output_verdict_valid,
    output lsh_verdict_t                    rebuild_output_verdict,
    input  logic                            output_rebuild_verdict_take,
    // slots held
    output logic                            rebuild_output_busy_valid,
    output logic         [      SLOT_W-1:0] rebuild_output_busy_slot,
    output logic                            rebuild_output_abandon_valid,
    output logic         [      SLOT_W-1:0] rebuild_output_abandon_slot,
    // events
    output logic                            rebuild_output_parity_valid,
    output logic         [      SLOT_W-1:0] rebuild_output_parity_slot,
    output logic                            rebuild_output_fsm_illegal,
    output logic         [      SLOT_W-1:0] rebuild_output_fsm_slot,
    // pass view for the checker
    output logic                            rebuild_output_owner_fault,
    output logic                            rebuild_output_accum_write,
    output logic                            rebuild_output_xor_done
);

  typedef enum logic [5:0] {
    PASS_IDLE    = 6'b000001,
    PASS_XOR     = 6'b000010,
    PASS_CHECK   = 6'b000100,
    PASS_OFFER   = 6'b001000,
    PASS_WRITE   = 6'b010000,
    PASS_VERDICT = 6'b100000
  } pass_state_e;

  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Owner register
  // ===========================================================================

  // Three copies, written together and compared in every cycle. Any
  // difference is a fault. The member awaited is then kept by majority, so
  // a late unload of that member still never reaches DRAM.
  //
  // A fault or an RB_OWN turns the member still awaited into the void
  // member, since the retry sequencer restarts without waiting for its
  // unload, which is then dropped. The void outlives RB_RELEASE, because a
  // fault can end the job first. It is cleared by its own unload, by a
  // member command with its jid, or by another unload of its slot once no
  // owner holds that slot.
  (* keep *)lsh_out_owner_t owner_a_q;
  (* keep *)lsh_out_owner_t owner_b_q;
  (* keep *)lsh_out_owner_t owner_c_q;

  lsh_out_owner_t owner_vote;
  lsh_out_owner_t owner_next;
  logic           owner_fault;
  logic           pass_illegal;
  logic           fault;
  logic           command;
  logic           member_start;
  logic           member_owned;
  logic           member_filled;
  logic           void_filled;
  logic           void_passed;
  logic           final_start;
  logic           handoff;

  assign owner_vote = (owner_a_q & owner_b_q) | (owner_a_q & owner_c_q) | (owner_b_q & owner_c_q);
  assign owner_fault = (owner_a_q != owner_b_q) || (owner_a_q != owner_c_q);
  assign fault = owner_fault || pass_illegal;

  assign command = retry_output_rb_valid && output_retry_rb_ready;
  assign final_start = command && (retry_output_rb.op == RB_FINAL);
  assign member_start = output_rebuild_member_take;
  // Only the live member of the owner is summed. A member staged before a
  // restart is no longer live, and is dropped like a void one.
  assign member_owned = owner_vote.owner_valid && owner_vote.member_live &&
      (output_rebuild_member_jid == owner_vote.member_jid) &&
      (output_rebuild_member_jid.slot == owner_vote.owner_slot);

  // Member unloads finished and unloads begun
  always_comb begin
    member_filled = 1'b0;
    void_filled   = 1'b0;
    void_passed   = 1'b0;
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (stage_rebuild_member_filled[e] && (output_rebuild_unload_jid[e] == owner_vote.member_jid)) begin
        member_filled = 1'b1;
      end
      if (stage_rebuild_member_filled[e] && (output_rebuild_unload_jid[e] == owner_vote.void_jid)) begin
        void_filled = 1'b1;
      end
      if (stage_rebuild_start_valid[e] && (output_rebuild_unload_jid[e].slot == owner_vote.void_jid.slot) &&
          (output_rebuild_unload_jid[e] != owner_vote.void_jid)) begin
        void_passed = 1'b1;
      end
    end
  end

  always_comb begin
    logic     void_keep;
    logic     void_next;
    lsh_jid_t void_keep_jid;
    lsh_jid_t void_next_jid;
    owner_next = owner_vote;
    if (member_filled) begin
      owner_next.member_valid = 1'b0;
    end
    if (void_filled || (void_passed &&
        !(owner_vote.owner_valid && (owner_vote.owner_slot == owner_vote.void_jid.slot)))) begin
      owner_next.void_valid = 1'b0;
    end
    if (member_start && member_owned) begin
      owner_next.empty = 1'b0;
    end
    if (handoff) begin
      owner_next.begun = 1'b1;
    end

    // Void kept, and void after a fault or an RB_OWN
    void_keep     = owner_next.void_valid;
    void_keep_jid = owner_next.void_jid;
    void_next     = owner_next.void_valid || owner_next.member_valid;
    void_next_jid = owner_next.member_valid ? owner_next.member_jid : owner_next.void_jid;

    if (fault) begin
      owner_next            = '0;
      owner_next.void_valid = void_next;
      owner_next.void_jid   = void_next_jid;
    end
    if (command) begin
      unique case (retry_output_rb.op)
        RB_OWN: begin
          owner_next             = '0;
          owner_next.owner_valid = 1'b1;
          owner_next.owner_slot  = retry_output_rb.jid.slot;
          owner_next.empty       = 1'b1;
          owner_next.void_valid  = void_next;
          owner_next.void_jid    = void_next_jid;
        end
        RB_MEMBER: begin
          owner_next.member_valid  = 1'b1;
          owner_next.member_live   = 1'b1;
          owner_next.member_jid    = retry_output_rb.jid;
          owner_next.member_adjust = retry_output_rb.crc_adjust;
          if (void_keep_jid == retry_output_rb.jid) begin
            owner_next.void_valid = 1'b0;
          end
        end
        RB_RELEASE: begin
          owner_next            = '0;
          owner_next.void_valid = void_keep;
          owner_next.void_jid   = void_keep_jid;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_a_q <= '0;
      owner_b_q <= '0;
      owner_c_q <= '0;
    end else begin
      owner_a_q <= owner_next;
      owner_b_q <= owner_next;
      owner_c_q <= owner_next;
    end
  end

  assign rebuild_stage_member_valid  = owner_vote.member_valid;
  assign rebuild_stage_member_jid    = owner_vote.member_jid;
  assign rebuild_stage_member_adjust = owner_vote.member_adjust;
  assign rebuild_stage_void_valid    = owner_vote.void_valid;
  assign rebuild_stage_void_jid      = owner_vote.void_jid;

  // ===========================================================================
  // Pass state
  // ===========================================================================

  pass_state_e                    state_q;
  pass_state_e                    state_next;
  lsh_jid_t                       pass_jid_q;
  logic         [     ADDR_W-1:0] pass_dest_q;
  logic         [   SOURCE_W-1:0] pass_source_q;
  logic         [STAGE_BUF_W-1:0] pass_buffer_q;
  logic                           pass_owned_q;
  logic                           pass_write_only_q;
  logic                           pass_parity_q;
  logic                           pass_parity_next;
  logic         [   COLUMN_W-1:0] column_q;
  logic                           read_issue;
  logic                           read_accum;
  lsh_verdict_t                   verdict_q;
  logic                           hold_member_q;
  logic                           hold_xor_q;
  logic                           hold_write_q;
  logic         [     SLOT_W-1:0] write_slot_q;
  logic                           xor_end;
  logic                           check_valid;
  logic                           check_match;
  logic                           accum_error_s2;
  logic                           parity_event;

  lsh_fsm_check #(
      .WIDTH($bits(pass_state_e))
  ) u_fsm_check (
      .state  (state_q),
      .illegal(pass_illegal)
  );

  // Commands and members are taken only by an idle pass with no fault in
  // hand. A member waits while an abandoned write still drains.
  assign output_retry_rb_ready = alive_q && (state_q == PASS_IDLE) && !fault;
  assign rebuild_output_member_ready = alive_q && (state_q == PASS_IDLE) && !fault && !hold_write_q &&
      !retry_output_rb_valid;

  assign handoff = rebuild_writer_job_valid && writer_output_job_ready;
  assign pass_parity_next = pass_parity_q || accum_error_s2;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      PASS_IDLE: begin
        if (member_start) begin
          state_next = PASS_XOR;
        end else if (final_start) begin
          state_next = (owner_vote.owner_valid && !owner_vote.empty &&
                        (retry_output_rb.jid.slot == owner_vote.owner_slot)) ? PASS_CHECK : PASS_VERDICT;
        end
      end
      PASS_XOR: begin
        if (xor_end) begin
          state_next = PASS_VERDICT;
        end
      end
      PASS_CHECK: begin
        if (check_valid) begin
          state_next = (pass_parity_q || !check_match) ? PASS_VERDICT : PASS_OFFER;
        end
      end
      PASS_OFFER: begin
        if (handoff) begin
          state_next = PASS_WRITE;
        end
      end
      PASS_WRITE: begin
        if (writer_accum_done_valid) begin
          state_next = PASS_VERDICT;
        end
      end
      PASS_VERDICT: begin
        if (output_rebuild_verdict_take) begin
          state_next = PASS_IDLE;
        end
      end
      default: state_next = PASS_IDLE;
    endcase
  end

  // A fault drops the pass in hand with no verdict. The checkpoints say
  // whether it held a staging buffer or had handed its write on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PASS_IDLE;
    end else if (fault) begin
      state_q <= PASS_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (member_start) begin
      pass_jid_q        <= output_rebuild_member_jid;
      pass_source_q     <= output_rebuild_member_source;
      pass_buffer_q     <= output_rebuild_member_buffer;
      pass_owned_q      <= member_owned;
      pass_write_only_q <= owner_vote.empty;
    end else if (final_start) begin
      pass_jid_q  <= retry_output_rb.jid;
      pass_dest_q <= retry_output_rb.dest_addr;
    end
    if (handoff) begin
      write_slot_q <= pass_jid_q.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q      <= '0;
      pass_parity_q <= 1'b0;
    end else if (member_start || final_start) begin
      column_q      <= '0;
      pass_parity_q <= 1'b0;
    end else begin
      if (read_issue) begin
        column_q <= column_q + 1'b1;
      end
      pass_parity_q <= pass_parity_next;
    end
  end

  // ===========================================================================
  // Checkpoints
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_member_q <= 1'b0;
      hold_xor_q    <= 1'b0;
      hold_write_q  <= 1'b0;
    end else begin
      if (member_start) begin
        hold_member_q <= 1'b1;
      end else if (output_rebuild_verdict_take || fault) begin
        hold_member_q <= 1'b0;
      end
      if (member_start) begin
        hold_xor_q <= 1'b1;
      end else if (xor_end || fault) begin
        hold_xor_q <= 1'b0;
      end
      if (handoff) begin
        hold_write_q <= 1'b1;
      end else if (writer_accum_done_valid) begin
        hold_write_q <= 1'b0;
      end
    end
  end

  assign rebuild_stage_hold = hold_xor_q;
  assign rebuild_stage_source = pass_source_q;
  assign rebuild_output_busy_valid = hold_write_q;
  assign rebuild_output_busy_slot = write_slot_q;

  // The staging buffer is released at the end of the XOR pass, or at once
  // when a fault drops the pass. A member dropped before its verdict also
  // frees its slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_stage_release_valid  <= 1'b0;
      rebuild_output_abandon_valid <= 1'b0;
      rebuild_writer_abort         <= 1'b0;
    end else begin
      rebuild_stage_release_valid  <= hold_xor_q && (xor_end || fault);
      rebuild_output_abandon_valid <= hold_member_q && fault;
      rebuild_writer_abort         <= hold_write_q && fault && !writer_accum_done_valid;
    end
  end

  assign rebuild_stage_release_buffer = pass_buffer_q;
  assign rebuild_output_abandon_slot = pass_jid_q.slot;

  // ===========================================================================
  // Column reads
  // ===========================================================================

  // One column a cycle from the staged member, or from the accumulator for
  // the check pass. The first member after an owner writes without reading.
  assign read_issue = ((state_q == PASS_XOR) || (state_q == PASS_CHECK)) &&
      (column_q != COLUMN_W'(DATA_BEATS));
  assign read_accum = read_issue && ((state_q == PASS_CHECK) || (pass_owned_q && !pass_write_only_q));

  assign rebuild_stage_read_en = read_issue && (state_q == PASS_XOR);
  assign rebuild_stage_read_addr = STAGE_ADDR_W'(column_q) +
      ((pass_buffer_q != '0) ? STAGE_ADDR_W'(DATA_BEATS) : STAGE_ADDR_W'(0));
  assign rebuild_stage_read_column = column_q;

  logic                    read_valid_s1;
  logic                    read_stage_s1;
  logic                    read_accum_s1;
  logic                    read_first_s1;
  logic                    read_last_s1;
  logic [ACCUM_ADDR_W-1:0] read_column_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue && !fault;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_stage_s1  <= (state_q == PASS_XOR);
      read_accum_s1  <= read_accum;
      read_first_s1  <= (column_q == '0);
      read_last_s1   <= (column_q == COLUMN_W'(DATA_BEATS - 1));
      read_column_s1 <= ACCUM_ADDR_W'(column_q);
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic                    accum_read_en;
  logic [ACCUM_ADDR_W-1:0] accum_read_addr;
  logic [     ACCUM_W-1:0] accum_read_data;
  logic                    accum_write_en;
  logic [ACCUM_ADDR_W-1:0] accum_write_addr;
  logic [     ACCUM_W-1:0] accum_write_data;

  assign accum_read_en   = read_accum || writer_accum_read_en;
  assign accum_read_addr = read_accum ? ACCUM_ADDR_W'(column_q) : writer_accum_read_addr;

  lsh_ram_1r1w #(
      .DEPTH(DATA_BEATS),
      .WIDTH(ACCUM_W)
  ) u_accum_ram (
      .clk  (clk),
      .ren  (accum_read_en),
      .raddr(accum_read_addr),
      .rdata(accum_read_data),
      .wen  (accum_write_en),
      .waddr(accum_write_addr),
      .wdata(accum_write_data)
  );

  // The writer takes the row the cycle after its read, with its parity check
  assign accum_writer_read_data = accum_read_data[DATA_W-1:0];
  assign accum_writer_read_error = |(accum_parity(
      accum_read_data[DATA_W-1:0]
  ) ^ accum_read_data[ACCUM_W-1:DATA_W]);

  // ===========================================================================
  // XOR and check pipeline
  // ===========================================================================

  logic                    valid_s2;
  logic                    stage_s2;
  logic                    accum_s2;
  logic                    first_s2;
  logic                    last_s2;
  logic [ACCUM_ADDR_W-1:0] column_s2;
  logic [      DATA_W-1:0] member_s2;
  logic [     ACCUM_W-1:0] row_s2;
  logic [      DATA_W-1:0] sum_s2;
  logic [      DATA_W-1:0] stage_read_data;

  always_comb begin
    stage_read_data = stage_rebuild_read_data[0];
    for (int e = 1; e < NUM_SOURCES; e++) begin
      if (pass_source_q == SOURCE_W'(e)) begin
        stage_read_data = stage_rebuild_read_data[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= read_valid_s1 && !fault;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      stage_s2  <= read_stage_s1;
      accum_s2  <= read_accum_s1;
      first_s2  <= read_first_s1;
      last_s2   <= read_last_s1;
      column_s2 <= read_column_s1;
      member_s2 <= stage_read_data;
      row_s2    <= accum_read_data;
    end
  end

  assign accum_error_s2 = valid_s2 && accum_s2 && |(accum_parity(
      row_s2[DATA_W-1:0]
  ) ^ row_s2[ACCUM_W-1:DATA_W]);
  assign sum_s2 = accum_s2 ? (member_s2 ^ row_s2[DATA_W-1:0]) : member_s2;

  logic                    valid_s3;
  logic                    last_s3;
  logic [ACCUM_ADDR_W-1:0] column_s3;
  logic [     ACCUM_W-1:0] sum_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && stage_s2 && !fault;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && stage_s2) begin
      last_s3   <= last_s2;
      column_s3 <= column_s2;
      sum_s3    <= {accum_parity(sum_s2), sum_s2};
    end
  end

  // Only the owner's member is written, and never in a fault cycle
  assign accum_write_en = valid_s3 && pass_owned_q && owner_vote.owner_valid && !fault;
  assign accum_write_addr = column_s3;
  assign accum_write_data = sum_s3;
  assign xor_end = valid_s3 && last_s3 && (state_q == PASS_XOR);

  assign rebuild_output_accum_write = accum_write_en;
  assign rebuild_output_xor_done = xor_end && !fault;

  /* verilator lint_off UNUSEDSIGNAL */
  // Kept for debug
  logic [CRC_W-1:0] check_crc;
  /* verilator lint_on UNUSEDSIGNAL */

  lsh_crc32c u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (valid_s2 && !stage_s2),
      .beat_first (first_s2),
      .beat_last  (last_s2),
      .beat_adjust(1'b0),
      .beat_data  (row_s2[DATA_W-1:0]),
      .check_valid(check_valid),
      .check_match(check_match),
      .check_crc  (check_crc)
  );

  // ===========================================================================
  // Verdicts and handoff
  // ===========================================================================

  always_ff @(posedge clk) begin
    if ((state_q == PASS_IDLE) && !member_start && final_start) begin
      verdict_q <= '{jid: retry_output_rb.jid, verdict: VERDICT_CRC, begun: 1'b0};
    end else if ((state_q == PASS_XOR) && xor_end) begin
      verdict_q.jid <= pass_jid_q;
      verdict_q.verdict <= !pass_owned_q ? VERDICT_CRC : (pass_parity_next ? VERDICT_PARITY : VERDICT_OK);
      verdict_q.begun <= 1'b0;
    end else if ((state_q == PASS_CHECK) && check_valid) begin
      verdict_q.jid     <= pass_jid_q;
      verdict_q.verdict <= pass_parity_q ? VERDICT_PARITY : VERDICT_CRC;
      verdict_q.begun   <= 1'b0;
    end else if ((state_q == PASS_WRITE) && writer_accum_done_valid) begin
      verdict_q.jid <= pass_jid_q;
      verdict_q.verdict <= writer_accum_done_parity ? VERDICT_PARITY :
          (writer_accum_done_error ? VERDICT_DMA : VERDICT_OK);
      verdict_q.begun <= 1'b1;
    end
  end

  assign rebuild_output_verdict_valid = (state_q == PASS_VERDICT);
  assign rebuild_output_verdict = verdict_q;

  assign rebuild_writer_job_valid = (state_q == PASS_OFFER) && !fault;
  assign rebuild_writer_job = '{
          jid: pass_jid_q,
          dest_addr: pass_dest_q,
          source: SOURCE_W'(SOURCE_ACCUM),
          buffer: '0
      };

  // ===========================================================================
  // Faults and events
  // ===========================================================================

  assign parity_event = !fault && (((state_q == PASS_XOR) && xor_end && pass_owned_q && pass_parity_next) ||
      ((state_q == PASS_CHECK) && check_valid && pass_parity_q) ||
      ((state_q == PASS_WRITE) && writer_accum_done_valid && writer_accum_done_parity));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_retry_rb_fault_valid <= 1'b0;
      output_retry_rb_fault_begun <= 1'b0;
      rebuild_output_parity_valid <= 1'b0;
    end else begin
      output_retry_rb_fault_valid <= fault;
      output_retry_rb_fault_begun <= fault && owner_vote.begun;
      rebuild_output_parity_valid <= parity_event;
    end
  end

  always_ff @(posedge clk) begin
    if (parity_event) begin
      rebuild_output_parity_slot <= owner_vote.owner_slot;
    end
  end

  assign rebuild_output_fsm_illegal = fault;
  assign rebuild_output_fsm_slot = owner_vote.owner_slot;
  assign rebuild_output_owner_fault = owner_fault;

endmodule

// =============================================================================
// lsh_output_stage.sv : unload staging and CRC check of one source
// =============================================================================

module lsh_output_stage
  import lsh_pkg::*;
  import lsh_output_pkg::*;
#(
    parameter logic [SOURCE_W-1:0] SOURCE  = '0,
    parameter bit                  MEMBERS = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // unload from the source
    input  logic                               source_output_unload_valid,
    output logic                               output_source_unload_ready,
    input  logic            [      DATA_W-1:0] source_output_unload_data,
    input  logic                               source_output_unload_last,
    input  lsh_unload_hdr_t                    source_output_unload_hdr,
    input  logic                               source_output_unload_discard,
    // rebuild member awaited
    input  logic                               rebuild_stage_member_valid,
    input  lsh_jid_t                           rebuild_stage_member_jid,
    input  logic                               rebuild_stage_member_adjust,
    input  logic                               rebuild_stage_void_valid,
    input  lsh_jid_t                           rebuild_stage_void_jid,
    output logic                               stage_rebuild_member_filled,
    // Job first beat taken
    output logic                               stage_output_start_valid,
    output logic            [      SLOT_W-1:0] stage_output_start_slot,
    // oldest checked job
    output logic                               stage_output_job_valid,
    output lsh_out_job_t                       stage_output_job,
    output logic                               stage_output_job_crc_ok,
    output logic                               stage_output_job_member,
    input  logic                               output_stage_job_take,
    output logic                               stage_output_draining,
    // staging reads by the writer
    input  logic                               writer_stage_read_en,
    input  logic            [STAGE_ADDR_W-1:0] writer_stage_read_addr,
    output logic            [      DATA_W-1:0] stage_writer_read_data,
    input  logic                               writer_stage_release_valid,
    input  logic            [ STAGE_BUF_W-1:0] writer_stage_release_buffer,
    // control fault
    output logic                               stage_output_fsm_illegal,
    output logic            [      SLOT_W-1:0] stage_output_fsm_slot
);

  typedef enum logic [4:0] {
    BUF_FREE   = 5'b00001,
    BUF_FILL   = 5'b00010,
    BUF_CHECK  = 5'b00100,
    BUF_STAGED = 5'b01000,
    BUF_DRAIN  = 5'b10000
  } buf_state_e;

  logic                         alive_q;
  buf_state_e                   buf_state_q   [STAGE_BUFS];
  buf_state_e                   buf_state_next[STAGE_BUFS];
  logic                         buf_illegal   [STAGE_BUFS];
  lsh_jid_t                     buf_jid_q     [STAGE_BUFS];
  logic       [     ADDR_W-1:0] buf_dest_q    [STAGE_BUFS];
  logic                         buf_crc_ok_q  [STAGE_BUFS];
  logic                         buf_member_q  [STAGE_BUFS];
  logic       [STAGE_BUF_W-1:0] fill_ptr_q;
  logic       [STAGE_BUF_W-1:0] check_ptr_q;
  logic       [STAGE_BUF_W-1:0] issue_ptr_q;
  logic       [     BEAT_W-1:0] beat_q;
  logic                         accept;
  logic                         accept_first;
  logic                         accept_last;
  logic                         check_valid;
  logic                         check_match;
  logic                         discard;
  logic                         fill_live;
  logic                         fill_void;
  logic                         fill_member;
  logic                         fill_member_q;
  logic                         fill_adjust_q;

  // ===========================================================================
  // Unload handshake
  // ===========================================================================

  // Ready is gated by a flop that reset clears, because the buffer states read
  // as free while reset is held and no beat may be taken then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // No beat is taken in the cycle of a discard
  assign output_source_unload_ready = alive_q && !source_output_unload_discard &&
      ((buf_state_q[fill_ptr_q] == BUF_FREE) || (buf_state_q[fill_ptr_q] == BUF_FILL));
  assign accept = source_output_unload_valid && output_source_unload_ready;
  assign accept_first = accept && (beat_q == '0);
  assign accept_last = accept && source_output_unload_last;

  assign stage_output_start_valid = accept_first;
  assign stage_output_start_slot = source_output_unload_hdr.jid.slot;

  // A discard drops the buffer being filled. Buffers already filled belong
  // to unloads that the source completed and are kept.
  assign discard = source_output_unload_discard && (beat_q != '0);

  // ===========================================================================
  // Rebuild members
  // ===========================================================================

  // An unload whose jid is the member awaited, or the void member, never
  // goes to DRAM. The match is made at each first beat, so an unload sent
  // again after a discard is still a member.
  assign fill_live = rebuild_stage_member_valid && (source_output_unload_hdr.jid == rebuild_stage_member_jid);
  assign fill_void = rebuild_stage_void_valid && (source_output_unload_hdr.jid == rebuild_stage_void_jid);
  assign fill_member = MEMBERS && (fill_live || fill_void);

  always_ff @(posedge clk) begin
    if (accept_first) begin
      fill_member_q <= fill_member;
      fill_adjust_q <= MEMBERS && fill_live && rebuild_stage_member_adjust;
    end
  end

  assign stage_rebuild_member_filled = accept_last && fill_member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= '0;
      fill_ptr_q <= '0;
    end else if (discard) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= accept_last ? '0 : beat_q + 1'b1;
      if (accept_last) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Staging write and CRC
  // ===========================================================================

  logic                    write_valid_s1;
  logic                    write_first_s1;
  logic                    write_last_s1;
  logic                    write_adjust_s1;
  logic [STAGE_ADDR_W-1:0] write_addr_s1;
  logic [      DATA_W-1:0] write_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      write_first_s1 <= 1'b0;
      write_last_s1  <= 1'b0;
    end else begin
      write_valid_s1 <= accept;
      write_first_s1 <= accept_first;
      write_last_s1  <= accept_last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      write_addr_s1 <= STAGE_ADDR_W'(beat_q) +
          ((fill_ptr_q != '0) ? STAGE_ADDR_W'(DATA_BEATS) : STAGE_ADDR_W'(0));
      write_data_s1 <= source_output_unload_data;
      write_adjust_s1 <= fill_adjust_q;
    end
  end

  lsh_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(DATA_W)
  ) u_stage_ram (
      .clk  (clk),
      .ren  (writer_stage_read_en),
      .raddr(writer_stage_read_addr),
      .rdata(stage_writer_read_data),
      .wen  (write_valid_s1),
      .waddr(write_addr_s1),
      .wdata(write_data_s1)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Kept for debug and the checker
  logic [CRC_W-1:0] check_crc;
  /* verilator lint_on UNUSEDSIGNAL */

  lsh_crc32c u_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (write_valid_s1),
      .beat_first (write_first_s1),
      .beat_last  (write_last_s1),
      .beat_adjust(write_adjust_s1),
      .beat_data  (write_data_s1),
      .check_valid(check_valid),
      .check_match(check_match),
      .check_crc  (check_crc)
  );

  // CRC results return in fill order, and a buffer cannot be filled again
  // before its own result, so one pointer is enough to match them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ptr_q <= '0;
    end else if (check_valid) begin
      check_ptr_q <= check_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Buffer states
  // ===========================================================================

  assign stage_output_job_valid = (buf_state_q[issue_ptr_q] == BUF_STAGED);
  assign stage_output_job.jid = buf_jid_q[issue_ptr_q];
  assign stage_output_job.dest_addr = buf_dest_q[issue_ptr_q];
  assign stage_output_job.source = SOURCE;
  assign stage_output_job.buffer = issue_ptr_q;
  assign stage_output_job_crc_ok = buf_crc_ok_q[issue_ptr_q];
  assign stage_output_job_member = buf_member_q[issue_ptr_q];

  always_comb begin
    stage_output_draining = 1'b0;
    for (int b = 0; b < STAGE_BUFS; b++) begin
      stage_output_draining = stage_output_draining || (buf_state_q[b] == BUF_DRAIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q <= '0;
    end else if (output_stage_job_take) begin
      issue_ptr_q <= issue_ptr_q + 1'b1;
    end
  end

  for (genvar b = 0; b < STAGE_BUFS; b++) begin : g_buf

    logic fill_start;
    logic fill_end;
    logic check_done;
    logic take;
    logic release_buf;
    logic fill_drop;

    assign fill_start = accept_first && (fill_ptr_q == STAGE_BUF_W'(b));
    assign fill_end = accept_last && (fill_ptr_q == STAGE_BUF_W'(b));
    assign check_done = check_valid && (check_ptr_q == STAGE_BUF_W'(b));
    assign take = output_stage_job_take && (issue_ptr_q == STAGE_BUF_W'(b));
    assign release_buf = writer_stage_release_valid && (writer_stage_release_buffer == STAGE_BUF_W'(b));
    assign fill_drop = discard && (fill_ptr_q == STAGE_BUF_W'(b));

    lsh_fsm_check #(
        .WIDTH($bits(buf_state_e))
    ) u_fsm_check (
        .state  (buf_state_q[b]),
        .illegal(buf_illegal[b])
    );

    always_comb begin
      buf_state_next[b] = buf_state_q[b];
      unique case (buf_state_q[b])
        BUF_FREE: begin
          if (fill_end) begin
            buf_state_next[b] = BUF_CHECK;
          end else if (fill_start) begin
            buf_state_next[b] = BUF_FILL;
          end
        end
        BUF_FILL: begin
          if (fill_drop) begin
            buf_state_next[b] = BUF_FREE;
          end else if (fill_end) begin
            buf_state_next[b] = BUF_CHECK;
          end
        end
        BUF_CHECK: begin
          if (check_done) begin
            buf_state_next[b] = BUF_STAGED;
          end
        end
        BUF_STAGED: begin
          if (take) begin
            buf_state_next[b] = buf_crc_ok_q[b] ? BUF_DRAIN : BUF_FREE;
          end
        end
        BUF_DRAIN: begin
          if (release_buf) begin
            buf_state_next[b] = BUF_FREE;
          end
        end
        default: buf_state_next[b] = BUF_FREE;
      endcase
    end

    // Checkpoint flags, one per stage of the buffer and kept apart from the
    // state register. An upset state is rebuilt from them, so the job in the
    // buffer is neither lost nor overwritten while it drains.
    logic filling_q;
    logic filled_q;
    logic checked_q;
    logic draining_q;
    logic filling_next;
    logic filled_next;
    logic checked_next;
    logic draining_next;

    assign filling_next  = (fill_end || fill_drop) ? 1'b0 : (fill_start ? 1'b1 : filling_q);
    assign filled_next   = fill_end ? 1'b1 : (take ? 1'b0 : filled_q);
    assign checked_next  = check_done ? 1'b1 : (take ? 1'b0 : checked_q);
    assign draining_next = (take && buf_crc_ok_q[b]) ? 1'b1 : (release_buf ? 1'b0 : draining_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filling_q  <= 1'b0;
        filled_q   <= 1'b0;
        checked_q  <= 1'b0;
        draining_q <= 1'b0;
      end else begin
        filling_q  <= filling_next;
        filled_q   <= filled_next;
        checked_q  <= checked_next;
        draining_q <= draining_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_state_q[b] <= BUF_FREE;
      end else if (buf_illegal[b]) begin
        if (draining_next) begin
          buf_state_q[b] <= BUF_DRAIN;
        end else if (checked_next) begin
          buf_state_q[b] <= BUF_STAGED;
        end else if (filled_next) begin
          buf_state_q[b] <= BUF_CHECK;
        end else if (filling_next) begin
          buf_state_q[b] <= BUF_FILL;
        end else begin
          buf_state_q[b] <= BUF_FREE;
        end
      end else begin
        buf_state_q[b] <= buf_state_next[b];
      end
    end

    always_ff @(posedge clk) begin
      if (fill_start) begin
        buf_jid_q[b]    <= source_output_unload_hdr.jid;
        buf_dest_q[b]   <= source_output_unload_hdr.dest_addr;
        buf_member_q[b] <= fill_member;
      end
      if (check_done) begin
        buf_crc_ok_q[b] <= check_match;
      end
    end

  end

  // ===========================================================================
  // Control fault
  // ===========================================================================

  always_comb begin
    stage_output_fsm_illegal = 1'b0;
    stage_output_fsm_slot    = '0;
    for (int b = 0; b < STAGE_BUFS; b++) begin
      if (buf_illegal[b]) begin
        stage_output_fsm_illegal = 1'b1;
        stage_output_fsm_slot    = buf_jid_q[b].slot;
      end
    end
  end

endmodule

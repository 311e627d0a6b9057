// =============================================================================
// lsh_assembler.sv : soft-read assembler, sense packets into bins
// =============================================================================

module lsh_assembler
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ SENSE_W-1:0] s_axis_sense_tdata,
    input  logic [   TID_W-1:0] s_axis_sense_tid,
    input  logic [STROBE_W-1:0] s_axis_sense_tuser,
    input  logic                s_axis_sense_tlast,
    input  logic                s_axis_sense_tvalid,
    output logic                s_axis_sense_tready,

    input logic regs_all_disabled,

    input logic        retry_assembler_expect_valid,
    input lsh_expect_t retry_assembler_expect,

    output logic            assembler_retry_pkt_valid,
    output lsh_pkt_report_t assembler_retry_pkt,
    output logic            assembler_retry_done_valid,
    output lsh_sense_done_t assembler_retry_done,

    output logic         assembler_cwbuf_req_valid,
    input  logic         cwbuf_assembler_req_ready,
    output lsh_buf_req_t assembler_cwbuf_req,
    output logic         assembler_cwbuf_wr_valid,
    output lsh_buf_req_t assembler_cwbuf_wr,
    output logic         assembler_cwbuf_wr_poison,
    input  logic         cwbuf_assembler_rsp_valid,
    input  lsh_buf_rsp_t cwbuf_assembler_rsp,

    output logic       assembler_regs_event_valid,
    output lsh_event_t assembler_regs_event
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int BEAT_COUNT_W = 8;
  localparam int ROW_CNT_W = $clog2(BASE_COLS + 1);
  localparam logic [BIN_W-1:0] BIN_MAX = '1;
  localparam int BIN_SUM_W = BIN_W + 1;
  localparam int NEIGHBOR_WEIGHT_LSB = 2;
  localparam int READ_CNT_W = $clog2(NUM_READ_KINDS + 1);
  localparam int STROBE_CODES = 2 ** STROBE_W;

  typedef logic [NUM_READ_KINDS-1:0] strobe_mask_t;
  typedef logic [STROBE_CODES-1:0] strobe_code_mask_t;
  typedef logic [READ_CNT_W-1:0] read_count_t;

  typedef struct packed {
    logic [SENSE_W-1:0]  data;
    lsh_sense_id_t       jid;
    logic [STROBE_W-1:0] strobe;
    logic                last;
  } sense_beat_t;

  // Packet action
  localparam int CLASS_W = 3;

  typedef enum logic [CLASS_W-1:0] {
    CLASS_DROP,
    CLASS_STALE,
    CLASS_DUPLICATE,
    CLASS_MERGE
  } packet_class_e;

  // Beat action
  typedef enum logic [1:0] {
    OP_NONE,
    OP_WRITE,
    OP_MERGE
  } beat_op_e;

  typedef struct packed {
    beat_op_e            op;
    lsh_sense_id_t       jid;
    logic [STROBE_W-1:0] strobe;
    logic [ROW_W-1:0]    row;
    logic [SENSE_W-1:0]  bits;
    logic                preset;
    logic                report;
    logic                counted;
    lsh_pkt_e            kind;
  } beat_t;

  typedef enum logic [1:0] {
    ST_HEAD = 2'b01,
    ST_BODY = 2'b10
  } packet_state_e;

  function automatic read_count_t read_count(input strobe_mask_t mask);
    read_count_t count;
    count = '0;
    for (int strobe = 0; strobe < NUM_READ_KINDS; strobe++) begin
      count += read_count_t'(mask[strobe]);
    end
    return count;
  endfunction

  function automatic strobe_mask_t strobe_bit(input logic [STROBE_W-1:0] strobe);
    return (int'(strobe) < NUM_READ_KINDS) ? strobe_mask_t'(1) << strobe : '0;
  endfunction

  function automatic strobe_code_mask_t strobe_code_bit(input logic [STROBE_W-1:0] strobe);
    return strobe_code_mask_t'(1) << strobe;
  endfunction

  // ===========================================================================
  // Input skid buffer
  // ===========================================================================

  // Ready comes from a flop, and the reset term keeps it low in reset and
  // high from the first cycle after it.
  sense_beat_t in_beat;
  logic        in_accept;
  logic        in_valid_s0;
  sense_beat_t in_beat_s0;
  logic        skid_valid_s0;
  sense_beat_t skid_beat_s0;
  logic        in_pop_s0;

  assign s_axis_sense_tready = rst_n && !skid_valid_s0;
  assign in_accept = s_axis_sense_tvalid && s_axis_sense_tready;
  assign in_beat = '{
          data: s_axis_sense_tdata,
          jid: s_axis_sense_tid,
          strobe: s_axis_sense_tuser,
          last: s_axis_sense_tlast
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0   <= 1'b0;
      skid_valid_s0 <= 1'b0;
    end else if (in_pop_s0 || !in_valid_s0) begin
      in_valid_s0   <= skid_valid_s0 || in_accept;
      skid_valid_s0 <= 1'b0;
    end else if (in_accept) begin
      skid_valid_s0 <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_pop_s0 || !in_valid_s0) begin
      if (skid_valid_s0) begin
        in_beat_s0 <= skid_beat_s0;
      end else if (in_accept) begin
        in_beat_s0 <= in_beat;
      end
    end else if (in_accept) begin
      skid_beat_s0 <= in_beat;
    end
  end

  // ===========================================================================
  // Slot expectations
  // ===========================================================================

  typedef struct packed {
    logic [SENSE_EPOCH_W-1:0] epoch;
    strobe_mask_t             mask;
    logic                     preset;
    read_count_t              reads;
    strobe_code_mask_t        received;
    logic [ROW_CNT_W-1:0]     rows;
    read_count_t              started;
    read_count_t              returned;
    logic                     error;
  } slot_t;

  // A stage start resets the slot. A clear of the current stage only empties
  // its mask, because its reads still count until they have returned.
  function automatic slot_t apply_expect(input slot_t slot, input lsh_expect_t expectation);
    slot_t next;
    if ((expectation.strobe_mask != '0) || (expectation.jid.epoch != slot.epoch)) begin
      next        = '0;
      next.epoch  = expectation.jid.epoch;
      next.mask   = expectation.strobe_mask;
      next.preset = expectation.neighbor_preset;
      next.reads  = read_count(expectation.strobe_mask);
    end else begin
      next      = slot;
      next.mask = '0;
    end
    return next;
  endfunction

  slot_t                            slot_q           [NUM_SLOTS];

  // ===========================================================================
  // Packet state
  // ===========================================================================

  // Plain bits, so that a fault can hold any value the enums do not name.
  // The open flag repeats the body state, so that a fault in the middle of a
  // counted packet can hand its return to the rest of its beats.
  logic          [             1:0] state_q;
  logic                             state_illegal;
  lsh_sense_id_t                    packet_jid_q;
  logic          [    STROBE_W-1:0] packet_strobe_q;
  logic          [     CLASS_W-1:0] packet_class_q;
  logic                             packet_counted_q;
  logic                             packet_preset_q;
  logic          [BEAT_COUNT_W-1:0] packet_beats_q;
  logic          [   ROW_CNT_W-1:0] packet_rows_q;
  logic                             packet_open_q;

  lsh_fsm_check #(
      .WIDTH(2)
  ) u_state_check (
      .state  (state_q),
      .illegal(state_illegal)
  );

  // A class that no packet can have, seen inside a packet, is handled as a
  // fault of the packet state. Only a fault inside a packet charges its job,
  // because between packets no job is in hand.
  logic packet_fault;
  logic packet_abandon;

  assign packet_fault = state_illegal
                        || ((state_q == ST_BODY) && (packet_class_q > CLASS_W'(CLASS_MERGE)));
  assign packet_abandon = packet_fault && packet_open_q;

  // ===========================================================================
  // Classification at the first beat
  // ===========================================================================

  logic                           load_s1;
  logic                           head_s0;
  logic              [SLOT_W-1:0] head_slot_s0;
  logic                           head_expect_hit_s0;
  slot_t                          head_state_s0;
  strobe_mask_t                   head_strobe_bit_s0;
  strobe_code_mask_t              head_code_bit_s0;
  logic                           head_outstanding_s0;
  packet_class_e                  head_class_s0;
  logic                           head_counted_s0;

  assign head_s0 = (state_q == ST_HEAD);
  assign head_slot_s0 = in_beat_s0.jid.slot;
  assign head_strobe_bit_s0 = strobe_bit(in_beat_s0.strobe);
  assign head_code_bit_s0 = strobe_code_bit(in_beat_s0.strobe);

  // An expectation that arrives with the first beat applies to it.
  assign head_expect_hit_s0 = retry_assembler_expect_valid
                              && (retry_assembler_expect.jid.slot == head_slot_s0);

  // Only the first packet of a strobe in the current stage counts as a
  // return, so a repeat never stands in for a read still in flight.
  always_comb begin
    head_state_s0 = slot_q[head_slot_s0];
    if (head_expect_hit_s0) begin
      head_state_s0 = apply_expect(head_state_s0, retry_assembler_expect);
    end
    head_outstanding_s0 = (head_state_s0.started < head_state_s0.reads);

    head_counted_s0 = 1'b0;
    if (regs_all_disabled) begin
      head_class_s0 = CLASS_DROP;
    end else if (in_beat_s0.jid.epoch != head_state_s0.epoch) begin
      head_class_s0 = CLASS_STALE;
    end else if ((head_state_s0.received & head_code_bit_s0) != '0) begin
      head_class_s0 = CLASS_DUPLICATE;
    end else if (!head_outstanding_s0) begin
      head_class_s0 = CLASS_STALE;
    end else if ((head_state_s0.mask & head_strobe_bit_s0) == '0) begin
      head_class_s0   = CLASS_STALE;
      head_counted_s0 = 1'b1;
    end else begin
      head_class_s0   = CLASS_MERGE;
      head_counted_s0 = 1'b1;
    end
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  packet_class_e                    beat_class_s0;
  lsh_sense_id_t                    beat_jid_s0;
  logic          [    STROBE_W-1:0] beat_strobe_s0;
  logic          [BEAT_COUNT_W-1:0] beat_index_s0;
  logic          [   ROW_CNT_W-1:0] beat_rows_s0;
  beat_t                            beat_s0;

  always_comb begin
    beat_class_s0  = head_s0 ? head_class_s0 : packet_class_e'(packet_class_q);
    beat_jid_s0    = head_s0 ? in_beat_s0.jid : packet_jid_q;
    beat_strobe_s0 = head_s0 ? in_beat_s0.strobe : packet_strobe_q;
    beat_index_s0  = head_s0 ? '0 : packet_beats_q;
    beat_rows_s0   = head_s0 ? head_state_s0.rows : packet_rows_q;

    beat_s0.jid    = beat_jid_s0;
    beat_s0.strobe = beat_strobe_s0;
    beat_s0.row    = ROW_W'(beat_index_s0);
    beat_s0.bits   = in_beat_s0.data;
    beat_s0.preset = head_s0 ? head_state_s0.preset : packet_preset_q;
    beat_s0.report = in_beat_s0.last && (beat_class_s0 != CLASS_DROP);
    beat_s0.counted = head_s0 ? head_counted_s0 : packet_counted_q;

    // Beats past the last column are counted but not merged. A row that the
    // stage has not written yet is written without a merge read, whatever
    // the length and order of the stage's earlier packets.
    beat_s0.op = OP_NONE;
    if ((int'(beat_index_s0) < BASE_COLS) && (beat_class_s0 == CLASS_MERGE)) begin
      if (ROW_CNT_W'(beat_index_s0) < beat_rows_s0) begin
        beat_s0.op = OP_MERGE;
      end else begin
        beat_s0.op = OP_WRITE;
      end
    end

    case (beat_class_s0)
      CLASS_STALE:     beat_s0.kind = PKT_STALE;
      CLASS_DUPLICATE: beat_s0.kind = PKT_DUPLICATE;
      CLASS_MERGE: begin
        beat_s0.kind = (int'(beat_index_s0) == BASE_COLS - 1) ? PKT_MERGED : PKT_MALFORMED;
      end
      default:         beat_s0.kind = PKT_STALE;
    endcase
  end

  // ===========================================================================
  // Packet state update
  // ===========================================================================

  // No beat is taken in the cycle that repairs the state.
  assign in_pop_s0 = load_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_HEAD;
      packet_jid_q     <= '0;
      packet_strobe_q  <= '0;
      packet_class_q   <= CLASS_W'(CLASS_DROP);
      packet_counted_q <= 1'b0;
      packet_preset_q  <= 1'b0;
      packet_beats_q   <= '0;
      packet_rows_q    <= '0;
      packet_open_q    <= 1'b0;
    end else if (packet_fault) begin
      state_q       <= ST_HEAD;
      packet_open_q <= 1'b0;
    end else if (load_s1) begin
      state_q       <= in_beat_s0.last ? ST_HEAD : ST_BODY;
      packet_open_q <= !in_beat_s0.last;
      if (head_s0) begin
        packet_jid_q     <= in_beat_s0.jid;
        packet_strobe_q  <= in_beat_s0.strobe;
        packet_class_q   <= CLASS_W'(head_class_s0);
        packet_counted_q <= head_counted_s0;
        packet_preset_q  <= head_state_s0.preset;
        packet_rows_q    <= head_state_s0.rows;
      end
      if (beat_index_s0 != '1) begin
        packet_beats_q <= beat_index_s0 + 1'b1;
      end else begin
        packet_beats_q <= beat_index_s0;
      end
    end
  end


  // ===========================================================================
  // Merge read issue
  // ===========================================================================

  logic  beat_valid_s1;
  beat_t beat_s1;
  logic  hazard_s1;
  logic  advance_s1;
  logic  beat_valid_s2;
  beat_t beat_s2;
  logic  beat_valid_s3;
  beat_t beat_s3;
  logic  beat_valid_s4;
  beat_t beat_s4;

  function automatic logic same_row_write(
      input logic valid, input beat_op_e op, input logic [SLOT_W-1:0] slot,
      input logic [ROW_W-1:0] row, input logic [SLOT_W-1:0] read_slot,
      input logic [ROW_W-1:0] read_row);
    return valid && (op != OP_NONE) && (slot == read_slot) && (row == read_row);
  endfunction

  // A merge read waits for an older write of its row that has not reached the
  // buffer yet. A write in stage 4 needs no check here, because it wins the
  // bank of the same row in the buffer and holds the read for a cycle.
  logic hazard_s2_s1;
  logic hazard_s3_s1;

  assign hazard_s2_s1 = same_row_write(
      beat_valid_s2, beat_s2.op, beat_s2.jid.slot, beat_s2.row, beat_s1.jid.slot, beat_s1.row
  );
  assign hazard_s3_s1 = same_row_write(
      beat_valid_s3, beat_s3.op, beat_s3.jid.slot, beat_s3.row, beat_s1.jid.slot, beat_s1.row
  );
  assign hazard_s1 = (beat_s1.op == OP_MERGE) && (hazard_s2_s1 || hazard_s3_s1);

  assign assembler_cwbuf_req_valid = beat_valid_s1 && (beat_s1.op == OP_MERGE) && !hazard_s1;
  assign assembler_cwbuf_req = '{
          slot: beat_s1.jid.slot,
          row: beat_s1.row,
          write: 1'b0,
          data: '0
      };

  // A plain write also waits for ready on the read lane, which is where the
  // buffer holds a bank off for an engine that has waited too long.
  assign advance_s1 = beat_valid_s1
                      && ((beat_s1.op == OP_NONE) || (cwbuf_assembler_req_ready && !hazard_s1));
  assign load_s1 = in_valid_s0 && !packet_fault && (!beat_valid_s1 || advance_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else if (load_s1 || advance_s1) begin
      beat_valid_s1 <= load_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1) begin
      beat_s1 <= beat_s0;
    end
  end

  // ===========================================================================
  // Delay to the read data
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_valid_s3 <= 1'b0;
      beat_valid_s4 <= 1'b0;
    end else begin
      beat_valid_s2 <= advance_s1;
      beat_valid_s3 <= beat_valid_s2;
      beat_valid_s4 <= beat_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s1) begin
      beat_s2 <= beat_s1;
    end
    if (beat_valid_s2) begin
      beat_s3 <= beat_s2;
    end
    if (beat_valid_s3) begin
      beat_s4 <= beat_s3;
    end
  end

  // ===========================================================================
  // Bin update and write
  // ===========================================================================

  logic [SENSE_ROW_W-1:0] bins_s4;
  logic [          Z-1:0] bin_carry_s4;
  logic                   merge_data_s4;
  logic                   neighbor_read_s4;
  logic [      BIN_W-1:0] first_bin_s4;

  assign merge_data_s4 = (beat_s4.op == OP_MERGE);
  assign neighbor_read_s4 = (beat_s4.strobe == NEIGHBOR_STROBE);

  // The first packet of a stage starts from the preset neighbor bit
  assign first_bin_s4 = BIN_W'({beat_s4.preset, NEIGHBOR_WEIGHT_LSB'(0)});

  // A neighbor read adds 4 and a victim read 1. A carry saturates the bin,
  // which no legal stage can cause.
  always_comb begin
    for (int lane = 0; lane < Z; lane++) begin
      logic [BIN_W-1:0] old_bin;
      logic [BIN_W-1:0] add_bin;
      logic [BIN_SUM_W-1:0] sum_bin;
      old_bin = merge_data_s4 ? cwbuf_assembler_rsp.data[lane*BIN_W+:BIN_W] : first_bin_s4;
      add_bin = neighbor_read_s4 ? BIN_W'({beat_s4.bits[lane], NEIGHBOR_WEIGHT_LSB'(0)}) :
          BIN_W'(beat_s4.bits[lane]);
      sum_bin = BIN_SUM_W'(old_bin) + BIN_SUM_W'(add_bin);
      bin_carry_s4[lane] = sum_bin[BIN_W];
      if (bin_carry_s4[lane]) begin
        bins_s4[lane*BIN_W+:BIN_W] = BIN_MAX;
      end else begin
        bins_s4[lane*BIN_W+:BIN_W] = sum_bin[BIN_W-1:0];
      end
    end
  end

  // A merge read with bad parity is written back poisoned, so the engine load
  // that reads the row reports it.
  assign assembler_cwbuf_wr_valid = beat_valid_s4 && (beat_s4.op != OP_NONE);
  assign assembler_cwbuf_wr = '{
          slot: beat_s4.jid.slot,
          row: beat_s4.row,
          write: 1'b1,
          data: bins_s4
      };
  assign assembler_cwbuf_wr_poison = merge_data_s4 && cwbuf_assembler_rsp_valid
                                     && cwbuf_assembler_rsp.parity_error;

  // ===========================================================================
  // Packet end
  // ===========================================================================

  logic        [SLOT_W-1:0] tail_slot_s4;
  logic                     tail_expect_hit_s4;
  logic                     tail_current_s4;
  lsh_pkt_e                 tail_kind_s4;
  logic                     tail_return_s4;
  logic                     tail_counted_s4;
  read_count_t              tail_returned_s4;
  logic                     tail_done_s4;
  logic                     tail_error_s4;

  assign tail_slot_s4 = beat_s4.jid.slot;
  assign tail_expect_hit_s4 = retry_assembler_expect_valid
                              && (retry_assembler_expect.jid.slot == tail_slot_s4);

  // A packet whose stage was left during its beats is stale at its end.
  assign tail_current_s4 = !tail_expect_hit_s4
                           && (slot_q[tail_slot_s4].epoch == beat_s4.jid.epoch)
                           && (slot_q[tail_slot_s4].mask != '0);

  always_comb begin
    tail_kind_s4 = beat_s4.kind;
    if ((beat_s4.kind inside {PKT_MERGED, PKT_MALFORMED}) && !tail_current_s4) begin
      tail_kind_s4 = PKT_STALE;
    end
  end

  // Every counted packet is a return for the retry sequencer, even when its
  // stage was left. Only returns of the current stage end a stage here.
  assign tail_return_s4 = beat_valid_s4 && beat_s4.report && beat_s4.counted;
  assign tail_counted_s4 = tail_return_s4 && tail_current_s4;
  assign tail_returned_s4 = slot_q[tail_slot_s4].returned + 1'b1;
  assign tail_done_s4 = tail_counted_s4 && (tail_returned_s4 == slot_q[tail_slot_s4].reads);
  assign tail_error_s4 = slot_q[tail_slot_s4].error || (tail_kind_s4 == PKT_MALFORMED);

  // ===========================================================================
  // Slot expectation update
  // ===========================================================================

  logic head_return_s0;
  logic row_write_s0;

  assign head_return_s0 = load_s1 && head_s0 && head_counted_s0;
  assign row_write_s0   = load_s1 && (beat_s0.op == OP_WRITE);

  // A fault inside a packet leaves the stage of that packet, so the stage is
  // reissued. A counted packet cut open by the fault gives its count back, and
  // the rest of its beats count again as one stale packet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_t next;
        next = slot_q[slot];
        if (retry_assembler_expect_valid && (int'(retry_assembler_expect.jid.slot) == slot)) begin
          next = apply_expect(next, retry_assembler_expect);
        end
        if (packet_abandon && (int'(packet_jid_q.slot) == slot)
            && (packet_jid_q.epoch == next.epoch)) begin
          next.mask = '0;
          if (packet_counted_q && (next.started != '0)) begin
            next.received = next.received & ~strobe_code_bit(packet_strobe_q);
            next.started  = next.started - 1'b1;
          end
        end
        if (head_return_s0 && (int'(head_slot_s0) == slot)) begin
          next.received = next.received | head_code_bit_s0;
          next.started  = next.started + 1'b1;
        end
        if (row_write_s0 && (int'(beat_jid_s0.slot) == slot)
            && (beat_jid_s0.epoch == next.epoch)) begin
          next.rows = ROW_CNT_W'(beat_index_s0) + 1'b1;
        end
        if (tail_counted_s4 && (int'(tail_slot_s4) == slot)) begin
          next.returned = tail_returned_s4;
          next.error    = tail_error_s4;
        end
        slot_q[slot] <= next;
      end
    end
  end


  // ===========================================================================
  // Reports and events
  // ===========================================================================

  logic          fault_done_pending;
  logic          fault_event_pending;
  lsh_sense_id_t fault_jid;
  logic          tail_report_s4;
  logic          tail_event_s4;

  assign tail_report_s4 = beat_valid_s4 && beat_s4.report;
  assign tail_event_s4  = tail_report_s4 && (tail_kind_s4 != PKT_MERGED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_done_pending  <= 1'b0;
      fault_event_pending <= 1'b0;
      fault_jid           <= '0;
    end else if (packet_fault) begin
      fault_done_pending  <= packet_abandon || (fault_done_pending && tail_done_s4);
      fault_event_pending <= 1'b1;
      fault_jid           <= packet_jid_q;
    end else begin
      if (!tail_done_s4) begin
        fault_done_pending <= 1'b0;
      end
      if (!tail_event_s4) begin
        fault_event_pending <= 1'b0;
      end
    end
  end

  logic       [SLOT_W-1:0] event_slot_q;
  lsh_event_e              event_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembler_retry_pkt_valid  <= 1'b0;
      assembler_retry_pkt        <= '0;
      assembler_retry_done_valid <= 1'b0;
      assembler_retry_done       <= '0;
      assembler_regs_event_valid <= 1'b0;
      event_slot_q               <= '0;
      event_code_q               <= EV_NONE;
    end else begin
      assembler_retry_pkt_valid <= tail_return_s4;
      if (tail_return_s4) begin
        assembler_retry_pkt <= '{jid: beat_s4.jid, strobe: beat_s4.strobe, kind: tail_kind_s4};
      end

      assembler_retry_done_valid <= tail_done_s4 || fault_done_pending;
      if (tail_done_s4) begin
        assembler_retry_done <= '{jid: beat_s4.jid, error: tail_error_s4, fault: 1'b0};
      end else if (fault_done_pending) begin
        assembler_retry_done <= '{jid: fault_jid, error: 1'b0, fault: 1'b1};
      end

      assembler_regs_event_valid <= tail_event_s4 || fault_event_pending;
      if (tail_event_s4) begin
        event_slot_q <= tail_slot_s4;
        case (tail_kind_s4)
          PKT_DUPLICATE: event_code_q <= EV_SENSE_DUPLICATE;
          PKT_MALFORMED: event_code_q <= EV_SENSE_MALFORMED;
          default:       event_code_q <= EV_SENSE_STALE;
        endcase
      end else if (fault_event_pending) begin
        event_slot_q <= fault_jid.slot;
        event_code_q <= EV_FSM_ILLEGAL;
      end
    end
  end

  assign assembler_regs_event = '{unit: UNIT_ASSEMBLER, slot: event_slot_q, code: event_code_q};

endmodule

// =============================================================================
// lsh_assembler_checker.sv : soft-read assembler assertions
// =============================================================================

// A checker takes every port of its module by name, and not every bit is checked.
/* verilator lint_off UNUSEDSIGNAL */
module lsh_assembler_checker
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ SENSE_W-1:0] s_axis_sense_tdata,
    input logic [   TID_W-1:0] s_axis_sense_tid,
    input logic [STROBE_W-1:0] s_axis_sense_tuser,
    input logic                s_axis_sense_tlast,
    input logic                s_axis_sense_tvalid,
    input logic                s_axis_sense_tready,

    input logic regs_all_disabled,

    input logic        retry_assembler_expect_valid,
    input lsh_expect_t retry_assembler_expect,

    input logic            assembler_retry_pkt_valid,
    input lsh_pkt_report_t assembler_retry_pkt,
    input logic            assembler_retry_done_valid,
    input lsh_sense_done_t assembler_retry_done,

    input logic         assembler_cwbuf_req_valid,
    input logic         cwbuf_assembler_req_ready,
    input lsh_buf_req_t assembler_cwbuf_req,
    input logic         assembler_cwbuf_wr_valid,
    input lsh_buf_req_t assembler_cwbuf_wr,
    input logic         assembler_cwbuf_wr_poison,
    input logic         cwbuf_assembler_rsp_valid,
    input lsh_buf_rsp_t cwbuf_assembler_rsp,

    input logic       assembler_regs_event_valid,
    input lsh_event_t assembler_regs_event,

    input logic [Z-1:0] bin_carry_s4
);

  localparam int MERGE_LATENCY = 3;

  // ===========================================================================
  // Sense stream
  // ===========================================================================

  a_sense_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_sense_tready);

  a_sense_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_sense_tvalid && !s_axis_sense_tready
    |=> s_axis_sense_tvalid
        && $stable(
      {s_axis_sense_tdata, s_axis_sense_tid, s_axis_sense_tuser, s_axis_sense_tlast}
  ));

  // ===========================================================================
  // Buffer lanes
  // ===========================================================================

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && !cwbuf_assembler_req_ready
    |=> assembler_cwbuf_req_valid && $stable(
      assembler_cwbuf_req
  ));

  a_read_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid |-> !assembler_cwbuf_req.write);

  a_write_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid |-> assembler_cwbuf_wr.write);

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!assembler_cwbuf_req_valid || int'(assembler_cwbuf_req.row) < BASE_COLS)
    && (!assembler_cwbuf_wr_valid || int'(assembler_cwbuf_wr.row) < BASE_COLS));

  // Merge write-back timing
  a_read_written_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && cwbuf_assembler_req_ready
    |-> ##MERGE_LATENCY cwbuf_assembler_rsp_valid && assembler_cwbuf_wr_valid
        && (assembler_cwbuf_wr.slot == $past(
      assembler_cwbuf_req.slot, MERGE_LATENCY
  )) && (assembler_cwbuf_wr.row == $past(
      assembler_cwbuf_req.row, MERGE_LATENCY
  )));

  // Every write left s1 with ready for its row, so a bank that the buffer
  // holds for an engine sees no assembler write three cycles later.
  a_write_had_ready :
  assert property (@(posedge clk) disable iff (!rst_n) assembler_cwbuf_wr_valid |-> $past(
      cwbuf_assembler_req_ready, MERGE_LATENCY
  ) && (assembler_cwbuf_wr.slot == $past(
      assembler_cwbuf_req.slot, MERGE_LATENCY
  )) && (assembler_cwbuf_wr.row == $past(
      assembler_cwbuf_req.row, MERGE_LATENCY
  )));

  a_poison_only_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid && assembler_cwbuf_wr_poison
    |-> cwbuf_assembler_rsp_valid && cwbuf_assembler_rsp.parity_error);

  // Read never overtakes write
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && cwbuf_assembler_req_ready
    |-> ##1 !(assembler_cwbuf_wr_valid
              && (assembler_cwbuf_wr.slot == $past(
      assembler_cwbuf_req.slot, 1
  )) && (assembler_cwbuf_wr.row == $past(
      assembler_cwbuf_req.row, 1
  ))) ##1 !(assembler_cwbuf_wr_valid && (assembler_cwbuf_wr.slot == $past(
      assembler_cwbuf_req.slot, 2
  )) && (assembler_cwbuf_wr.row == $past(
      assembler_cwbuf_req.row, 2
  ))));

  // ===========================================================================
  // Reports
  // ===========================================================================

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_regs_event_valid
    |-> (assembler_regs_event.unit == UNIT_ASSEMBLER)
        && (assembler_regs_event.code inside {EV_FSM_ILLEGAL, EV_SENSE_STALE,
                                              EV_SENSE_DUPLICATE, EV_SENSE_MALFORMED}));

  a_event_with_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_retry_pkt_valid && (assembler_retry_pkt.kind != PKT_MERGED)
    |-> assembler_regs_event_valid && (assembler_regs_event.slot == assembler_retry_pkt.jid.slot));

  // Only counted packets reported
  a_report_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_retry_pkt_valid |-> (assembler_retry_pkt.kind != PKT_DUPLICATE));

  // Stage end on last read
  a_done_with_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_retry_done_valid && !assembler_retry_done.fault
    |-> assembler_retry_pkt_valid && (assembler_retry_pkt.jid == assembler_retry_done.jid));

  a_done_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_retry_done_valid && !assembler_retry_done.fault
    && (assembler_retry_pkt.kind == PKT_MALFORMED)
    |-> assembler_retry_done.error);

  // ===========================================================================
  // Neighbor stages
  // ===========================================================================

  // Stage of each slot as the expectations give it, and its counted packets
  typedef struct packed {
    logic [SENSE_EPOCH_W-1:0] epoch;
    logic                     neighbor;
    logic                     preset;
    logic [3:0]               reads;
    logic [3:0]               counted;
  } stage_track_t;

  stage_track_t stage_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) stage_q[slot] <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        stage_track_t next;
        next = stage_q[slot];
        if (assembler_retry_pkt_valid && (int'(assembler_retry_pkt.jid.slot) == slot)
            && (assembler_retry_pkt.jid.epoch == next.epoch)) begin
          next.counted = next.counted + 1'b1;
        end
        if (retry_assembler_expect_valid && (int'(retry_assembler_expect.jid.slot) == slot)
            && ((retry_assembler_expect.strobe_mask != '0)
                || (retry_assembler_expect.jid.epoch != next.epoch))) begin
          next.epoch = retry_assembler_expect.jid.epoch;
          next.neighbor = retry_assembler_expect.strobe_mask[NEIGHBOR_STROBE]
              || retry_assembler_expect.neighbor_preset;
          next.preset = retry_assembler_expect.neighbor_preset;
          next.reads = 4'($countones(retry_assembler_expect.strobe_mask));
          next.counted = '0;
        end
        stage_q[slot] <= next;
      end
    end
  end

  stage_track_t write_stage;
  stage_track_t report_stage;
  logic         neighbor_merged;

  assign write_stage = stage_q[assembler_cwbuf_wr.slot];
  assign report_stage = stage_q[assembler_retry_pkt.jid.slot];
  assign neighbor_merged = assembler_retry_pkt_valid && (assembler_retry_pkt.kind == PKT_MERGED)
      && (assembler_retry_pkt.strobe == NEIGHBOR_STROBE)
      && (assembler_retry_pkt.jid.epoch == report_stage.epoch);

  // A neighbor stage has one or three victim reads and either a neighbor
  // read or a preset neighbor bit.
  a_expect_neighbor_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_assembler_expect_valid
    && (retry_assembler_expect.strobe_mask[NEIGHBOR_STROBE]
        || retry_assembler_expect.neighbor_preset)
    |-> !(retry_assembler_expect.strobe_mask[NEIGHBOR_STROBE]
          && retry_assembler_expect.neighbor_preset)
        && ($countones(
      retry_assembler_expect.strobe_mask[NEIGHBOR_STROBE-1:0]
  ) <= NEIGHBOR_MAX_VICTIM_READS));

  // No bin overflow
  a_neighbor_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid && write_stage.neighbor |-> (bin_carry_s4 == '0));

  c_neighbor_merged_first :
  cover property (@(posedge clk) disable iff (!rst_n)
    neighbor_merged && (report_stage.counted == '0));

  c_neighbor_merged_between :
  cover property (@(posedge clk) disable iff (!rst_n)
    neighbor_merged && (report_stage.counted != '0)
    && (report_stage.counted + 1'b1 != report_stage.reads));

  c_neighbor_merged_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    neighbor_merged && (report_stage.counted != '0)
    && (report_stage.counted + 1'b1 == report_stage.reads));

  c_preset_stage_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
    assembler_retry_pkt_valid && (assembler_retry_pkt.kind == PKT_MERGED)
    && (assembler_retry_pkt.jid.epoch == report_stage.epoch) && report_stage.preset);

  // ===========================================================================
  // Rows of the current stage
  // ===========================================================================

  // A merge write-back comes with the read response of its row, and it must
  // follow a write of that row in the same stage.
  logic [BASE_COLS-1:0] rows_written_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) rows_written_q[slot] <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic [BASE_COLS-1:0] next;
        next = rows_written_q[slot];
        if (assembler_cwbuf_wr_valid && (int'(assembler_cwbuf_wr.slot) == slot)
            && (int'(assembler_cwbuf_wr.row) < BASE_COLS)) begin
          next[assembler_cwbuf_wr.row] = 1'b1;
        end
        if (retry_assembler_expect_valid && (int'(retry_assembler_expect.jid.slot) == slot)
            && ((retry_assembler_expect.strobe_mask != '0)
                || (retry_assembler_expect.jid.epoch != stage_q[slot].epoch))) begin
          next = '0;
        end
        rows_written_q[slot] <= next;
      end
    end
  end

  a_merge_row_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid && cwbuf_assembler_rsp_valid
    |-> rows_written_q[assembler_cwbuf_wr.slot][assembler_cwbuf_wr.row]);

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_sense_tready,
        assembler_retry_pkt_valid,
        assembler_retry_done_valid,
        assembler_cwbuf_req_valid,
        assembler_cwbuf_wr_valid,
        assembler_regs_event_valid
      }
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

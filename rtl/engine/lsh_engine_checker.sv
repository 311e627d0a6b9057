// =============================================================================
// lsh_engine_checker.sv : engine port and job assertions
// =============================================================================

module lsh_engine_checker
  import lsh_pkg::*;
#(
    parameter int ENGINE_ID = 0
) (
    input logic clk,
    // The reset both clears the scoreboard and disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic         sched_engine_dispatch_valid,
    input logic         engine_sched_dispatch_ready,
    // Only the slot of a dispatch and the code of an event are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lsh_job_ctx_t sched_engine_dispatch,
    input logic         sched_engine_revoke_valid,
    input logic         engine_sched_revoke_ack_valid,
    input logic         engine_sched_revoke_ack_hit,
    input logic         engine_sched_start_valid,
    input logic         engine_sched_end_valid,

    input logic         engine_cwbuf_req_valid,
    input logic         cwbuf_engine_req_ready,
    input lsh_buf_req_t engine_cwbuf_req,

    input logic            engine_retry_result_valid,
    input logic            retry_engine_result_ready,
    input lsh_dec_result_t engine_retry_result,

    input logic                         engine_output_unload_valid,
    input logic                         output_engine_unload_ready,
    input logic            [DATA_W-1:0] engine_output_unload_data,
    input logic                         engine_output_unload_last,
    input lsh_unload_hdr_t              engine_output_unload_hdr,
    input logic                         engine_output_unload_discard,

    input logic       engine_regs_event_valid,
    input lsh_event_t engine_regs_event,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic              loaded_slot_valid,
    input logic [SLOT_W-1:0] loaded_slot,
    input logic              load_write_valid,
    input logic              load_write_bank,
    input logic              decode_write_enable,
    input logic              decode_bank,
    input logic              unload_read_valid,
    input logic              unload_read_bank,

    input logic               record_write_start,
    input logic               record_write_busy,
    input logic               record_advance,
    input logic               record_ready,
    input logic [LAYER_W-1:0] record_next_layer,
    input logic [LAYER_W-1:0] release_layer
);

  localparam int JobsMax = 3;

  logic dispatch_fire;
  logic result_fire;
  logic unload_fire;

  assign dispatch_fire = sched_engine_dispatch_valid && engine_sched_dispatch_ready;
  assign result_fire   = engine_retry_result_valid && retry_engine_result_ready;
  assign unload_fire   = engine_output_unload_valid && output_engine_unload_ready;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_cwbuf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_cwbuf_req_valid && !cwbuf_engine_req_ready
    |=> engine_cwbuf_req_valid && $stable(
      engine_cwbuf_req
  ));

  a_cwbuf_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_cwbuf_req_valid |-> !engine_cwbuf_req.write && (int'(engine_cwbuf_req.row) < BASE_COLS));

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_retry_result_valid && !retry_engine_result_ready
    |=> engine_retry_result_valid && $stable(
      engine_retry_result
  ));

  // A discard restarts the unload at column 0, so the held beat may change.
  a_unload_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_output_unload_valid && !output_engine_unload_ready && !engine_output_unload_discard
    |=> engine_output_unload_discard || engine_output_unload_valid && $stable(
      engine_output_unload_data
  ) && $stable(
      engine_output_unload_last
  ) && $stable(
      engine_output_unload_hdr
  ));

  a_revoke_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_engine_revoke_valid |=> engine_sched_revoke_ack_valid);

  a_revoke_no_spurious_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_engine_revoke_valid |=> !engine_sched_revoke_ack_valid);

  a_revoke_blocks_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_engine_revoke_valid |-> !engine_sched_start_valid);

  a_end_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_sched_end_valid |-> engine_retry_result_valid);

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_regs_event_valid |-> (engine_regs_event.code inside {EV_FSM_ILLEGAL, EV_PTR_REPAIRED, EV_PTR_FATAL})
        && (int'(engine_regs_event.unit) == int'(UNIT_ENGINE0) + ENGINE_ID));

  // ===========================================================================
  // One result per dispatch
  // ===========================================================================

  logic [NUM_SLOTS-1:0] held_q;
  logic [NUM_SLOTS-1:0] resulted_q;
  logic [   SLOT_W-1:0] revoke_slot_q;
  int                   jobs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= '0;
      resulted_q    <= '0;
      revoke_slot_q <= '0;
      jobs_q        <= 0;
    end else begin
      revoke_slot_q <= loaded_slot;
      if (engine_sched_revoke_ack_valid && engine_sched_revoke_ack_hit) begin
        held_q[revoke_slot_q] <= 1'b0;
      end
      if (result_fire) begin
        held_q[engine_retry_result.jid.slot] <= 1'b0;
      end
      // The unload may begin before the result is taken.
      if (engine_sched_end_valid) begin
        resulted_q[engine_retry_result.jid.slot] <= engine_retry_result.converged;
      end
      if (dispatch_fire) begin
        held_q[sched_engine_dispatch.jid.slot] <= 1'b1;
        resulted_q[sched_engine_dispatch.jid.slot] <= 1'b0;
      end
      jobs_q <= jobs_q + int'(dispatch_fire) - int'(result_fire)
          - int'(engine_sched_revoke_ack_valid && engine_sched_revoke_ack_hit);
    end
  end

  a_dispatch_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_fire |-> !held_q[sched_engine_dispatch.jid.slot]);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_fire |-> held_q[engine_retry_result.jid.slot]);

  a_jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (jobs_q >= 0) && (jobs_q <= JobsMax));

  a_revoke_hit_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_engine_revoke_valid |=> !engine_sched_revoke_ack_hit || $past(
      loaded_slot_valid
  ));

  a_result_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_retry_result_valid |-> !(engine_retry_result.converged
        && (engine_retry_result.aborted || engine_retry_result.fault
            || engine_retry_result.parity_error)));

  a_result_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_retry_result_valid && engine_retry_result.stalled |-> !engine_retry_result.converged
        && !engine_retry_result.aborted && !engine_retry_result.fault
        && !engine_retry_result.parity_error && (engine_retry_result.iterations != '0));

  // ===========================================================================
  // Unload
  // ===========================================================================

  int unload_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_beat_q <= 0;
    end else if (engine_output_unload_discard) begin
      unload_beat_q <= 0;
    end else if (unload_fire) begin
      unload_beat_q <= engine_output_unload_last ? 0 : unload_beat_q + 1;
    end
  end

  a_unload_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_fire |-> engine_output_unload_last == (unload_beat_q == INFO_COLS - 1));

  a_unload_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_fire && (unload_beat_q == 0) |-> resulted_q[engine_output_unload_hdr.jid.slot]);

  a_unload_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_fire && !engine_output_unload_last
    |=> !engine_output_unload_valid || engine_output_unload_discard || $stable(
      engine_output_unload_hdr
  ));

  // ===========================================================================
  // APP bank ownership
  // ===========================================================================

  a_load_not_decode_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_write_valid && decode_write_enable |-> load_write_bank != decode_bank);

  a_unload_not_decode_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_read_valid && decode_write_enable |-> unload_read_bank != decode_bank);

  a_unload_not_load_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_read_valid && load_write_valid |-> unload_read_bank != load_write_bank);

  // ===========================================================================
  // Check records
  // ===========================================================================

  a_record_write_whole :
  assert property (@(posedge clk) disable iff (!rst_n) record_write_start |-> !record_write_busy);

  a_record_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_advance |-> record_ready && (record_next_layer == release_layer));

  c_record_wait :
  cover property (@(posedge clk) disable iff (!rst_n) !record_ready ##1 record_ready);

  c_revoke_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_sched_revoke_ack_valid && engine_sched_revoke_ack_hit);

  c_unload_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    engine_output_unload_valid && !output_engine_unload_ready);

endmodule

// =============================================================================
// lsh_bf_checker.sv : first-pass engine port and job assertions
// =============================================================================

module lsh_bf_checker
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    // The reset both clears the job count and disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic bf_regs_fp_unusable,

    input logic                       sched_bf_dispatch_valid,
    input logic                       bf_sched_dispatch_ready,
    input lsh_job_ctx_t               sched_bf_dispatch,
    input logic                       sched_bf_dispatch_stop,
    input logic                       bf_sched_start_valid,
    input logic                       bf_sched_end_valid,
    input logic         [CYCLE_W-1:0] bf_sched_end_cycles,
    input lsh_jid_t                   bf_sched_end_jid,

    input logic         bf_cwbuf_req_valid,
    input logic         cwbuf_bf_req_ready,
    input lsh_buf_req_t bf_cwbuf_req,

    input logic            bf_retry_result_valid,
    input logic            retry_bf_result_ready,
    input lsh_dec_result_t bf_retry_result,

    input logic                         bf_output_unload_valid,
    input logic                         output_bf_unload_ready,
    input logic            [DATA_W-1:0] bf_output_unload_data,
    input logic                         bf_output_unload_last,
    input lsh_unload_hdr_t              bf_output_unload_hdr,
    input logic                         bf_output_unload_discard,

    input logic [1:0] busy,
    input logic       tail,
    input logic       walk_start,

    input logic                         decode_done_valid,
    input lsh_bf_outcome_t              decode_outcome,
    input logic            [ITER_W-1:0] decode_cap,
    input logic                         decode_active,
    input logic                         decode_illegal,
    input lsh_bf_tag_t                  decode_issue,
    input logic                         decode_stopped,
    input lsh_bf_tag_t                  write_tag,
    input logic                         flip_any,
    input logic                         x_write,
    input logic                         load_active,
    input logic                         load_illegal,
    input logic                         unload_active,
    input logic                         unload_illegal,
    input logic                         walk_illegal
);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_dispatch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_bf_dispatch_valid && !bf_sched_dispatch_ready |=> sched_bf_dispatch_valid
      && $stable(
      sched_bf_dispatch
  ));

  a_cwbuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_cwbuf_req_valid && !cwbuf_bf_req_ready |=> bf_cwbuf_req_valid && $stable(
      bf_cwbuf_req
  ));

  a_cwbuf_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_cwbuf_req_valid |-> !bf_cwbuf_req.write && (int'(bf_cwbuf_req.row) < BASE_COLS));

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_retry_result_valid && !retry_bf_result_ready |=> bf_retry_result_valid
      && $stable(
      bf_retry_result
  ));

  // A discard drops the beat on offer, so only it may take the valid back.
  a_unload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_output_unload_valid && !output_bf_unload_ready |=> (bf_output_unload_valid
      && $stable(
      bf_output_unload_data
  ) && $stable(
      bf_output_unload_last
  ) && $stable(
      bf_output_unload_hdr
  )) || bf_output_unload_discard);

  a_discard_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_output_unload_discard |-> !bf_output_unload_valid);

  // ===========================================================================
  // Jobs
  // ===========================================================================

  logic dispatch_fire;
  logic result_fire;
  logic [1:0] in_engine_q;

  assign dispatch_fire = sched_bf_dispatch_valid && bf_sched_dispatch_ready;
  assign result_fire   = bf_retry_result_valid && retry_bf_result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_engine_q <= '0;
    end else begin
      in_engine_q <= in_engine_q + 2'(dispatch_fire) - 2'(result_fire);
    end
  end

  a_result_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) bf_retry_result_valid |-> in_engine_q != '0);

  a_two_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_fire |-> in_engine_q < 2'd2);

  a_dispatch_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_fire |-> !busy[tail]);

  a_end_per_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_fire |=> bf_sched_end_valid);

  a_end_only_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) bf_sched_end_valid |-> $past(result_fire));

  a_end_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_sched_end_valid |-> bf_sched_end_cycles == $past(
      bf_retry_result.cycles
  ));

  a_end_jid :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_sched_end_valid |-> bf_sched_end_jid == $past(
      bf_retry_result.jid
  ));

  // A job stopped on its way in leaves with no load and no decode.
  logic [1:0] stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= '0;
    end else begin
      if (result_fire) begin
        stopped_q <= {1'b0, stopped_q[1]};
      end
      if (dispatch_fire && sched_bf_dispatch_stop) begin
        stopped_q[1'(in_engine_q-2'(result_fire))] <= 1'b1;
      end
    end
  end

  a_stopped_dispatch_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_retry_result_valid && stopped_q[0] |-> bf_retry_result.aborted
          && bf_retry_result.cycles == '0 && !bf_retry_result.converged);

  a_walk_idle_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> (busy == '0) && !decode_active && !load_active && !unload_active);

  a_start_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) bf_sched_start_valid |-> busy != '0);

  // ===========================================================================
  // Decode timing
  // ===========================================================================

  a_decode_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_done_valid |-> decode_outcome.cycles <= fp_capped_decode(
      decode_cap
  ));

  // Column 0 of each iteration after the first comes exactly BASE_COLS cycles
  // after column 0 of the one before.
  logic [15:0] since_first_q;
  logic        first_seen_q;
  logic        first_column;

  assign first_column = decode_issue.valid && !decode_issue.syndrome && (decode_issue.column == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first_q <= '0;
      first_seen_q  <= 1'b0;
    end else begin
      if (first_column) begin
        since_first_q <= 16'd1;
        first_seen_q  <= 1'b1;
      end else if (since_first_q != '1) begin
        since_first_q <= since_first_q + 1'b1;
      end
      if (decode_issue.valid && decode_issue.syndrome) begin
        first_seen_q <= 1'b0;
      end
    end
  end

  a_iteration_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_column && first_seen_q && (decode_issue.iteration > 1) |->
      since_first_q == 16'(BASE_COLS));

  a_column_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_issue.valid && !decode_issue.syndrome |=> !decode_issue.valid
      || decode_issue.syndrome || (decode_issue.column == ($past(
      decode_issue.column
  ) == COL_W'(BASE_COLS - 1) ? '0 : $past(
      decode_issue.column
  ) + 1'b1)));

  // The columns after the stop column never write x, whatever the unload can
  // show of them.
  a_no_write_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) decode_stopped |-> !x_write);

  // Flips of the slot in the x write stage, two stages after the flips are
  // made
  logic [1:0] flip_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_any_q <= '0;
    end else begin
      flip_any_q <= {flip_any_q[0], flip_any};
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_zero_iterations :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_done_valid && decode_outcome.converged && decode_outcome.iterations == '0);
  c_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_done_valid && decode_outcome.converged && decode_outcome.iterations != '0);
  c_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_done_valid && !decode_outcome.converged && !decode_outcome.aborted
      && !decode_outcome.fault);
  c_unusable :
  cover property (@(posedge clk) disable iff (!rst_n) dispatch_fire && bf_regs_fp_unusable);
  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) result_fire && bf_retry_result.aborted);
  c_flips_discarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_stopped && write_tag.valid && !write_tag.syndrome && flip_any_q[1]);
  c_decode_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) decode_illegal && decode_active);
  c_load_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) load_illegal && load_active);
  c_unload_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) unload_illegal && unload_active);
  c_walk_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) walk_illegal);
  c_lane_waits :
  cover property (@(posedge clk) disable iff (!rst_n) bf_cwbuf_req_valid && !cwbuf_bf_req_ready);

endmodule

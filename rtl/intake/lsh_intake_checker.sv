// =============================================================================
// lsh_intake_checker.sv : intake assertions
// =============================================================================

module lsh_intake_checker
  import lsh_pkg::*;
#(
    localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       s_axis_desc_tvalid,
    input logic                                       s_axis_desc_tready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the legality rule are checked.
    input logic        [    DESC_W-1:0]               s_axis_desc_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       desc_in_bad,
    input logic                                       regs_all_enable,
    input logic                                       sched_intake_peek_valid,
    input logic                                       intake_sched_peek_ready,
    input logic                                       intake_sched_head_valid,
    input logic                                       sched_intake_pop,
    input logic                                       intake_output_reject_valid,
    input logic                                       intake_output_reject_ready,
    input lsh_reject_t                                intake_output_reject,
    input logic        [   QUEUE_W-1:0]               peek_queue_q,
    input logic                                       peek_read,
    input logic                                       pop_bypass,
    input logic        [NUM_QUEUES-1:0]               queue_push,
    input logic        [NUM_QUEUES-1:0]               queue_pop,
    input logic        [NUM_QUEUES-1:0]               queue_full,
    input logic        [NUM_QUEUES-1:0]               queue_empty,
    input logic        [NUM_QUEUES-1:0][QCOUNT_W-1:0] queue_count
);

  // ===========================================================================
  // Descriptor stream
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  // Reset sampled as data
  logic in_reset_q;

  // Flops hold their reset values once reset has been seen at an edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |->
    !s_axis_desc_tready && !intake_sched_peek_ready);
  /* verilator lint_on SYNCASYNCNET */

  a_no_take_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_all_enable |-> !s_axis_desc_tready);

  a_take_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && s_axis_desc_tready |-> regs_all_enable);

  // Bit 14 (noagg) takes no part in the legality rule. Bit 15 (rebuild) makes a
  // stripe map in bits 73:72 legal.
  a_desc_legality :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && s_axis_desc_tready |->
      desc_in_bad == (!(s_axis_desc_tdata[3:0] inside {4'd1, 4'd2})
                      || (!s_axis_desc_tdata[15] && (s_axis_desc_tdata[73:72] != '0))
                      || (s_axis_desc_tdata[87:74] != '0) || (s_axis_desc_tdata[92:88] != '0)));

  c_rebuild_desc_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && s_axis_desc_tready && s_axis_desc_tdata[15] && !desc_in_bad);

  a_no_take_while_reject_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_output_reject_valid |-> !s_axis_desc_tready);

  // ===========================================================================
  // Reject handshake
  // ===========================================================================

  a_reject_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_output_reject_valid && !intake_output_reject_ready |=>
      intake_output_reject_valid && $stable(
      intake_output_reject
  ));

  a_reject_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_output_reject_valid |->
      (intake_output_reject.status == ST_BAD_DESCRIPTOR) ||
      (intake_output_reject.status == ST_QUEUE_DISABLED) ||
      (intake_output_reject.status == ST_QUEUE_FULL));

  // ===========================================================================
  // Queues
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[q] <= QCOUNT_W'(QUEUE_DEPTH));

    a_no_push_full :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[q] |-> !queue_full[q]);

    a_no_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[q] |-> !queue_empty[q]);
  end

  // ===========================================================================
  // Peek and pop
  // ===========================================================================

  logic peek_open_q;
  logic head_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_open_q <= 1'b0;
      head_open_q <= 1'b0;
    end else begin
      if (sched_intake_peek_valid && intake_sched_peek_ready) begin
        peek_open_q <= 1'b1;
      end else if (intake_sched_head_valid) begin
        peek_open_q <= 1'b0;
      end
      if (intake_sched_head_valid) begin
        head_open_q <= 1'b1;
      end else if (sched_intake_pop) begin
        head_open_q <= 1'b0;
      end
    end
  end

  a_head_answers_peek :
  assert property (@(posedge clk) disable iff (!rst_n) intake_sched_head_valid |-> peek_open_q);

  a_pop_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) sched_intake_pop |-> head_open_q);

  a_peek_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    peek_read |-> (queue_count[peek_queue_q] > QCOUNT_W'(pop_bypass)));

endmodule

// =============================================================================
// lsh_sched_fp_wdrr_checker.sv : first-pass deficit and charge assertions
// =============================================================================

module lsh_sched_fp_wdrr_checker
  import lsh_pkg::*;
#(
    parameter int DEFICIT_W = 26,
    parameter int HELD_MAX  = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic signed [ DEFICIT_W-1:0] deficit_q           [NUM_QUEUES],
    input logic                         held_valid_q        [  HELD_MAX],
    input logic                         held_started_q      [  HELD_MAX],
    input logic        [   QUEUE_W-1:0] held_queue_q        [  HELD_MAX],
    input logic        [   CYCLE_W-1:0] held_charge_q       [  HELD_MAX],
    input logic                         charge_valid_q,
    input logic        [   QUEUE_W-1:0] charge_queue_q,
    input logic        [   CYCLE_W-1:0] charge_q,
    input logic                         refund_valid_q,
    input logic        [   QUEUE_W-1:0] refund_queue_q,
    input logic        [   CYCLE_W-1:0] refund_q,
    input logic                         end_any,
    input logic        [   CYCLE_W-1:0] end_charge,
    input logic                         bf_sched_start_valid,
    input logic                         bf_sched_end_valid,
    input logic        [   CYCLE_W-1:0] bf_sched_end_cycles,
    input logic                         replenish,
    input logic        [NUM_QUEUES-1:0] queue_backlog,
    input logic        [NUM_QUEUES-1:0] queue_listed,
    input logic        [NUM_QUEUES-1:0] charge_pending
);

  localparam longint FpCappedMax = longint'(fp_capped_decode(ITER_W'(MAX_ITER)));

  // ===========================================================================
  // Deficits
  // ===========================================================================

  longint held_charge[NUM_QUEUES];

  // Charges on the engine or in the refund stage
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_charge[q] = 0;
      for (int i = 0; i < HELD_MAX; i++) begin
        if (held_valid_q[i] && held_queue_q[i] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + longint'(held_charge_q[i]);
        end
      end
      if (refund_valid_q && refund_queue_q == QUEUE_W'(q)) begin
        held_charge[q] = held_charge[q] + longint'(refund_q);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    // Never below minus one capped first pass
    a_fp_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(deficit_q[q]) >= -FpCappedMax);

    // A top-up stops at one capped first pass, and refunds give back at
    // most the charges of the two held jobs.
    a_fp_deficit_with_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) + held_charge[q] <= (HELD_MAX + 1) * FpCappedMax);

    a_fp_empty_queue_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_listed[q] && !charge_pending[q] |=> deficit_q[q] <= 0);

    c_fp_topup_queue :
    cover property (@(posedge clk) disable iff (!rst_n) replenish && queue_backlog[q]);
  end

  c_fp_topup :
  cover property (@(posedge clk) disable iff (!rst_n) replenish);

  // ===========================================================================
  // Charges and held jobs
  // ===========================================================================

  a_fp_charge_from_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_q |-> !deficit_q[charge_queue_q][DEFICIT_W-1]
        && longint'(charge_q) <= FpCappedMax);

  a_fp_no_third_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_q |-> !(held_valid_q[0] && held_valid_q[1]) || end_any);

  a_fp_start_has_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    bf_sched_start_valid |-> (held_valid_q[0] && !held_started_q[0])
        || (held_valid_q[1] && !held_started_q[1]));

  a_fp_end_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) bf_sched_end_valid |-> end_any);

  // The engine never runs past the charge.
  a_fp_end_within_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_any |-> bf_sched_end_cycles <= end_charge);

  a_fp_refund_within_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
    refund_valid_q |-> longint'(refund_q) <= FpCappedMax);

  a_fp_held_compact :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid_q[1] |-> held_valid_q[0]);

endmodule

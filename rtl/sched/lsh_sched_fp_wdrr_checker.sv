// =============================================================================
// lsh_sched_fp_wdrr_checker.sv : first-pass deficit and charge assertions
// =============================================================================

module lsh_sched_fp_wdrr_checker
  import lsh_pkg::*;
#(
    parameter int DEFICIT_W = 26,
    parameter int HELD_MAX  = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed  [ DEFICIT_W-1:0] deficit_q           [NUM_QUEUES],
    input logic signed  [ DEFICIT_W-1:0] deficit_next        [NUM_QUEUES],
    input logic                          held_valid_q        [  HELD_MAX],
    input logic                          held_started_q      [  HELD_MAX],
    input logic         [   QUEUE_W-1:0] held_queue_q        [  HELD_MAX],
    input logic         [   CYCLE_W-1:0] held_charge_q       [  HELD_MAX],
    input logic                          charge_valid_q,
    input logic         [   QUEUE_W-1:0] charge_queue_q,
    input logic         [   CYCLE_W-1:0] charge_q,
    input logic                          refund_valid_q,
    input logic         [   QUEUE_W-1:0] refund_queue_q,
    input logic         [   CYCLE_W-1:0] refund_q,
    input logic                          end_any,
    input logic         [   CYCLE_W-1:0] end_charge,
    input logic                          bf_sched_start_valid,
    input logic                          bf_sched_end_valid,
    input logic         [   CYCLE_W-1:0] bf_sched_end_cycles,
    input logic                          replenish,
    input logic         [NUM_QUEUES-1:0] queue_backlog,
    input logic         [NUM_QUEUES-1:0] queue_listed,
    input logic         [NUM_QUEUES-1:0] charge_pending,
    input logic         [NUM_QUEUES-1:0] eligible,
    input logic                          pick_enable,
    input logic                          grant_valid,
    input logic         [   QUEUE_W-1:0] grant_queue,
    input logic                          fetch_valid,
    input lsh_job_ctx_t                  fetch_ctx,
    input logic         [   CYCLE_W-1:0] charge_max_q,
    input logic         [   CYCLE_W-1:0] topup_q             [NUM_QUEUES]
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

  // Deficit after this cycle's refund and charge, and its top-up when the
  // queue has no job ready
  longint landed        [NUM_QUEUES];
  longint away_topped_up[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      landed[q] = longint'(deficit_q[q]);
      if (refund_valid_q && refund_queue_q == QUEUE_W'(q)) begin
        landed[q] = landed[q] + longint'(refund_q);
      end
      if (charge_valid_q && charge_queue_q == QUEUE_W'(q)) begin
        landed[q] = landed[q] - longint'(charge_q);
      end
      away_topped_up[q] = landed[q] + longint'(topup_q[q]);
      if (away_topped_up[q] > 0) begin
        away_topped_up[q] = 0;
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

    // A top-up meets every backlogged queue at zero or below.
    a_fp_topup_from_debt :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && queue_backlog[q] |-> deficit_q[q] <= 0);

    a_fp_topup_set :
    assert property (@(posedge clk) disable iff (!rst_n) topup_q[q] != '0);

    // A queue with no job ready is raised out of debt up to zero and never
    // gains credit from a top-up.
    a_fp_away_topup_to_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && !queue_backlog[q] && landed[q] < 0
          |-> longint'(deficit_next[q]) == away_topped_up[q]);

    a_fp_away_topup_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && !queue_backlog[q] && landed[q] >= 0
          |-> longint'(deficit_next[q]) <= landed[q]);

    // Only a top-up or a refund raises a deficit.
    a_fp_raise_by_topup_or_refund :
    assert property (@(posedge clk) disable iff (!rst_n)
      deficit_next[q] > deficit_q[q]
          |-> replenish || (refund_valid_q && refund_queue_q == QUEUE_W'(q)));

    c_fp_away_topup :
    cover property (@(posedge clk) disable iff (!rst_n)
      replenish && !queue_backlog[q] && deficit_q[q] < 0);
  end

  c_fp_topup :
  cover property (@(posedge clk) disable iff (!rst_n) replenish);

  c_fp_topup_no_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) replenish && queue_backlog == '0);

  // ===========================================================================
  // Charges and held jobs
  // ===========================================================================

  a_fp_charge_from_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_q |-> deficit_q[charge_queue_q] > 0 && longint'(charge_q) <= FpCappedMax);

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

  // ===========================================================================
  // Wait of a ready queue
  // ===========================================================================

  a_fp_topup_with_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) replenish |-> pick_enable);

  a_fp_capped_charge_spends_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_q && charge_q == charge_max_q
        && longint'(deficit_q[charge_queue_q]) <= longint'(charge_max_q)
        && !(refund_valid_q && refund_queue_q == charge_queue_q)
        |=> deficit_q[$past(
      charge_queue_q
  )] <= 0);

  a_fp_pick_from_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && pick_enable |-> deficit_q[grant_queue] > 0);

  // A wait starts when a queue has a first-pass job ready and no pick of its
  // own in flight. Every job of another queue that the engine holds or that
  // is picked before the wait ends counts as ahead of it. With one other
  // queue, whose first passes are all capped at the longest profile and earn
  // no refund, and a waiting queue whose debt is less than its top-up, at
  // most two jobs are ahead.
  logic [NUM_QUEUES-1:0] waiting_q;
  logic [NUM_QUEUES-1:0] premise_q;
  int                    ahead_q     [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] other_seen_q[NUM_QUEUES];

  function automatic int held_others(input int q);
    int count;
    count = 0;
    for (int i = 0; i < HELD_MAX; i++) begin
      if (held_valid_q[i] && held_queue_q[i] != QUEUE_W'(q)) count++;
    end
    if (charge_valid_q && charge_queue_q != QUEUE_W'(q)) count++;
    if (fetch_valid && fetch_ctx.queue != QUEUE_W'(q)) count++;
    return count;
  endfunction

  // other queues that hold or wait for the engine
  function automatic logic [NUM_QUEUES-1:0] others_present(input int q);
    logic [NUM_QUEUES-1:0] present;
    present = queue_backlog;
    for (int i = 0; i < HELD_MAX; i++) begin
      if (held_valid_q[i]) present[held_queue_q[i]] = 1'b1;
    end
    if (charge_valid_q) present[charge_queue_q] = 1'b1;
    if (fetch_valid) present[fetch_ctx.queue] = 1'b1;
    present[q] = 1'b0;
    return present;
  endfunction

  // capped charges, no refunds and no credit above one capped first pass
  function automatic logic others_capped(input int q);
    logic capped;
    capped = 1'b1;
    for (int i = 0; i < HELD_MAX; i++) begin
      if (held_valid_q[i] && held_queue_q[i] != QUEUE_W'(q) && held_charge_q[i] != charge_max_q)
        capped = 1'b0;
    end
    if (charge_valid_q && charge_queue_q != QUEUE_W'(q) && charge_q != charge_max_q) capped = 1'b0;
    if (refund_valid_q && refund_queue_q != QUEUE_W'(q) && refund_q != '0) capped = 1'b0;
    for (int other = 0; other < NUM_QUEUES; other++) begin
      if (other != q && longint'(deficit_q[other]) > longint'(charge_max_q)) capped = 1'b0;
    end
    return capped;
  endfunction

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_wait
    logic                  start;
    logic                  picked;
    logic                  other_picked;
    logic [NUM_QUEUES-1:0] seen;

    assign start = queue_backlog[q] && !charge_pending[q] && !waiting_q[q];
    assign picked = grant_valid && pick_enable && grant_queue == QUEUE_W'(q);
    assign other_picked = grant_valid && pick_enable && grant_queue != QUEUE_W'(q);
    assign seen = (start ? '0 : other_seen_q[q]) | others_present(q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[q]    <= 1'b0;
        premise_q[q]    <= 1'b0;
        ahead_q[q]      <= 0;
        other_seen_q[q] <= '0;
      end else if (start) begin
        waiting_q[q] <= !picked;
        premise_q[q] <= longint'(deficit_q[q]) > -longint'(topup_q[q]) && $countones(
            seen
        ) <= 1 && others_capped(
            q
        );
        ahead_q[q] <= held_others(q) + int'(other_picked);
        other_seen_q[q] <= seen;
      end else if (waiting_q[q]) begin
        waiting_q[q]    <= queue_backlog[q] && !picked;
        premise_q[q]    <= premise_q[q] && $countones(seen) <= 1 && others_capped(q);
        ahead_q[q]      <= ahead_q[q] + int'(other_picked);
        other_seen_q[q] <= seen;
      end
    end

    a_fp_wait_two_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q[q] && premise_q[q] |-> ahead_q[q] <= HELD_MAX);

    c_fp_wait_two_ahead :
    cover property (@(posedge clk) disable iff (!rst_n)
      waiting_q[q] && premise_q[q] && ahead_q[q] == HELD_MAX);
  end

endmodule

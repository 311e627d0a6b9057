// =============================================================================
// lsh_sched_wdrr_checker.sv : deficit and charge assertions
// =============================================================================

module lsh_sched_wdrr_checker
  import lsh_pkg::*;
#(
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES,
    parameter int ITER_CYCLES = 896,
    parameter int FILL_CYCLES = 128,
    parameter int DEFICIT_W = 26,
    parameter int CREDIT_W = 24,
    localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic signed [   DEFICIT_W-1:0] deficit_q               [ NUM_QUEUES],
    input logic                           active_valid_q          [NUM_ENGINES],
    input logic                           loaded_valid_q          [NUM_ENGINES],
    input logic                           revoke_hit_valid        [NUM_ENGINES],
    input logic                           engine_sched_end_valid  [NUM_ENGINES],
    input logic                           engine_sched_start_valid[NUM_ENGINES],
    input logic        [     CYCLE_W-1:0] engine_sched_end_cycles [NUM_ENGINES],
    input logic        [     QUEUE_W-1:0] active_queue_q          [NUM_ENGINES],
    input logic        [     CYCLE_W-1:0] active_charge_q         [NUM_ENGINES],
    input logic        [     QUEUE_W-1:0] loaded_queue_q          [NUM_ENGINES],
    input logic        [     CYCLE_W-1:0] loaded_charge_q         [NUM_ENGINES],
    input logic                           charge_valid_q,
    input logic        [     QUEUE_W-1:0] charge_queue_q,
    input logic        [     CYCLE_W-1:0] charge_q,
    input logic        [ENGINE_IDX_W-1:0] fetch_engine_q,
    input logic                           refund_valid_q          [NUM_ENGINES],
    input logic        [     QUEUE_W-1:0] refund_queue_q          [NUM_ENGINES],
    input logic        [     CYCLE_W-1:0] refund_q                [NUM_ENGINES],
    input logic        [  NUM_QUEUES-1:0] queue_backlog,
    input logic        [  NUM_QUEUES-1:0] queue_listed,
    input logic        [  NUM_QUEUES-1:0] charge_pending,
    input logic                           replenish,
    input logic                           grant_valid,
    input logic        [ NUM_ENGINES-1:0] engine_free,
    input logic                           pick_enable,
    input logic                           force_valid,
    input logic        [     QUEUE_W-1:0] force_queue,
    input logic        [  NUM_QUEUES-1:0] eligible,
    input logic        [  NUM_QUEUES-1:0] topup_counted,
    input logic        [             7:0] weight_q                [ NUM_QUEUES],
    input logic        [             7:0] active_weight_q         [NUM_ENGINES],
    input logic        [    CREDIT_W-1:0] topup_credit_q          [ NUM_QUEUES],
    input logic        [     CYCLE_W-1:0] charge_max_q
);

  localparam longint CappedDecodeMax = longint'(MAX_ITER) * ITER_CYCLES + FILL_CYCLES;

  // ===========================================================================
  // Deficits
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) >= -CappedDecodeMax);

    // Refunds may add back every charge in flight on top of a full top-up.
    a_deficit_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) <= (2 * NUM_ENGINES + 1) * CappedDecodeMax);
  end

  // ===========================================================================
  // Idle banks
  // ===========================================================================

  // A free bank is filled within IdleBankBound pick cycles once a backlogged
  // queue may enter it. Top-up cycles and cycles that a drop or a revoke
  // answer takes from the pick do not count.
  localparam int IdleBankBound = 8;
  localparam int WAIT_W = 8;

  logic [NUM_QUEUES-1:0] decoding_anywhere;

  always_comb begin
    decoding_anywhere = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (active_valid_q[e]) begin
        decoding_anywhere[active_queue_q[e]] = 1'b1;
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_idle_bank
    logic [NUM_QUEUES-1:0] open_queues;
    logic                  starved;
    logic [    WAIT_W-1:0] wait_q;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        open_queues[q] = !active_valid_q[e] || active_queue_q[e] == QUEUE_W'(q)
            || !decoding_anywhere[q] || weight_q[q] > active_weight_q[e];
      end
    end

    assign starved = engine_free[e] && (queue_backlog & open_queues) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!starved) begin
        wait_q <= '0;
      end else if (pick_enable && !replenish && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_idle_bank_filled :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_q) <= IdleBankBound);

    c_idle_bank_topup :
    cover property (@(posedge clk) disable iff (!rst_n) starved && replenish);
  end

  // ===========================================================================
  // Top-ups
  // ===========================================================================

  // A credit never exceeds one capped decode, and a queue that may enter a
  // free bank is in debt at a top-up.
  // The credit is formed from the longest charge of the cycle before.
  logic [CYCLE_W-1:0] charge_max_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_max_past_q <= '0;
    end else begin
      charge_max_past_q <= charge_max_q;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_topup
    a_topup_counted_in_debt :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && queue_backlog[q] && topup_counted[q] |-> deficit_q[q][DEFICIT_W-1]);

    a_topup_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      topup_credit_q[q] <= CREDIT_W'(charge_max_past_q));
  end

  // Deficits before a top-up, with the refunds landing. A top-up waits for
  // every charge, so none is subtracted here.
  longint before_topup  [NUM_QUEUES];
  longint before_topup_q[NUM_QUEUES];
  longint repaid_q      [NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      before_topup[q] = longint'(deficit_q[q]);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (refund_valid_q[e] && refund_queue_q[e] == QUEUE_W'(q)) begin
          before_topup[q] = before_topup[q] + longint'(refund_q[e]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        before_topup_q[q] <= 0;
        repaid_q[q]       <= 0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        before_topup_q[q] <= before_topup[q];
        if (before_topup[q] + longint'(topup_credit_q[q]) < 0) begin
          repaid_q[q] <= before_topup[q] + longint'(topup_credit_q[q]);
        end else begin
          repaid_q[q] <= 0;
        end
      end
    end
  end

  // A top-up pays back the debt of a queue with no job ready by its own
  // credit, up to zero, and never gives such a queue credit.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_repay
    a_topup_unready_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && !queue_backlog[q] |=> longint'(deficit_q[q]) <= before_topup_q[q]
          || deficit_q[q] <= 0);

    a_topup_unready_repaid :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && !queue_backlog[q] && before_topup[q] < 0 |=> longint'(deficit_q[q]) == repaid_q[q]);
  end

  // ===========================================================================
  // Pick after a revoke
  // ===========================================================================

  // A revoke gives its queue the next pick, and only that one. A force left
  // standing would hand the queue every pick while it stays eligible.
  logic forced_pick;

  assign forced_pick = pick_enable && grant_valid && force_valid && eligible[force_queue];

  a_force_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) forced_pick |=> !force_valid);

  // ===========================================================================
  // Engine records
  // ===========================================================================

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_hit_has_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
      revoke_hit_valid[e] |-> loaded_valid_q[e] && !engine_sched_end_valid[e]
          && !engine_sched_start_valid[e]);

    a_end_has_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_sched_end_valid[e] |-> active_valid_q[e] || loaded_valid_q[e]);
  end

  // ===========================================================================
  // Formal proof properties
  // ===========================================================================

  logic   [NUM_ENGINES-1:0] end_active;
  logic   [NUM_ENGINES-1:0] end_loaded;
  logic   [NUM_ENGINES-1:0] refund_due;
  logic   [ NUM_QUEUES-1:0] refund_landing;
  logic   [    CYCLE_W-1:0] refund_amount  [NUM_ENGINES];
  logic   [    QUEUE_W-1:0] refund_owner   [NUM_ENGINES];
  logic   [ NUM_QUEUES-1:0] ended_empty;
  longint                   held_charge    [ NUM_QUEUES];

  // Engine end split
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      end_active[e] = engine_sched_end_valid[e] && active_valid_q[e]
          && (engine_sched_end_cycles[e] != '0 || !loaded_valid_q[e]);
      end_loaded[e] = engine_sched_end_valid[e] && !end_active[e] && loaded_valid_q[e];
    end
  end

  // Refund owed by each end or revoke
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      refund_due[e] = end_active[e] || end_loaded[e] || revoke_hit_valid[e];
      if (revoke_hit_valid[e]) begin
        refund_owner[e]  = loaded_queue_q[e];
        refund_amount[e] = loaded_charge_q[e];
      end else if (end_active[e]) begin
        refund_owner[e] = active_queue_q[e];
        refund_amount[e] = (active_charge_q[e] > engine_sched_end_cycles[e])
            ? active_charge_q[e] - engine_sched_end_cycles[e] : '0;
      end else begin
        refund_owner[e] = loaded_queue_q[e];
        refund_amount[e] = (loaded_charge_q[e] > engine_sched_end_cycles[e])
            ? loaded_charge_q[e] - engine_sched_end_cycles[e] : '0;
      end
    end
  end

  // Queues owed a refund while empty, and queues with a refund landing
  always_comb begin
    ended_empty = '0;
    refund_landing = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (refund_due[e] && !queue_listed[refund_owner[e]] && !charge_pending[refund_owner[e]]) begin
        ended_empty[refund_owner[e]] = 1'b1;
      end
      if (refund_valid_q[e]) begin
        refund_landing[refund_queue_q[e]] = 1'b1;
      end
    end
  end

  // Refund expected in the next cycle
  logic [CYCLE_W-1:0] expected_amount_q[NUM_ENGINES];
  logic [QUEUE_W-1:0] expected_owner_q [NUM_ENGINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        expected_amount_q[e] <= '0;
        expected_owner_q[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (refund_due[e]) begin
          expected_amount_q[e] <= refund_amount[e];
          expected_owner_q[e]  <= refund_owner[e];
        end
      end
    end
  end

  // Charges still on engines or in the refund stage
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_charge[q] = 0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (loaded_valid_q[e] && loaded_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + longint'(loaded_charge_q[e]);
        end
        if (active_valid_q[e] && active_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + longint'(active_charge_q[e]);
        end
        if (refund_valid_q[e] && refund_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + longint'(refund_q[e]);
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_formal_queue
    a_deficit_with_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) + held_charge[q] <= (2 * NUM_ENGINES + 1) * CappedDecodeMax);

    a_empty_queue_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_listed[q] && !charge_pending[q] |=> deficit_q[q] <= 0);

    // The refund lands a cycle late but is still lost to a queue empty at its end.
    a_empty_loses_refund :
    assert property (@(posedge clk) disable iff (!rst_n) ended_empty[q] |=> ##1 deficit_q[q] <= 0);

    a_topup_after_refund :
    assert property (@(posedge clk) disable iff (!rst_n)
      replenish && queue_backlog[q] |-> !refund_landing[q]);

    // A queue that its landing refund may make eligible is not passed over.
    a_pick_after_refund :
    assert property (@(posedge clk) disable iff (!rst_n)
      refund_landing[q] && queue_backlog[q] && deficit_q[q] < 0 && !charge_pending[q]
          |-> !grant_valid);
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_formal_refund
    a_refund_next_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
      refund_due[e] |=> refund_valid_q[e] && refund_queue_q[e] == expected_owner_q[e]
          && refund_q[e] == expected_amount_q[e]);

    a_refund_only_after_end :
    assert property (@(posedge clk) disable iff (!rst_n) !refund_due[e] |=> !refund_valid_q[e]);

    a_refund_within_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid_q[e] |-> longint'(refund_q[e]) <= CappedDecodeMax);
  end

  a_charge_from_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_valid_q |-> !deficit_q[charge_queue_q][DEFICIT_W-1]
        && longint'(charge_q) <= CappedDecodeMax);

  // Deficit proof assumptions
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_formal_engine
    a_load_into_free_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid_q && fetch_engine_q == ENGINE_IDX_W'(e) |->
        !loaded_valid_q[e] || engine_sched_start_valid[e] || end_loaded[e] || revoke_hit_valid[e]);

    a_start_after_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_sched_start_valid[e] && loaded_valid_q[e] |->
        (!active_valid_q[e] || end_active[e]) && !end_loaded[e]);
  end

endmodule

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
    input logic        [ENGINE_IDX_W-1:0] fetch_engine_q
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
  longint                   held_charge[NUM_QUEUES];

  // Engine end split
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      end_active[e] = engine_sched_end_valid[e] && active_valid_q[e]
          && (engine_sched_end_cycles[e] != '0 || !loaded_valid_q[e]);
      end_loaded[e] = engine_sched_end_valid[e] && !end_active[e] && loaded_valid_q[e];
    end
  end

  // Charges still on engines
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
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_formal_queue
    a_deficit_with_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) + held_charge[q] <= (2 * NUM_ENGINES + 1) * CappedDecodeMax);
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

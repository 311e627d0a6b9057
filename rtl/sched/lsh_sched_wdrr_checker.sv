// =============================================================================
// lsh_sched_wdrr_checker.sv : deficit and charge assertions
// =============================================================================

module lsh_sched_wdrr_checker
  import lsh_pkg::*;
#(
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES,
    parameter int ITER_CYCLES = 896,
    parameter int FILL_CYCLES = 128,
    parameter int DEFICIT_W   = 26
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic signed [DEFICIT_W-1:0] deficit_q               [ NUM_QUEUES],
    input logic                        active_valid_q          [NUM_ENGINES],
    input logic                        loaded_valid_q          [NUM_ENGINES],
    input logic                        revoke_hit_valid        [NUM_ENGINES],
    input logic                        engine_sched_end_valid  [NUM_ENGINES],
    input logic                        engine_sched_start_valid[NUM_ENGINES]
);

  localparam longint CappedDecodeMax = longint'(MAX_ITER) * ITER_CYCLES + FILL_CYCLES;

  // ===========================================================================
  // Deficits
  // ===========================================================================

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(deficit_q[q]) >= -CappedDecodeMax);

    // refunds may add back every charge in flight on top of a full top-up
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

endmodule

// =============================================================================
// lsh_dec_interlock_checker.sv : interlock assertions
// =============================================================================

module lsh_dec_interlock_checker
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              ctrl_lock_flush,
    input logic                              lock_dp_pair_valid,
    // Only the columns of a released pair are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input lsh_dec_pair_t                     lock_dp_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              dp_lock_land_valid,
    input lsh_dec_land_t                     dp_lock_land,
    input logic                              dp_lock_qfifo_pop,
    input logic                              dp_lock_layer_start,
    input logic          [     SET_COLS-1:0] pending_a_q,
    input logic          [     SET_COLS-1:0] pending_b_q,
    input logic          [  QFIFO_CNT_W-1:0] qfifo_used_q,
    input logic          [LAYERS_OPEN_W-1:0] layers_open_q
);

  // ===========================================================================
  // Pending columns
  // ===========================================================================

  a_no_read_of_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_dp_pair_valid && lock_dp_pair.a_valid |-> !pending_a_q[lock_dp_pair.a_col]);

  a_no_read_of_pending_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_dp_pair_valid && lock_dp_pair.b_valid |-> !pending_b_q[lock_dp_pair.b_col]);

  a_land_on_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_lock_land_valid && dp_lock_land.a_valid && !ctrl_lock_flush
    |-> pending_a_q[dp_lock_land.a_col]);

  a_land_on_pending_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_lock_land_valid && dp_lock_land.b_valid && !ctrl_lock_flush
    |-> pending_b_q[dp_lock_land.b_col]);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_lock_flush |=> (pending_a_q == '0) && (pending_b_q == '0) && (qfifo_used_q == '0)
        && (layers_open_q == '0));

  a_no_release_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_lock_flush |-> !lock_dp_pair_valid);

  // ===========================================================================
  // Credits
  // ===========================================================================

  a_qfifo_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) qfifo_used_q <= QFIFO_CNT_W'(QFIFO_DEPTH));

  a_qfifo_pop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dp_lock_qfifo_pop |-> qfifo_used_q != '0);

  a_layers_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    layers_open_q <= LAYERS_OPEN_W'(LAYERS_OPEN_MAX));

  a_layer_start_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dp_lock_layer_start |-> layers_open_q != '0);

  c_stall_on_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    !lock_dp_pair_valid && dp_lock_land_valid ##1 lock_dp_pair_valid);

endmodule

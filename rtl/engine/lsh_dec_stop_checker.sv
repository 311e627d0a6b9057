// =============================================================================
// lsh_dec_stop_checker.sv : stop decision assertions
// =============================================================================

module lsh_dec_stop_checker
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_stop_start,
    input logic ctrl_stop_run,

    input logic           dp_stop_unsat_valid,
    input lsh_dec_unsat_t dp_stop_unsat,
    input logic           dp_stop_done_valid,
    input lsh_dec_done_t  dp_stop_done,

    input logic stop_ctrl_converged,
    input logic stop_ctrl_cap_end,
    input logic stop_ctrl_stall,

    input logic [        ITER_W-1:0] cap_q,
    input logic [STALL_WINDOW_W-1:0] window_q,
    input logic [         RUN_W-1:0] run_q,
    input logic                      sum_valid_q,
    input logic [        ITER_W-1:0] unsat_done_iter_q,
    input logic                      rule_valid_q,
    input logic                      found_q,
    input logic                      pending_q
);

  logic unsat_last;
  logic done_last;

  assign unsat_last = dp_stop_unsat.layer == LAYER_W'(BASE_ROWS - 1);
  assign done_last  = dp_stop_done.layer == LAYER_W'(BASE_ROWS - 1);

  // ===========================================================================
  // Iteration whose rule has been applied
  // ===========================================================================

  logic [ITER_W-1:0] staged_iter_q;
  logic [ITER_W-1:0] ruled_iter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_iter_q <= '0;
      ruled_iter_q  <= '0;
    end else if (ctrl_stop_start) begin
      staged_iter_q <= '0;
      ruled_iter_q  <= '0;
    end else begin
      if (sum_valid_q) begin
        staged_iter_q <= unsat_done_iter_q;
      end
      if (rule_valid_q) begin
        ruled_iter_q <= staged_iter_q;
      end
    end
  end

  // ===========================================================================
  // Run only after a start
  // ===========================================================================

  // The equivalence proof of the stop decision's reset values takes this
  // rule as the unit's environment.
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (ctrl_stop_start) begin
      started_q <= 1'b1;
    end
  end

  a_run_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_stop_run |-> started_q);

  // ===========================================================================
  // Timing of the rule
  // ===========================================================================

  // The stall flag is read when the last layer's status arrives, so the rule
  // of that iteration must have been applied in an earlier cycle.
  a_rule_before_last_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_stop_run && dp_stop_done_valid && done_last |-> ruled_iter_q == dp_stop_done.iter);

  a_count_leads_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_stop_run && dp_stop_unsat_valid && unsat_last
    |=> !(dp_stop_done_valid && done_last) [* 3]);

  a_found_same_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_stop_run && dp_stop_done_valid && found_q |-> dp_stop_done.iter == ruled_iter_q);

  // ===========================================================================
  // Stall
  // ===========================================================================

  a_stall_window_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    (found_q || pending_q || stop_ctrl_stall) |-> window_q != '0);

  a_found_below_cap :
  assert property (@(posedge clk) disable iff (!rst_n) found_q |-> ruled_iter_q < cap_q);

  a_stall_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_stop_run && stop_ctrl_stall |-> dp_stop_done.iter <= cap_q);

  a_stall_not_converged :
  assert property (@(posedge clk) disable iff (!rst_n) stop_ctrl_stall |-> !stop_ctrl_converged);

  a_stall_not_cap :
  assert property (@(posedge clk) disable iff (!rst_n) stop_ctrl_stall |-> !stop_ctrl_cap_end);

  a_pending_from_found :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pending_q
  ) |-> $past(
      found_q && dp_stop_done_valid && done_last && dp_stop_done.clean
  ));

  a_pending_run_open :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_stop_run && pending_q |-> run_q != '0);

endmodule

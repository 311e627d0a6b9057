// =============================================================================
// lsh_dec_stop.sv : layer status, clean run, cap and stall decision
// =============================================================================

module lsh_dec_stop
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      ctrl_stop_start,
    input logic [        ITER_W-1:0] ctrl_stop_cap,
    input logic [STALL_WINDOW_W-1:0] ctrl_stop_window,
    input logic [STALL_MARGIN_W-1:0] ctrl_stop_margin,
    input logic                      ctrl_stop_run,

    input logic           dp_stop_unsat_valid,
    input lsh_dec_unsat_t dp_stop_unsat,
    input logic           dp_stop_done_valid,
    input lsh_dec_done_t  dp_stop_done,

    output logic [ ITER_W-1:0] stop_ctrl_cap,
    output logic               stop_ctrl_sum_valid,
    output logic [UNSAT_W-1:0] stop_ctrl_sum,
    output logic [ ITER_W-1:0] stop_ctrl_sum_iter,

    output logic stop_ctrl_converged,
    output logic stop_ctrl_cap_end,
    output logic stop_ctrl_stall
);

  // ===========================================================================
  // Profile fields, latched at decode start
  // ===========================================================================

  logic [        ITER_W-1:0] cap_profile;
  logic [        ITER_W-1:0] cap_q;
  logic [STALL_WINDOW_W-1:0] window_q;
  logic [STALL_MARGIN_W-1:0] margin_q;

  always_comb begin
    cap_profile = ctrl_stop_cap;
    if (cap_profile == '0) begin
      cap_profile = ITER_W'(1);
    end else if (cap_profile > ITER_W'(MAX_ITER)) begin
      cap_profile = ITER_W'(MAX_ITER);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q    <= ITER_W'(1);
      window_q <= '0;
      margin_q <= '0;
    end else if (ctrl_stop_start) begin
      cap_q    <= cap_profile;
      window_q <= ctrl_stop_window;
      margin_q <= ctrl_stop_margin;
    end
  end

  assign stop_ctrl_cap = cap_q;

  // ===========================================================================
  // Iteration sums
  // ===========================================================================

  logic [UNSAT_W-1:0] unsat_sum;
  logic [UNSAT_W-1:0] unsat_acc_q;
  logic [UNSAT_W-1:0] unsat_done_q;
  logic [ ITER_W-1:0] unsat_done_iter_q;
  logic               sum_valid_q;

  assign unsat_sum = ((dp_stop_unsat.layer == '0) ? '0 : unsat_acc_q)
      + UNSAT_W'(dp_stop_unsat.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_acc_q       <= '0;
      unsat_done_q      <= '0;
      unsat_done_iter_q <= '0;
      sum_valid_q       <= 1'b0;
    end else if (ctrl_stop_start) begin
      unsat_acc_q       <= '0;
      unsat_done_q      <= '0;
      unsat_done_iter_q <= '0;
      sum_valid_q       <= 1'b0;
    end else begin
      sum_valid_q <= 1'b0;
      if (ctrl_stop_run && dp_stop_unsat_valid) begin
        unsat_acc_q <= unsat_sum;
        if (dp_stop_unsat.layer == LAYER_W'(BASE_ROWS - 1)) begin
          unsat_done_q      <= unsat_sum;
          unsat_done_iter_q <= dp_stop_unsat.iter;
          sum_valid_q       <= 1'b1;
        end
      end
    end
  end

  assign stop_ctrl_sum_valid = sum_valid_q;
  assign stop_ctrl_sum       = unsat_done_q;
  assign stop_ctrl_sum_iter  = unsat_done_iter_q;

  // ===========================================================================
  // Progress rule, first stage
  // ===========================================================================

  // The sum is compared in the cycle after it is registered, and best and
  // count follow a cycle later. The last layer's status comes at least four
  // cycles after its count, so the stall flag is settled by then.

  logic [STALL_MARGIN_W-1:0] best_margin_q;
  logic [       UNSAT_W-1:0] best_q;
  logic [STALL_WINDOW_W-1:0] count_q;

  logic                      rule_valid_q;
  logic                      rule_first_q;
  logic                      rule_zero_q;
  logic                      rule_progress_q;
  logic                      rule_below_cap_q;
  logic [       UNSAT_W-1:0] rule_sum_q;
  logic [         UNSAT_W:0] rule_sum_margin;

  assign rule_sum_margin = {1'b0, unsat_done_q} + (UNSAT_W + 1)'(best_margin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_valid_q <= 1'b0;
    end else if (ctrl_stop_start) begin
      rule_valid_q <= 1'b0;
    end else begin
      rule_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      rule_first_q     <= (unsat_done_iter_q == ITER_W'(1));
      rule_zero_q      <= (unsat_done_q == '0);
      rule_progress_q  <= (rule_sum_margin < {1'b0, best_q});
      rule_below_cap_q <= (unsat_done_iter_q < cap_q);
      rule_sum_q       <= unsat_done_q;
    end
  end

  // ===========================================================================
  // Progress rule, best and count
  // ===========================================================================

  logic [       UNSAT_W-1:0] best_next;
  logic [STALL_WINDOW_W-1:0] count_next;
  logic [STALL_MARGIN_W-1:0] best_margin_next;
  logic                      found_next;

  // First matching row. Count holds at 15, the largest window.
  always_comb begin
    best_next  = best_q;
    count_next = count_q;
    if (rule_first_q || (!rule_zero_q && rule_progress_q)) begin
      best_next  = rule_sum_q;
      count_next = '0;
    end else if (!rule_zero_q && (count_q != '1)) begin
      count_next = count_q + STALL_WINDOW_W'(1);
    end
    if ((best_next >> 1) < UNSAT_W'(margin_q)) begin
      best_margin_next = STALL_MARGIN_W'(best_next >> 1);
    end else begin
      best_margin_next = margin_q;
    end
    found_next = (window_q != '0) && rule_below_cap_q && (count_next >= window_q);
  end

  logic found_q;
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q        <= '0;
      count_q       <= '0;
      best_margin_q <= '0;
    end else if (ctrl_stop_start) begin
      best_q        <= '0;
      count_q       <= '0;
      best_margin_q <= '0;
    end else if (rule_valid_q) begin
      best_q        <= best_next;
      count_q       <= count_next;
      best_margin_q <= best_margin_next;
    end
  end

  // ===========================================================================
  // Layer status
  // ===========================================================================

  logic [RUN_W-1:0] run_q;
  logic             done_last;

  assign done_last = (dp_stop_done.layer == LAYER_W'(BASE_ROWS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (ctrl_stop_start) begin
      run_q <= '0;
    end else if (ctrl_stop_run && dp_stop_done_valid) begin
      run_q <= dp_stop_done.clean ? run_q + RUN_W'(1) : '0;
    end
  end

  // A stall found at the end of an iteration is armed for that iteration's
  // last layer. A clean last layer leaves it pending until the run breaks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q   <= 1'b0;
      pending_q <= 1'b0;
    end else if (ctrl_stop_start) begin
      found_q   <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (rule_valid_q) begin
        found_q <= found_next;
      end else if (ctrl_stop_run && dp_stop_done_valid && done_last) begin
        found_q <= 1'b0;
      end
      if (ctrl_stop_run && dp_stop_done_valid && done_last && found_q && dp_stop_done.clean) begin
        pending_q <= 1'b1;
      end
    end
  end

  always_comb begin
    stop_ctrl_converged = dp_stop_done_valid && dp_stop_done.clean
        && (run_q == RUN_W'(CLEAN_RUN - 1));
    stop_ctrl_cap_end = dp_stop_done_valid && done_last && (dp_stop_done.iter >= cap_q);
    stop_ctrl_stall = dp_stop_done_valid && !dp_stop_done.clean
        && (pending_q || (found_q && done_last));
  end

endmodule

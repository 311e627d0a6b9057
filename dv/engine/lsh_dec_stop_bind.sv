// =============================================================================
// lsh_dec_stop_bind.sv : binds the stop decision checker
// =============================================================================

bind lsh_dec_stop lsh_dec_stop_checker u_lsh_dec_stop_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_stop_start    (ctrl_stop_start),
    .ctrl_stop_run      (ctrl_stop_run),
    .dp_stop_unsat_valid(dp_stop_unsat_valid),
    .dp_stop_unsat      (dp_stop_unsat),
    .dp_stop_done_valid (dp_stop_done_valid),
    .dp_stop_done       (dp_stop_done),
    .stop_ctrl_converged(stop_ctrl_converged),
    .stop_ctrl_cap_end  (stop_ctrl_cap_end),
    .stop_ctrl_stall    (stop_ctrl_stall),
    .cap_q              (cap_q),
    .window_q           (window_q),
    .run_q              (run_q),
    .sum_valid_q        (sum_valid_q),
    .unsat_done_iter_q  (unsat_done_iter_q),
    .rule_valid_q       (rule_valid_q),
    .found_q            (found_q),
    .pending_q          (pending_q)
);

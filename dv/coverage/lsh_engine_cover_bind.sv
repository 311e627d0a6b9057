// =============================================================================
// lsh_engine_cover_bind.sv : binds the decoder cover points
// =============================================================================

bind lsh_engine lsh_engine_cover u_lsh_engine_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sched_read_valid    (u_ctrl.ctrl_tables_sched_ren),
    .sched_read_address  (u_ctrl.ctrl_tables_sched_raddr),
    .decode_end          (u_ctrl.end_decode),
    .decode_converged    (u_ctrl.end_converged),
    .decode_abort        (u_ctrl.end_abort),
    .decode_iteration    (u_ctrl.dp_ctrl_done.iter),
    .decode_cap          (u_ctrl.stop_ctrl_cap),
    .lock_run            (u_ctrl.u_interlock.ctrl_lock_run),
    .lock_flush          (u_ctrl.u_interlock.ctrl_lock_flush),
    .lock_pair_valid     (u_ctrl.u_interlock.fetch_lock_valid),
    .lock_hazard_a       (u_ctrl.u_interlock.hazard_a),
    .lock_hazard_b       (u_ctrl.u_interlock.hazard_b),
    .load_done_valid     (u_llrmap.llrmap_ctrl_done_valid),
    .load_llr            (u_llrmap.llr_q),
    .load_histogram      (u_llrmap.llrmap_ctrl_done_histogram),
    .revoke_ack_valid    (engine_sched_revoke_ack_valid),
    .revoke_ack_hit      (engine_sched_revoke_ack_hit),
    .stall_rule_valid    (u_ctrl.u_stop.rule_valid_q),
    .stall_rule_first    (u_ctrl.u_stop.rule_first_q),
    .stall_rule_zero     (u_ctrl.u_stop.rule_zero_q),
    .stall_rule_progress (u_ctrl.u_stop.rule_progress_q),
    .stall_rule_iteration(u_ctrl.u_stop.unsat_done_iter_q),
    .stall_cap           (u_ctrl.stop_ctrl_cap),
    .stall_count_next    (u_ctrl.u_stop.count_next),
    .stall_found_next    (u_ctrl.u_stop.found_next),
    .stall_window        (u_ctrl.u_stop.window_q),
    .stall_pending       (u_ctrl.u_stop.pending_q),
    .stall_end           (u_ctrl.end_stall)
);

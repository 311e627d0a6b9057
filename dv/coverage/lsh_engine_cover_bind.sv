// =============================================================================
// lsh_engine_cover_bind.sv : binds the decoder cover points
// =============================================================================

bind lsh_engine lsh_engine_cover u_lsh_engine_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .sched_read_valid  (u_ctrl.ctrl_tables_sched_ren),
    .sched_read_address(u_ctrl.ctrl_tables_sched_raddr),
    .decode_end      (u_ctrl.end_decode),
    .decode_converged(u_ctrl.end_converged),
    .decode_abort    (u_ctrl.end_abort),
    .decode_iteration(u_ctrl.dp_ctrl_done.iter),
    .decode_cap      (u_ctrl.cap_q),
    .lock_run        (u_ctrl.u_interlock.ctrl_lock_run),
    .lock_flush      (u_ctrl.u_interlock.ctrl_lock_flush),
    .lock_pair_valid (u_ctrl.u_interlock.fetch_lock_valid),
    .lock_hazard_a   (u_ctrl.u_interlock.hazard_a),
    .lock_hazard_b   (u_ctrl.u_interlock.hazard_b),
    .load_done_valid (u_llrmap.llrmap_ctrl_done_valid),
    .load_llr        (u_llrmap.llr_q),
    .load_histogram  (u_llrmap.llrmap_ctrl_done_histogram),
    .revoke_ack_valid(engine_sched_revoke_ack_valid),
    .revoke_ack_hit  (engine_sched_revoke_ack_hit)
);

// =============================================================================
// lsh_engine_bind.sv : binds the engine checkers
// =============================================================================

bind lsh_engine lsh_engine_checker #(
    .ENGINE_ID(ENGINE_ID)
) u_lsh_engine_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .sched_engine_dispatch_valid  (sched_engine_dispatch_valid),
    .engine_sched_dispatch_ready  (engine_sched_dispatch_ready),
    .sched_engine_dispatch        (sched_engine_dispatch),
    .sched_engine_revoke_valid    (sched_engine_revoke_valid),
    .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
    .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
    .engine_sched_start_valid     (engine_sched_start_valid),
    .engine_sched_end_valid       (engine_sched_end_valid),
    .engine_cwbuf_req_valid       (engine_cwbuf_req_valid),
    .cwbuf_engine_req_ready       (cwbuf_engine_req_ready),
    .engine_cwbuf_req             (engine_cwbuf_req),
    .engine_retry_result_valid    (engine_retry_result_valid),
    .retry_engine_result_ready    (retry_engine_result_ready),
    .engine_retry_result          (engine_retry_result),
    .engine_output_unload_valid   (engine_output_unload_valid),
    .output_engine_unload_ready   (output_engine_unload_ready),
    .engine_output_unload_data    (engine_output_unload_data),
    .engine_output_unload_last    (engine_output_unload_last),
    .engine_output_unload_hdr     (engine_output_unload_hdr),
    .engine_output_unload_discard (engine_output_unload_discard),
    .engine_regs_event_valid      (engine_regs_event_valid),
    .engine_regs_event            (engine_regs_event),
    .loaded_slot_valid            (u_ctrl.loaded_valid_q),
    .loaded_slot                  (u_ctrl.loaded_job_q.ctx.jid.slot),
    .load_write_valid             (llrmap_dp_wr_valid),
    .load_write_bank              (llrmap_dp_wr_bank),
    .decode_write_enable          (ctrl_dp_write_enable),
    .decode_bank                  (ctrl_dp_dec_bank),
    .unload_read_valid            (unload_dp_rd_valid),
    .unload_read_bank             (unload_dp_rd_bank),
    .record_write_start           (u_datapath.u_records.cnu_rec_wen),
    .record_write_busy            (u_datapath.u_records.write_busy_q),
    .record_advance               (u_datapath.u_records.advance),
    .record_ready                 (u_datapath.u_records.ready_q),
    .record_next_layer            (u_datapath.u_records.next_layer_q),
    .release_layer                (lock_dp_pair.layer)
);

bind lsh_dec_interlock lsh_dec_interlock_checker u_lsh_dec_interlock_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_lock_flush    (ctrl_lock_flush),
    .lock_dp_pair_valid (lock_dp_pair_valid),
    .lock_dp_pair       (lock_dp_pair),
    .dp_lock_land_valid (dp_lock_land_valid),
    .dp_lock_land       (dp_lock_land),
    .dp_lock_qfifo_pop  (dp_lock_qfifo_pop),
    .dp_lock_layer_start(dp_lock_layer_start),
    .pending_a_q        (pending_a_q),
    .pending_b_q        (pending_b_q),
    .qfifo_used_q       (qfifo_used_q),
    .layers_open_q      (layers_open_q)
);

bind lsh_dec_update lsh_dec_update_checker u_lsh_dec_update_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_dp_flush         (ctrl_dp_flush),
    .cnu_update_push_valid (cnu_update_push_valid),
    .qfifo_pop             (qfifo_pop),
    .qfifo_count           (qfifo_count),
    .cnu_update_layer_valid(cnu_update_layer_valid),
    .layer_pop             (layer_pop),
    .layer_count_q         (layer_count_q),
    .remaining_q           (remaining_q),
    .dp_ctrl_done_valid    (dp_ctrl_done_valid),
    .u4_write              (u4_write)
);

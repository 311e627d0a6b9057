// =============================================================================
// lsh_engine.sv : one decoder engine
// =============================================================================

module lsh_engine
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int ENGINE_ID = 0,
    parameter int LANES     = Z
) (
    input logic clk,
    input logic rst_n,

    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,

    input  logic                       sched_engine_dispatch_valid,
    output logic                       engine_sched_dispatch_ready,
    input  lsh_job_ctx_t               sched_engine_dispatch,
    input  logic                       sched_engine_revoke_valid,
    output logic                       engine_sched_revoke_ack_valid,
    output logic                       engine_sched_revoke_ack_hit,
    output logic                       engine_sched_start_valid,
    output logic                       engine_sched_end_valid,
    output logic         [CYCLE_W-1:0] engine_sched_end_cycles,

    input logic     retry_engine_stop_valid,
    input lsh_jid_t retry_engine_stop_jid,

    output logic         engine_cwbuf_req_valid,
    input  logic         cwbuf_engine_req_ready,
    output lsh_buf_req_t engine_cwbuf_req,
    input  logic         cwbuf_engine_rsp_valid,
    input  lsh_buf_rsp_t cwbuf_engine_rsp,

    output logic            engine_retry_result_valid,
    input  logic            retry_engine_result_ready,
    output lsh_dec_result_t engine_retry_result,

    output logic                         engine_output_unload_valid,
    input  logic                         output_engine_unload_ready,
    output logic            [DATA_W-1:0] engine_output_unload_data,
    output logic                         engine_output_unload_last,
    output lsh_unload_hdr_t              engine_output_unload_hdr,
    output logic                         engine_output_unload_discard,

    output logic       engine_regs_event_valid,
    output lsh_event_t engine_regs_event
);

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic                                           fetch_tables_pair_ren;
  logic             [      PAIR_W-1:0]            fetch_tables_pair_raddr;
  lsh_code_pair_t                                 tables_fetch_pair_rdata;
  logic             [LAYER_PAIR_W-1:0]            tables_fetch_layer_pairs [BASE_ROWS];
  logic                                           llrmap_tables_bank;
  logic             [ LLR_TABLE_W-1:0]            llrmap_tables_table;
  logic             [    NUM_BINS-1:0][LLR_W-1:0] tables_llrmap_llr;
  logic                                           ctrl_tables_profile_bank;
  logic             [   PROFILE_W-1:0]            ctrl_tables_profile;
  lsh_profile_t                                   tables_ctrl_profile;
  logic                                           ctrl_tables_sched_ren;
  logic             [SCHED_ADDR_W-1:0]            ctrl_tables_sched_raddr;
  lsh_sched_entry_t                               tables_ctrl_sched_rdata;

  lsh_dec_tables u_tables (
      .clk                     (clk),
      .regs_all_tbl_wr_valid   (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr         (regs_all_tbl_wr),
      .fetch_tables_pair_ren   (fetch_tables_pair_ren),
      .fetch_tables_pair_raddr (fetch_tables_pair_raddr),
      .tables_fetch_pair_rdata (tables_fetch_pair_rdata),
      .tables_fetch_layer_pairs(tables_fetch_layer_pairs),
      .llrmap_tables_bank      (llrmap_tables_bank),
      .llrmap_tables_table     (llrmap_tables_table),
      .tables_llrmap_llr       (tables_llrmap_llr),
      .ctrl_tables_profile_bank(ctrl_tables_profile_bank),
      .ctrl_tables_profile     (ctrl_tables_profile),
      .tables_ctrl_profile     (tables_ctrl_profile),
      .ctrl_tables_sched_ren   (ctrl_tables_sched_ren),
      .ctrl_tables_sched_raddr (ctrl_tables_sched_raddr),
      .tables_ctrl_sched_rdata (tables_ctrl_sched_rdata)
  );

  // ===========================================================================
  // Load
  // ===========================================================================

  logic                               ctrl_llrmap_start;
  logic                               ctrl_llrmap_bank;
  logic [     SLOT_W-1:0]             ctrl_llrmap_slot;
  logic                               ctrl_llrmap_table_bank;
  logic [LLR_TABLE_W-1:0]             ctrl_llrmap_table;
  logic                               ctrl_llrmap_abort;
  logic                               llrmap_ctrl_idle;
  logic                               llrmap_ctrl_done_valid;
  logic                               llrmap_ctrl_done_parity;
  logic [   NUM_BINS-1:0][HIST_W-1:0] llrmap_ctrl_done_histogram;
  logic                               llrmap_ctrl_drained_valid;
  logic                               llrmap_ctrl_drained_fault;
  logic                               llrmap_dp_wr_valid;
  logic                               llrmap_dp_wr_bank;
  logic [      ROW_W-1:0]             llrmap_dp_wr_row;
  logic [      LANES-1:0][ APP_W-1:0] llrmap_dp_wr_data;
  logic                               llrmap_dp_rot_clear_valid;
  logic                               llrmap_dp_rot_clear_bank;

  lsh_llrmap #(
      .LANES(LANES)
  ) u_llrmap (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_llrmap_start         (ctrl_llrmap_start),
      .ctrl_llrmap_bank          (ctrl_llrmap_bank),
      .ctrl_llrmap_slot          (ctrl_llrmap_slot),
      .ctrl_llrmap_table_bank    (ctrl_llrmap_table_bank),
      .ctrl_llrmap_table         (ctrl_llrmap_table),
      .ctrl_llrmap_abort         (ctrl_llrmap_abort),
      .llrmap_ctrl_idle          (llrmap_ctrl_idle),
      .llrmap_ctrl_done_valid    (llrmap_ctrl_done_valid),
      .llrmap_ctrl_done_parity   (llrmap_ctrl_done_parity),
      .llrmap_ctrl_done_histogram(llrmap_ctrl_done_histogram),
      .llrmap_ctrl_drained_valid (llrmap_ctrl_drained_valid),
      .llrmap_ctrl_drained_fault (llrmap_ctrl_drained_fault),
      .llrmap_tables_bank        (llrmap_tables_bank),
      .llrmap_tables_table       (llrmap_tables_table),
      .tables_llrmap_llr         (tables_llrmap_llr),
      .engine_cwbuf_req_valid    (engine_cwbuf_req_valid),
      .cwbuf_engine_req_ready    (cwbuf_engine_req_ready),
      .engine_cwbuf_req          (engine_cwbuf_req),
      .cwbuf_engine_rsp_valid    (cwbuf_engine_rsp_valid),
      .cwbuf_engine_rsp          (cwbuf_engine_rsp),
      .llrmap_dp_wr_valid        (llrmap_dp_wr_valid),
      .llrmap_dp_wr_bank         (llrmap_dp_wr_bank),
      .llrmap_dp_wr_row          (llrmap_dp_wr_row),
      .llrmap_dp_wr_data         (llrmap_dp_wr_data),
      .llrmap_dp_rot_clear_valid (llrmap_dp_rot_clear_valid),
      .llrmap_dp_rot_clear_bank  (llrmap_dp_rot_clear_bank)
  );

  // ===========================================================================
  // Decode control
  // ===========================================================================

  logic                               ctrl_unload_req_valid;
  logic                               unload_ctrl_req_ready;
  lsh_dec_unload_req_t                ctrl_unload_req;
  logic                [         1:0] unload_ctrl_bank_busy;
  logic                               unload_ctrl_illegal_valid;
  logic                [  SLOT_W-1:0] unload_ctrl_illegal_slot;
  logic                               ctrl_dp_flush;
  logic                               ctrl_dp_write_enable;
  logic                               ctrl_dp_dec_bank;
  logic                [  NORM_W-1:0] ctrl_dp_norm;
  logic                [OFFSET_W-1:0] ctrl_dp_offset;
  logic                               lock_dp_pair_valid;
  lsh_dec_pair_t                      lock_dp_pair;
  logic                               dp_lock_land_valid;
  lsh_dec_land_t                      dp_lock_land;
  logic                               dp_lock_qfifo_pop;
  logic                               dp_lock_layer_start;
  logic                               dp_ctrl_unsat_valid;
  lsh_dec_unsat_t                     dp_ctrl_unsat;
  logic                               dp_ctrl_done_valid;
  lsh_dec_done_t                      dp_ctrl_done;
  logic                               dp_ctrl_qfifo_empty;
  logic                               dp_ctrl_ptr_repaired;
  logic                               dp_ctrl_ptr_fatal;
  logic                               dp_lock_rec_ready;

  lsh_dec_ctrl #(
      .ENGINE_ID(ENGINE_ID)
  ) u_ctrl (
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
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .retry_engine_stop_valid      (retry_engine_stop_valid),
      .retry_engine_stop_jid        (retry_engine_stop_jid),
      .engine_retry_result_valid    (engine_retry_result_valid),
      .retry_engine_result_ready    (retry_engine_result_ready),
      .engine_retry_result          (engine_retry_result),
      .engine_regs_event_valid      (engine_regs_event_valid),
      .engine_regs_event            (engine_regs_event),
      .ctrl_tables_profile_bank     (ctrl_tables_profile_bank),
      .ctrl_tables_profile          (ctrl_tables_profile),
      .tables_ctrl_profile          (tables_ctrl_profile),
      .ctrl_tables_sched_ren        (ctrl_tables_sched_ren),
      .ctrl_tables_sched_raddr      (ctrl_tables_sched_raddr),
      .tables_ctrl_sched_rdata      (tables_ctrl_sched_rdata),
      .fetch_tables_pair_ren        (fetch_tables_pair_ren),
      .fetch_tables_pair_raddr      (fetch_tables_pair_raddr),
      .tables_fetch_pair_rdata      (tables_fetch_pair_rdata),
      .tables_fetch_layer_pairs     (tables_fetch_layer_pairs),
      .ctrl_llrmap_start            (ctrl_llrmap_start),
      .ctrl_llrmap_bank             (ctrl_llrmap_bank),
      .ctrl_llrmap_slot             (ctrl_llrmap_slot),
      .ctrl_llrmap_table_bank       (ctrl_llrmap_table_bank),
      .ctrl_llrmap_table            (ctrl_llrmap_table),
      .ctrl_llrmap_abort            (ctrl_llrmap_abort),
      .llrmap_ctrl_idle             (llrmap_ctrl_idle),
      .llrmap_ctrl_done_valid       (llrmap_ctrl_done_valid),
      .llrmap_ctrl_done_parity      (llrmap_ctrl_done_parity),
      .llrmap_ctrl_done_histogram   (llrmap_ctrl_done_histogram),
      .llrmap_ctrl_drained_valid    (llrmap_ctrl_drained_valid),
      .llrmap_ctrl_drained_fault    (llrmap_ctrl_drained_fault),
      .ctrl_unload_req_valid        (ctrl_unload_req_valid),
      .unload_ctrl_req_ready        (unload_ctrl_req_ready),
      .ctrl_unload_req              (ctrl_unload_req),
      .unload_ctrl_bank_busy        (unload_ctrl_bank_busy),
      .unload_ctrl_illegal_valid    (unload_ctrl_illegal_valid),
      .unload_ctrl_illegal_slot     (unload_ctrl_illegal_slot),
      .ctrl_dp_flush                (ctrl_dp_flush),
      .ctrl_dp_write_enable         (ctrl_dp_write_enable),
      .ctrl_dp_dec_bank             (ctrl_dp_dec_bank),
      .ctrl_dp_norm                 (ctrl_dp_norm),
      .ctrl_dp_offset               (ctrl_dp_offset),
      .lock_dp_pair_valid           (lock_dp_pair_valid),
      .lock_dp_pair                 (lock_dp_pair),
      .dp_lock_land_valid           (dp_lock_land_valid),
      .dp_lock_land                 (dp_lock_land),
      .dp_lock_qfifo_pop            (dp_lock_qfifo_pop),
      .dp_lock_layer_start          (dp_lock_layer_start),
      .dp_ctrl_unsat_valid          (dp_ctrl_unsat_valid),
      .dp_ctrl_unsat                (dp_ctrl_unsat),
      .dp_ctrl_done_valid           (dp_ctrl_done_valid),
      .dp_ctrl_done                 (dp_ctrl_done),
      .dp_ctrl_qfifo_empty          (dp_ctrl_qfifo_empty),
      .dp_ctrl_ptr_repaired         (dp_ctrl_ptr_repaired),
      .dp_ctrl_ptr_fatal            (dp_ctrl_ptr_fatal),
      .dp_lock_rec_ready            (dp_lock_rec_ready)
  );

  // ===========================================================================
  // Datapath
  // ===========================================================================

  logic               unload_dp_rd_valid;
  logic               unload_dp_rd_bank;
  logic [  COL_W-1:0] unload_dp_rd_col;
  logic [  LANES-1:0] dp_unload_rd_signs;
  logic [SHIFT_W-1:0] dp_unload_rd_rotation;

  lsh_dec_datapath #(
      .LANES(LANES)
  ) u_datapath (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_dp_flush            (ctrl_dp_flush),
      .ctrl_dp_write_enable     (ctrl_dp_write_enable),
      .ctrl_dp_dec_bank         (ctrl_dp_dec_bank),
      .ctrl_dp_norm             (ctrl_dp_norm),
      .ctrl_dp_offset           (ctrl_dp_offset),
      .lock_dp_pair_valid       (lock_dp_pair_valid),
      .lock_dp_pair             (lock_dp_pair),
      .dp_lock_land_valid       (dp_lock_land_valid),
      .dp_lock_land             (dp_lock_land),
      .dp_lock_qfifo_pop        (dp_lock_qfifo_pop),
      .dp_lock_layer_start      (dp_lock_layer_start),
      .dp_ctrl_unsat_valid      (dp_ctrl_unsat_valid),
      .dp_ctrl_unsat            (dp_ctrl_unsat),
      .dp_ctrl_done_valid       (dp_ctrl_done_valid),
      .dp_ctrl_done             (dp_ctrl_done),
      .dp_ctrl_qfifo_empty      (dp_ctrl_qfifo_empty),
      .dp_ctrl_ptr_repaired     (dp_ctrl_ptr_repaired),
      .dp_ctrl_ptr_fatal        (dp_ctrl_ptr_fatal),
      .dp_lock_rec_ready        (dp_lock_rec_ready),
      .llrmap_dp_wr_valid       (llrmap_dp_wr_valid),
      .llrmap_dp_wr_bank        (llrmap_dp_wr_bank),
      .llrmap_dp_wr_row         (llrmap_dp_wr_row),
      .llrmap_dp_wr_data        (llrmap_dp_wr_data),
      .llrmap_dp_rot_clear_valid(llrmap_dp_rot_clear_valid),
      .llrmap_dp_rot_clear_bank (llrmap_dp_rot_clear_bank),
      .unload_dp_rd_valid       (unload_dp_rd_valid),
      .unload_dp_rd_bank        (unload_dp_rd_bank),
      .unload_dp_rd_col         (unload_dp_rd_col),
      .dp_unload_rd_signs       (dp_unload_rd_signs),
      .dp_unload_rd_rotation    (dp_unload_rd_rotation)
  );

  // ===========================================================================
  // Unload
  // ===========================================================================

  logic [LANES-1:0] unload_output_data;

  lsh_dec_unload #(
      .LANES(LANES)
  ) u_unload (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ctrl_unload_req_valid       (ctrl_unload_req_valid),
      .unload_ctrl_req_ready       (unload_ctrl_req_ready),
      .ctrl_unload_req             (ctrl_unload_req),
      .unload_ctrl_bank_busy       (unload_ctrl_bank_busy),
      .unload_dp_rd_valid          (unload_dp_rd_valid),
      .unload_dp_rd_bank           (unload_dp_rd_bank),
      .unload_dp_rd_col            (unload_dp_rd_col),
      .dp_unload_rd_signs          (dp_unload_rd_signs),
      .dp_unload_rd_rotation       (dp_unload_rd_rotation),
      .engine_output_unload_valid  (engine_output_unload_valid),
      .output_engine_unload_ready  (output_engine_unload_ready),
      .engine_output_unload_data   (unload_output_data),
      .engine_output_unload_last   (engine_output_unload_last),
      .engine_output_unload_hdr    (engine_output_unload_hdr),
      .engine_output_unload_discard(engine_output_unload_discard),
      .unload_ctrl_illegal_valid   (unload_ctrl_illegal_valid),
      .unload_ctrl_illegal_slot    (unload_ctrl_illegal_slot)
  );

  // Narrow builds fill the upper data bits with zeros
  if (LANES < DATA_W) begin : g_unload_pad
    assign engine_output_unload_data = {{(DATA_W - LANES) {1'b0}}, unload_output_data};
  end else begin : g_unload_full
    assign engine_output_unload_data = unload_output_data;
  end

endmodule

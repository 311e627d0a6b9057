// =============================================================================
// lsh_bf.sv : gradient bit-flipping first-pass engine
// =============================================================================

module lsh_bf
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,
    input logic        regs_all_enable,

    output logic bf_regs_fp_unusable,

    input  logic         sched_bf_dispatch_valid,
    output logic         bf_sched_dispatch_ready,
    input  lsh_job_ctx_t sched_bf_dispatch,
    input  logic         sched_bf_dispatch_stop,

    output logic               bf_sched_start_valid,
    output logic               bf_sched_end_valid,
    output logic [CYCLE_W-1:0] bf_sched_end_cycles,
    output lsh_jid_t           bf_sched_end_jid,

    input logic     retry_engine_stop_valid,
    input lsh_jid_t retry_engine_stop_jid,

    output logic              bf_cwbuf_req_valid,
    input  logic              cwbuf_bf_req_ready,
    output lsh_buf_req_t      bf_cwbuf_req,
    input  logic              cwbuf_bf_rsp_valid,
    input  lsh_buf_hard_rsp_t cwbuf_bf_rsp,

    output logic            bf_retry_result_valid,
    input  logic            retry_bf_result_ready,
    output lsh_dec_result_t bf_retry_result,

    output logic                         bf_output_unload_valid,
    input  logic                         output_bf_unload_ready,
    output logic            [DATA_W-1:0] bf_output_unload_data,
    output logic                         bf_output_unload_last,
    output lsh_unload_hdr_t              bf_output_unload_hdr,
    output logic                         bf_output_unload_discard,

    output logic       bf_regs_event_valid,
    output lsh_event_t bf_regs_event
);

  localparam int NUM_BANKS = 2;

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic                            walk_ready;
  // The walk start and the issue tag are read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            walk_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            walk_illegal;
  logic            [    COL_W-1:0] decode_walk_column;
  lsh_bf_view_t                    walk_decode_view;
  logic                            profile_bank;
  logic            [PROFILE_W-1:0] profile_index;
  lsh_bf_profile_t                 profile_entry;
  lsh_bf_profile_t                 profile_entry_q;

  lsh_bf_walk u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .regs_all_enable      (regs_all_enable),
      .bf_regs_fp_unusable  (bf_regs_fp_unusable),
      .walk_ctrl_ready      (walk_ready),
      .walk_ctrl_start      (walk_start),
      .walk_ctrl_illegal    (walk_illegal),
      .decode_walk_column   (decode_walk_column),
      .walk_decode_view     (walk_decode_view)
  );

  lsh_bf_profile u_profile (
      .clk                  (clk),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .ctrl_profile_bank    (profile_bank),
      .ctrl_profile_index   (profile_index),
      .profile_ctrl_entry   (profile_entry)
  );

  // ===========================================================================
  // Bank state
  // ===========================================================================

  // Jobs take the banks in turn, so the tail bank is the free one whenever a
  // bank is free, and results leave from the head bank in dispatch order.
  lsh_job_ctx_t                   ctx_q            [NUM_BANKS];
  lsh_bf_result_t                 result_q         [NUM_BANKS];
  logic           [NUM_BANKS-1:0] busy_q;
  logic           [NUM_BANKS-1:0] load_pending_q;
  logic           [NUM_BANKS-1:0] loaded_q;
  logic           [NUM_BANKS-1:0] unload_pending_q;
  logic           [NUM_BANKS-1:0] unloading_q;
  logic           [NUM_BANKS-1:0] reported_q;
  logic           [NUM_BANKS-1:0] result_valid_q;
  logic                           head_q;
  logic                           tail_q;
  logic           [NUM_BANKS-1:0] stop_hit;
  logic                           dispatch_fire;
  logic                           result_fire;

  assign bf_sched_dispatch_ready = walk_ready && !busy_q[tail_q];
  assign dispatch_fire = sched_bf_dispatch_valid && bf_sched_dispatch_ready;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stop
    assign stop_hit[b] = retry_engine_stop_valid && busy_q[b] && !result_valid_q[b]
        && !unload_pending_q[b] && !unloading_q[b] && !reported_q[b]
        && (ctx_q[b].jid == retry_engine_stop_jid);
  end

  // ===========================================================================
  // Load
  // ===========================================================================

  logic             load_idle;
  logic             load_active;
  logic             load_bank;
  logic             load_done_valid;
  logic             load_done_parity;
  logic             load_done_aborted;
  logic             load_illegal;
  logic             load_start;
  logic             load_pick;
  logic             load_bank_wr_valid;
  logic [COL_W-1:0] load_bank_wr_column;
  logic [    Z-1:0] load_bank_wr_data;

  assign load_pick  = load_pending_q[head_q] ? head_q : !head_q;
  assign load_start = load_idle && load_pending_q[load_pick] && !stop_hit[load_pick];

  lsh_bf_load u_load (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_load_start       (load_start),
      .ctrl_load_bank        (load_pick),
      .ctrl_load_slot        (ctx_q[load_pick].jid.slot),
      .ctrl_load_abort       (load_active && stop_hit[load_bank]),
      .load_ctrl_idle        (load_idle),
      .load_ctrl_active      (load_active),
      .load_ctrl_bank        (load_bank),
      .load_ctrl_done_valid  (load_done_valid),
      .load_ctrl_done_parity (load_done_parity),
      .load_ctrl_done_aborted(load_done_aborted),
      .load_ctrl_illegal     (load_illegal),
      .bf_cwbuf_req_valid    (bf_cwbuf_req_valid),
      .cwbuf_bf_req_ready    (cwbuf_bf_req_ready),
      .bf_cwbuf_req          (bf_cwbuf_req),
      .cwbuf_bf_rsp_valid    (cwbuf_bf_rsp_valid),
      .cwbuf_bf_rsp          (cwbuf_bf_rsp),
      .load_bank_wr_valid    (load_bank_wr_valid),
      .load_bank_wr_column   (load_bank_wr_column),
      .load_bank_wr_data     (load_bank_wr_data)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                        decode_idle;
  logic                        decode_active;
  logic                        decode_bank;
  logic                        decode_done_valid;
  lsh_bf_outcome_t             decode_outcome;
  logic                        decode_illegal;
  /* verilator lint_off UNUSEDSIGNAL */
  lsh_bf_tag_t                 decode_issue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        decode_start;
  logic                        decode_pick;
  logic                        decode_bank_rd_valid;
  logic            [COL_W-1:0] decode_bank_rd_column;
  logic            [    Z-1:0] bank_decode_x;
  logic            [    Z-1:0] bank_decode_y;
  logic                        decode_bank_wr_valid;
  logic            [COL_W-1:0] decode_bank_wr_column;
  logic            [    Z-1:0] decode_bank_wr_data;

  assign decode_pick   = loaded_q[head_q] ? head_q : !head_q;
  assign decode_start  = decode_idle && loaded_q[decode_pick] && !stop_hit[decode_pick];
  assign profile_bank  = ctx_q[decode_pick].bank;
  assign profile_index = ctx_q[decode_pick].profile;

  // The decode takes its profile a cycle after its start, from this register.
  always_ff @(posedge clk) begin
    profile_entry_q <= profile_entry;
  end

  lsh_bf_decode u_decode (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_decode_start     (decode_start),
      .ctrl_decode_bank      (decode_pick),
      .ctrl_decode_profile   (profile_entry_q),
      .ctrl_decode_abort     (decode_active && stop_hit[decode_bank]),
      .decode_ctrl_idle      (decode_idle),
      .decode_ctrl_active    (decode_active),
      .decode_ctrl_bank      (decode_bank),
      .decode_ctrl_done_valid(decode_done_valid),
      .decode_ctrl_outcome   (decode_outcome),
      .decode_ctrl_illegal   (decode_illegal),
      .decode_ctrl_issue     (decode_issue),
      .decode_walk_column    (decode_walk_column),
      .walk_decode_view      (walk_decode_view),
      .decode_bank_rd_valid  (decode_bank_rd_valid),
      .decode_bank_rd_column (decode_bank_rd_column),
      .bank_decode_x         (bank_decode_x),
      .bank_decode_y         (bank_decode_y),
      .decode_bank_wr_valid  (decode_bank_wr_valid),
      .decode_bank_wr_column (decode_bank_wr_column),
      .decode_bank_wr_data   (decode_bank_wr_data)
  );

  // ===========================================================================
  // Unload
  // ===========================================================================

  logic                        unload_idle;
  logic                        unload_active;
  logic                        unload_bank;
  logic                        unload_done_valid;
  logic                        unload_illegal;
  logic                        unload_start;
  logic                        unload_pick;
  lsh_unload_hdr_t             unload_hdr;
  logic                        unload_bank_rd_valid;
  logic            [COL_W-1:0] unload_bank_rd_column;
  logic            [    Z-1:0] bank_unload_x;

  // With both banks busy the tail bank holds the older job.
  assign unload_pick = unload_pending_q[tail_q] ? tail_q : !tail_q;
  assign unload_start = unload_idle && unload_pending_q[unload_pick];
  assign unload_hdr.jid = ctx_q[unload_pick].jid;
  assign unload_hdr.dest_addr = ctx_q[unload_pick].dest_addr;

  lsh_bf_unload u_unload (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_unload_start       (unload_start),
      .ctrl_unload_bank        (unload_pick),
      .ctrl_unload_hdr         (unload_hdr),
      .unload_ctrl_idle        (unload_idle),
      .unload_ctrl_active      (unload_active),
      .unload_ctrl_bank        (unload_bank),
      .unload_ctrl_done_valid  (unload_done_valid),
      .unload_ctrl_illegal     (unload_illegal),
      .unload_bank_rd_valid    (unload_bank_rd_valid),
      .unload_bank_rd_column   (unload_bank_rd_column),
      .bank_unload_x           (bank_unload_x),
      .bf_output_unload_valid  (bf_output_unload_valid),
      .output_bf_unload_ready  (output_bf_unload_ready),
      .bf_output_unload_data   (bf_output_unload_data),
      .bf_output_unload_last   (bf_output_unload_last),
      .bf_output_unload_hdr    (bf_output_unload_hdr),
      .bf_output_unload_discard(bf_output_unload_discard)
  );

  // ===========================================================================
  // Arrays
  // ===========================================================================

  lsh_bf_banks u_banks (
      .clk                  (clk),
      .load_bank_wr_valid   (load_bank_wr_valid),
      .load_bank_wr_bank    (load_bank),
      .load_bank_wr_column  (load_bank_wr_column),
      .load_bank_wr_data    (load_bank_wr_data),
      .decode_bank_rd_valid (decode_bank_rd_valid),
      .decode_bank_bank     (decode_bank),
      .decode_bank_rd_column(decode_bank_rd_column),
      .bank_decode_x        (bank_decode_x),
      .bank_decode_y        (bank_decode_y),
      .decode_bank_wr_valid (decode_bank_wr_valid),
      .decode_bank_wr_column(decode_bank_wr_column),
      .decode_bank_wr_data  (decode_bank_wr_data),
      .unload_bank_rd_valid (unload_bank_rd_valid),
      .unload_bank_bank     (unload_bank),
      .unload_bank_rd_column(unload_bank_rd_column),
      .bank_unload_x        (bank_unload_x)
  );

  // ===========================================================================
  // Job hand-off
  // ===========================================================================

  assign result_fire = bf_retry_result_valid && retry_bf_result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= '0;
      load_pending_q   <= '0;
      loaded_q         <= '0;
      unload_pending_q <= '0;
      unloading_q      <= '0;
      reported_q       <= '0;
      result_valid_q   <= '0;
      head_q           <= 1'b0;
      tail_q           <= 1'b0;
    end else begin
      // A job stopped on its way here is handed back at once, as a
      // loaded job would be.
      if (dispatch_fire) begin
        tail_q                 <= !tail_q;
        busy_q[tail_q]         <= 1'b1;
        load_pending_q[tail_q] <= !bf_regs_fp_unusable && !sched_bf_dispatch_stop;
        result_valid_q[tail_q] <= bf_regs_fp_unusable || sched_bf_dispatch_stop;
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (stop_hit[b] && load_pending_q[b]) begin
          load_pending_q[b] <= 1'b0;
          result_valid_q[b] <= 1'b1;
        end
        if (stop_hit[b] && loaded_q[b]) begin
          loaded_q[b]       <= 1'b0;
          result_valid_q[b] <= 1'b1;
        end
      end

      if (load_start) begin
        load_pending_q[load_pick] <= 1'b0;
      end
      if (load_done_valid) begin
        if (load_done_aborted || load_done_parity || stop_hit[load_bank]) begin
          result_valid_q[load_bank] <= 1'b1;
        end else begin
          loaded_q[load_bank] <= 1'b1;
        end
      end

      if (decode_start) begin
        loaded_q[decode_pick] <= 1'b0;
      end
      // The result of a converged decode goes out before its unload, as an
      // engine's does, so the output's verdict never reaches the retry
      // sequencer ahead of it. The bank stays busy until both are done.
      if (decode_done_valid) begin
        result_valid_q[decode_bank] <= 1'b1;
        if (decode_outcome.converged) begin
          unload_pending_q[decode_bank] <= 1'b1;
        end
      end

      if (unload_start) begin
        unload_pending_q[unload_pick] <= 1'b0;
        unloading_q[unload_pick]      <= 1'b1;
      end
      if (unload_done_valid) begin
        unloading_q[unload_bank] <= 1'b0;
        if (reported_q[unload_bank]) begin
          reported_q[unload_bank] <= 1'b0;
          busy_q[unload_bank]     <= 1'b0;
        end
      end

      if (result_fire) begin
        head_q                 <= !head_q;
        result_valid_q[head_q] <= 1'b0;
        if ((unload_pending_q[head_q] || unloading_q[head_q])
            && !(unload_done_valid && unload_bank == head_q)) begin
          reported_q[head_q] <= 1'b1;
        end else begin
          busy_q[head_q] <= 1'b0;
        end
      end
    end
  end

  // result fields, each bank written by one step at a time
  always_ff @(posedge clk) begin
    if (dispatch_fire) begin
      ctx_q[tail_q]            <= sched_bf_dispatch;
      result_q[tail_q]         <= '0;
      result_q[tail_q].aborted <= sched_bf_dispatch_stop;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (stop_hit[b] && (load_pending_q[b] || loaded_q[b])) begin
        result_q[b].aborted <= 1'b1;
      end
    end
    if (load_done_valid) begin
      result_q[load_bank].parity_error <= load_done_parity && !load_done_aborted
          && !stop_hit[load_bank];
      result_q[load_bank].aborted <= load_done_aborted || stop_hit[load_bank];
    end
    if (decode_done_valid) begin
      result_q[decode_bank].converged  <= decode_outcome.converged;
      result_q[decode_bank].aborted    <= decode_outcome.aborted;
      result_q[decode_bank].fault      <= decode_outcome.fault;
      result_q[decode_bank].iterations <= decode_outcome.iterations;
      result_q[decode_bank].cycles     <= decode_outcome.cycles;
    end
  end

  // ===========================================================================
  // Result and scheduler pulses
  // ===========================================================================

  always_comb begin
    bf_retry_result              = '0;
    bf_retry_result.jid          = ctx_q[head_q].jid;
    bf_retry_result.converged    = result_q[head_q].converged;
    bf_retry_result.parity_error = result_q[head_q].parity_error;
    bf_retry_result.aborted      = result_q[head_q].aborted;
    bf_retry_result.fault        = result_q[head_q].fault;
    bf_retry_result.iterations   = result_q[head_q].iterations;
    bf_retry_result.cycles       = result_q[head_q].cycles;
  end

  assign bf_retry_result_valid = result_valid_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_sched_start_valid <= 1'b0;
      bf_sched_end_valid   <= 1'b0;
      bf_sched_end_cycles  <= '0;
      bf_sched_end_jid     <= '0;
    end else begin
      bf_sched_start_valid <= decode_start;
      bf_sched_end_valid   <= result_fire;
      if (result_fire) begin
        bf_sched_end_cycles <= result_q[head_q].cycles;
        bf_sched_end_jid    <= ctx_q[head_q].jid;
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  localparam int EventSources = 5;
  localparam lsh_event_e EventCode[EventSources] = '{
      EV_FSM_ILLEGAL,
      EV_FSM_ILLEGAL,
      EV_FSM_ILLEGAL,
      EV_FSM_ILLEGAL,
      EV_FP_UNUSABLE
  };

  logic [EventSources-1:0] event_raise;
  logic [      SLOT_W-1:0] event_raise_slot[EventSources];
  logic [EventSources-1:0] event_pending_q;
  logic [      SLOT_W-1:0] event_slot_q    [EventSources];
  logic [EventSources-1:0] event_send;
  logic [EventSources-1:0] illegal_q;
  logic [EventSources-1:0] illegal_now;

  // A job outside the FSM in hand logs slot 0.
  always_comb begin
    illegal_now         = {1'b0, walk_illegal, unload_illegal, load_illegal, decode_illegal};
    event_raise         = illegal_now & ~illegal_q;
    event_raise[4]      = dispatch_fire && bf_regs_fp_unusable;
    event_raise_slot[0] = decode_active ? ctx_q[decode_bank].jid.slot : '0;
    event_raise_slot[1] = load_active ? ctx_q[load_bank].jid.slot : '0;
    event_raise_slot[2] = unload_active ? ctx_q[unload_bank].jid.slot : '0;
    event_raise_slot[3] = '0;
    event_raise_slot[4] = sched_bf_dispatch.jid.slot;
    event_send          = event_pending_q & ~(event_pending_q - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_q           <= '0;
      event_pending_q     <= '0;
      bf_regs_event_valid <= 1'b0;
      bf_regs_event       <= '0;
      for (int i = 0; i < EventSources; i++) begin
        event_slot_q[i] <= '0;
      end
    end else begin
      illegal_q           <= illegal_now;
      bf_regs_event_valid <= 1'b0;
      for (int i = 0; i < EventSources; i++) begin
        if (event_send[i]) begin
          bf_regs_event_valid <= 1'b1;
          bf_regs_event.unit  <= UNIT_FIRST;
          bf_regs_event.slot  <= event_slot_q[i];
          bf_regs_event.code  <= EventCode[i];
        end
      end
      event_pending_q <= (event_pending_q & ~event_send) | event_raise;
      for (int i = 0; i < EventSources; i++) begin
        if (event_raise[i]) begin
          event_slot_q[i] <= event_raise_slot[i];
        end
      end
    end
  end

endmodule

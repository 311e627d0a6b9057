// =============================================================================
// lsh_regs_checker.sv : register block assertions
// =============================================================================

module lsh_regs_checker
  import lsh_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axil_awvalid,
    input logic                          s_axil_awready,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_wready,
    input logic        [            1:0] s_axil_bresp,
    input logic                          s_axil_bvalid,
    input logic                          s_axil_bready,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_arready,
    input logic        [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic        [            1:0] s_axil_rresp,
    input logic                          s_axil_rvalid,
    input logic                          s_axil_rready,
    input logic                          regs_all_tbl_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the table, the bank, the index and a few data fields are checked here.
    input lsh_tbl_wr_t                   regs_all_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          regs_all_active_bank,
    input logic                          regs_all_enable,
    input logic                          regs_all_disabled,
    input logic                          regs_retry_commit,
    input logic        [           31:0] regs_retry_rebuild_watchdog,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the weight of each queue is checked here.
    input lsh_qcfg_t                     regs_sched_qcfg            [NUM_QUEUES],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [           15:0] regs_sched_quantum,
    input logic                          regs_fsm_illegal,
    input logic                          wr_go,
    input logic        [AXIL_ADDR_W-3:0] wr_word,
    input logic        [AXIL_DATA_W-1:0] wr_data,
    input logic                          wr_error,
    input logic        [ NUM_QUEUES-1:0] regs_sched_abort_set,
    input logic        [ NUM_QUEUES-1:0] regs_sched_queue_enable,
    input logic        [            3:0] irq_status_q,
    input logic        [            3:0] irq_enable_q,
    input logic                          irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  // Reset sampled as data
  logic in_reset_q;

  // Flops hold their reset values once reset has been seen at an edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !s_axil_bvalid && !s_axil_rvalid);
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Response stability
  // ===========================================================================

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10));

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> (s_axil_rresp == 2'b00) || (s_axil_rresp == 2'b10));

  // ===========================================================================
  // One response per request
  // ===========================================================================

  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(s_axil_awvalid && s_axil_awready) -
          2'(s_axil_bvalid && s_axil_bready);
      w_open_q <= w_open_q + 2'(s_axil_wvalid && s_axil_wready) -
          2'(s_axil_bvalid && s_axil_bready);
      ar_open_q <= ar_open_q + 2'(s_axil_arvalid && s_axil_arready) -
          2'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_open_q <= 2'd1) && (w_open_q <= 2'd1));

  a_one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1);

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> (aw_open_q == 2'd1) && (w_open_q == 2'd1));

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q == 2'd1);

  // ===========================================================================
  // Tables, enables and interrupt
  // ===========================================================================

  function automatic logic table_banked(lsh_table_e table_id);
    return (table_id != TBL_CODE_PAIR) && (table_id != TBL_CODE_LAYER);
  endfunction

  a_tbl_inactive_bank :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_tbl_wr_valid && table_banked(
      regs_all_tbl_wr.table_id
  ) |-> regs_all_tbl_wr.bank != regs_all_active_bank);

  a_code_write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_tbl_wr_valid && !table_banked(
      regs_all_tbl_wr.table_id
  ) |-> regs_all_disabled);

  // First-pass caps are 1 to 32 and thresholds 0 to 5, with bit 3 of each
  // threshold nibble dropped.
  function automatic logic fp_profile_legal(lsh_tbl_wr_t wr);
    if (wr.index[2:0] == 3'd0)
      return (wr.data[31:6] == '0) && (wr.data[5:0] != '0) && (wr.data[5:0] <= 6'(MAX_ITER));
    if (wr.index[2:0] > 3'd4) return 1'b0;
    for (int k = 0; k < 8; k++) begin
      if ((wr.data[4*k+:THETA_W] > 3'd5) || wr.data[4*k+3]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_fp_profile_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_FP_PROFILE) |->
      fp_profile_legal(
      regs_all_tbl_wr
  ));

  // ===========================================================================
  // Neighbor stages
  // ===========================================================================

  localparam logic [AXIL_ADDR_W-3:0] RETRY_WORD_BASE = 14'h0600;
  localparam logic [AXIL_ADDR_W-3:0] NEIGHBOR_WORD_BASE = 14'h0680;
  localparam int RETRY_ENTRIES = NUM_PAGE_TYPES * MAX_STAGES;
  localparam int NEIGHBOR_ENTRIES = NUM_PAGE_TYPES * NUM_PAGE_TYPES;

  logic       retry_write;
  logic       neighbor_write;
  lsh_stage_t write_stage;
  logic       retry_refused;

  assign retry_write = wr_go && (wr_word >= RETRY_WORD_BASE)
      && (wr_word < RETRY_WORD_BASE + 14'(RETRY_ENTRIES));
  assign neighbor_write = wr_go && (wr_word >= NEIGHBOR_WORD_BASE)
      && (wr_word < NEIGHBOR_WORD_BASE + 14'(NEIGHBOR_ENTRIES));
  assign write_stage = lsh_stage_t'(wr_data[$bits(lsh_stage_t)-1:0]);
  assign retry_refused = retry_write && write_stage.neighbor && (write_stage.strobe_code > 2'd1);

  a_retry_neighbor_refused :
  assert property (@(posedge clk) disable iff (!rst_n) retry_refused |-> wr_error);

  // A refused write sends nothing on the table bus, so no bank sees it.
  a_retry_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) retry_refused |=> !regs_all_tbl_wr_valid);

  a_retry_broadcast_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_RETRY) |->
      !(regs_all_tbl_wr.data[16] && (regs_all_tbl_wr.data[9:8] > 2'd1)));

  // NEIGHBOR entries keep their window layout on the bus
  a_neighbor_broadcast_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_NEIGHBOR) |->
      ((regs_all_tbl_wr.data & ~32'h01FF_1FFF) == '0)
      && (int'(regs_all_tbl_wr.index) < NEIGHBOR_ENTRIES));

  c_retry_refused_code2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    retry_refused && (write_stage.strobe_code == 2'd2));

  c_retry_refused_code3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    retry_refused && (write_stage.strobe_code == 2'd3));

  c_retry_neighbor_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
    retry_write && write_stage.neighbor && !wr_error);

  c_neighbor_write :
  cover property (@(posedge clk) disable iff (!rst_n) neighbor_write && !wr_error);

  // ===========================================================================
  // Rebuild
  // ===========================================================================

  localparam int STRIPE_WINDOW_ENTRIES = NUM_STRIPE_MAPS * STRIPE_ENTRIES;
  localparam int STRIPE_ENTRY_BITS = $bits(lsh_stripe_entry_t);

  a_stripe_broadcast_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_STRIPE) |->
      ((regs_all_tbl_wr.data >> STRIPE_ENTRY_BITS) == '0)
      && (int'(regs_all_tbl_wr.index) < STRIPE_WINDOW_ENTRIES));

  // REBUILD_WDOG has no off value
  a_rebuild_watchdog_set :
  assert property (@(posedge clk) disable iff (!rst_n) regs_retry_rebuild_watchdog != '0);

  // Every queue gains credit at a top-up
  a_quantum_set :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_quantum != '0);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_weight
    a_weight_set :
    assert property (@(posedge clk) disable iff (!rst_n) regs_sched_qcfg[q].weight != '0);
  end

  c_stripe_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_STRIPE));

  // ===========================================================================
  // Bank flips and recovery
  // ===========================================================================

  // Every bank flip sends one commit pulse, in the cycle the new bank shows.
  a_commit_with_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_retry_commit == (regs_all_active_bank != $past(
      regs_all_active_bank
  )));

  a_fsm_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) regs_fsm_illegal |=> !regs_fsm_illegal);

  a_disabled_not_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_disabled |-> !$past(
      regs_all_enable
  ));

  a_abort_disables :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_sched_abort_set != '0) |-> ((regs_sched_abort_set & regs_sched_queue_enable) == '0));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(irq_status_q & irq_enable_q)
  ));

endmodule

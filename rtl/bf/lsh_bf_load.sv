// =============================================================================
// lsh_bf_load.sv : hard-decision load through the third buffer lane
// =============================================================================

module lsh_bf_load
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              ctrl_load_start,
    input  logic              ctrl_load_bank,
    input  logic [SLOT_W-1:0] ctrl_load_slot,
    input  logic              ctrl_load_abort,
    output logic              load_ctrl_idle,
    output logic              load_ctrl_active,
    output logic              load_ctrl_bank,
    output logic              load_ctrl_done_valid,
    output logic              load_ctrl_done_parity,
    output logic              load_ctrl_done_aborted,
    output logic              load_ctrl_illegal,

    output logic              bf_cwbuf_req_valid,
    input  logic              cwbuf_bf_req_ready,
    output lsh_buf_req_t      bf_cwbuf_req,
    input  logic              cwbuf_bf_rsp_valid,
    input  lsh_buf_hard_rsp_t cwbuf_bf_rsp,

    output logic             load_bank_wr_valid,
    output logic [COL_W-1:0] load_bank_wr_column,
    output logic [    Z-1:0] load_bank_wr_data
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [LOAD_STATES-1:0] state_q;
  logic [LOAD_STATES-1:0] state_d;
  logic                   illegal;
  logic                   active_q;
  logic                   bank_q;
  logic [     SLOT_W-1:0] slot_q;
  logic [  ROW_CNT_W-1:0] issue_row_q;
  logic [  ROW_CNT_W-1:0] rsp_row_q;
  logic [  ROW_CNT_W-1:0] outstanding_q;
  logic                   offer_q;
  logic [      ROW_W-1:0] offer_row_q;
  logic                   parity_q;
  logic                   abort_q;
  logic                   start;
  logic                   restart;
  logic                   req_fire;
  logic                   offer_next;
  logic                   rsp_take;
  logic                   issued_all;
  logic                   returned_all;
  logic                   drained;

  lsh_fsm_check #(
      .WIDTH(LOAD_STATES)
  ) u_state_check (
      .state  (state_q),
      .illegal(illegal)
  );

  assign start = ctrl_load_start && state_q[LOAD_IDLE] && !illegal;
  assign req_fire = offer_q && cwbuf_bf_req_ready;
  assign issued_all = (issue_row_q == ROW_CNT_W'(BASE_COLS));
  assign returned_all = (rsp_row_q == ROW_CNT_W'(BASE_COLS));
  assign offer_next = state_q[LOAD_ISSUE] && !illegal && !abort_q && !ctrl_load_abort
      && !issued_all;
  assign rsp_take = cwbuf_bf_rsp_valid && (state_q[LOAD_ISSUE] || state_q[LOAD_WAIT]) && !illegal
      && !abort_q;
  // Every request in flight must come back before a restart, because the lane
  // answers in order and without a tag.
  assign drained = !offer_q && (outstanding_q == '0);
  assign restart = state_q[LOAD_DRAIN] && !illegal && drained && !abort_q && !ctrl_load_abort;

  always_comb begin
    state_d = state_q;
    if (illegal) begin
      state_d = '0;
      state_d[active_q?LOAD_DRAIN : LOAD_IDLE] = 1'b1;
    end else if (start) begin
      state_d = '0;
      state_d[LOAD_ISSUE] = 1'b1;
    end else if ((state_q[LOAD_ISSUE] || state_q[LOAD_WAIT]) && (abort_q || ctrl_load_abort)) begin
      state_d = '0;
      state_d[LOAD_DRAIN] = 1'b1;
    end else if (state_q[LOAD_ISSUE] && issued_all) begin
      state_d = '0;
      state_d[LOAD_WAIT] = 1'b1;
    end else if (state_q[LOAD_WAIT] && returned_all) begin
      state_d = '0;
      state_d[LOAD_IDLE] = 1'b1;
    end else if (state_q[LOAD_DRAIN] && drained) begin
      state_d = '0;
      state_d[(abort_q||ctrl_load_abort)?LOAD_IDLE : LOAD_ISSUE] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= '0;
      state_q[LOAD_IDLE] <= 1'b1;
      active_q           <= 1'b0;
      bank_q             <= 1'b0;
      slot_q             <= '0;
      issue_row_q        <= '0;
      rsp_row_q          <= '0;
      outstanding_q      <= '0;
      offer_q            <= 1'b0;
      offer_row_q        <= '0;
      parity_q           <= 1'b0;
      abort_q            <= 1'b0;
    end else begin
      state_q       <= state_d;
      outstanding_q <= outstanding_q + ROW_CNT_W'(req_fire) - ROW_CNT_W'(cwbuf_bf_rsp_valid);

      if (start) begin
        active_q <= 1'b1;
        bank_q   <= ctrl_load_bank;
        slot_q   <= ctrl_load_slot;
        abort_q  <= 1'b0;
      end else if (state_d[LOAD_IDLE] && !state_q[LOAD_IDLE]) begin
        active_q <= 1'b0;
        abort_q  <= 1'b0;
      end else if (ctrl_load_abort && active_q) begin
        abort_q <= 1'b1;
      end

      // request offer, held until taken
      if (!offer_q || req_fire) begin
        offer_q <= offer_next;
        if (offer_next) begin
          offer_row_q <= ROW_W'(issue_row_q);
        end
      end

      if (start || restart) begin
        issue_row_q <= '0;
        rsp_row_q   <= '0;
        parity_q    <= 1'b0;
      end else begin
        if ((!offer_q || req_fire) && offer_next) begin
          issue_row_q <= issue_row_q + 1'b1;
        end
        if (rsp_take) begin
          rsp_row_q <= rsp_row_q + 1'b1;
          parity_q  <= parity_q || cwbuf_bf_rsp.parity_error;
        end
      end
    end
  end

  // ===========================================================================
  // Hard decisions
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_bank_wr_valid <= 1'b0;
    end else begin
      load_bank_wr_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      load_bank_wr_column <= COL_W'(rsp_row_q);
      load_bank_wr_data   <= cwbuf_bf_rsp.hard;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ctrl_done_valid   <= 1'b0;
      load_ctrl_done_parity  <= 1'b0;
      load_ctrl_done_aborted <= 1'b0;
    end else begin
      load_ctrl_done_valid   <= !illegal && state_d[LOAD_IDLE] && !state_q[LOAD_IDLE] && active_q;
      load_ctrl_done_parity  <= parity_q;
      load_ctrl_done_aborted <= abort_q || ctrl_load_abort;
    end
  end

  assign bf_cwbuf_req_valid = offer_q;
  assign bf_cwbuf_req.slot = slot_q;
  assign bf_cwbuf_req.row = offer_row_q;
  assign bf_cwbuf_req.write = 1'b0;
  assign bf_cwbuf_req.data = '0;

  assign load_ctrl_idle = state_q[LOAD_IDLE] && !illegal && !load_ctrl_done_valid;
  assign load_ctrl_active = active_q;
  assign load_ctrl_bank = bank_q;
  assign load_ctrl_illegal = illegal;

endmodule

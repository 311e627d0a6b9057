// =============================================================================
// lsh_llrmap.sv : codeword load, LLR mapping and bin histogram
// =============================================================================

module lsh_llrmap
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    input  logic                               ctrl_llrmap_start,
    input  logic                               ctrl_llrmap_bank,
    input  logic [     SLOT_W-1:0]             ctrl_llrmap_slot,
    input  logic                               ctrl_llrmap_table_bank,
    input  logic [LLR_TABLE_W-1:0]             ctrl_llrmap_table,
    input  logic                               ctrl_llrmap_abort,
    output logic                               llrmap_ctrl_idle,
    output logic                               llrmap_ctrl_done_valid,
    output logic                               llrmap_ctrl_done_parity,
    output logic [   NUM_BINS-1:0][HIST_W-1:0] llrmap_ctrl_done_histogram,
    output logic                               llrmap_ctrl_drained_valid,
    output logic                               llrmap_ctrl_drained_fault,

    output logic                              llrmap_tables_bank,
    output logic [LLR_TABLE_W-1:0]            llrmap_tables_table,
    input  logic [   NUM_BINS-1:0][LLR_W-1:0] tables_llrmap_llr,

    output logic         engine_cwbuf_req_valid,
    input  logic         cwbuf_engine_req_ready,
    output lsh_buf_req_t engine_cwbuf_req,
    input  logic         cwbuf_engine_rsp_valid,
    input  lsh_buf_rsp_t cwbuf_engine_rsp,

    output logic                        llrmap_dp_wr_valid,
    output logic                        llrmap_dp_wr_bank,
    output logic [ROW_W-1:0]            llrmap_dp_wr_row,
    output logic [LANES-1:0][APP_W-1:0] llrmap_dp_wr_data,
    output logic                        llrmap_dp_rot_clear_valid,
    output logic                        llrmap_dp_rot_clear_bank
);

  localparam int RowCountW = $clog2(LOAD_ROWS + 1);
  localparam int TailCycles = 4;
  localparam int TailCountW = $clog2(TailCycles);
  localparam int BinCountW = $clog2(LANES + 1);

  // ===========================================================================
  // Load FSM
  // ===========================================================================

  load_state_e                             state_q;
  load_state_e                             state_next;
  logic                                    illegal;
  logic                                    fault_q;
  logic                                    bank_q;
  logic        [    SLOT_W-1:0]            slot_q;
  logic        [  NUM_BINS-1:0][LLR_W-1:0] llr_q;
  logic        [ RowCountW-1:0]            req_row_q;
  logic        [ RowCountW-1:0]            rsp_row_q;
  logic        [ RowCountW-1:0]            outstanding_q;
  logic                                    req_offer_q;
  logic        [TailCountW-1:0]            tail_count_q;
  logic                                    parity_q;
  logic                                    req_fire;
  logic                                    rsp_take;

  lsh_fsm_check #(
      .WIDTH($bits(load_state_e))
  ) u_state_check (
      .state  (state_q),
      .illegal(illegal)
  );

  always_comb begin
    state_next = state_q;
    if (illegal) begin
      state_next = LOAD_DRAIN;
    end else if (ctrl_llrmap_abort) begin
      state_next = LOAD_DRAIN;
    end else begin
      unique case (state_q)
        LOAD_IDLE: begin
          if (ctrl_llrmap_start) begin
            state_next = LOAD_READ;
          end
        end
        LOAD_READ: begin
          if (rsp_take && (rsp_row_q == RowCountW'(LOAD_ROWS - 1))) begin
            state_next = LOAD_TAIL;
          end
        end
        LOAD_TAIL: begin
          if (tail_count_q == '0) begin
            state_next = LOAD_IDLE;
          end
        end
        LOAD_DRAIN: begin
          if ((outstanding_q == '0) && !req_offer_q) begin
            state_next = LOAD_IDLE;
          end
        end
        default: state_next = LOAD_DRAIN;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOAD_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // ===========================================================================
  // Row requests
  // ===========================================================================

  always_comb begin
    engine_cwbuf_req_valid = req_offer_q;
    engine_cwbuf_req.slot = slot_q;
    engine_cwbuf_req.row = ROW_W'(req_row_q);
    engine_cwbuf_req.write = 1'b0;
    engine_cwbuf_req.data = '0;
    req_fire = engine_cwbuf_req_valid && cwbuf_engine_req_ready;
    rsp_take = cwbuf_engine_rsp_valid && (state_q == LOAD_READ);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_row_q     <= '0;
      rsp_row_q     <= '0;
      outstanding_q <= '0;
      req_offer_q   <= 1'b0;
      tail_count_q  <= '0;
      parity_q      <= 1'b0;
      fault_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + RowCountW'(req_fire) - RowCountW'(cwbuf_engine_rsp_valid);
      // An offered row stays offered until taken, also through an abort.
      if (req_fire || !req_offer_q) begin
        req_offer_q <= (state_q == LOAD_READ) && !ctrl_llrmap_abort && !illegal
            && ((req_row_q + RowCountW'(req_fire)) < RowCountW'(LOAD_ROWS));
      end
      if (state_q == LOAD_IDLE && ctrl_llrmap_start && !ctrl_llrmap_abort && !illegal) begin
        req_row_q <= '0;
        rsp_row_q <= '0;
        parity_q  <= 1'b0;
        fault_q   <= 1'b0;
      end else begin
        if (req_fire) begin
          req_row_q <= req_row_q + RowCountW'(1);
        end
        if (rsp_take) begin
          rsp_row_q <= rsp_row_q + RowCountW'(1);
          parity_q  <= parity_q || cwbuf_engine_rsp.parity_error;
        end
      end
      if (illegal) begin
        fault_q <= 1'b1;
      end else if (state_next == LOAD_IDLE) begin
        fault_q <= 1'b0;
      end
      if (state_next == LOAD_TAIL && state_q != LOAD_TAIL) begin
        tail_count_q <= TailCountW'(TailCycles - 1);
      end else if (tail_count_q != '0) begin
        tail_count_q <= tail_count_q - TailCountW'(1);
      end
    end
  end

  assign llrmap_tables_bank  = ctrl_llrmap_table_bank;
  assign llrmap_tables_table = ctrl_llrmap_table;

  always_ff @(posedge clk) begin
    if (state_q == LOAD_IDLE && ctrl_llrmap_start) begin
      bank_q <= ctrl_llrmap_bank;
      slot_q <= ctrl_llrmap_slot;
      llr_q  <= tables_llrmap_llr;
    end
  end

  assign llrmap_dp_rot_clear_valid = (state_q == LOAD_IDLE) && ctrl_llrmap_start
      && !ctrl_llrmap_abort && !illegal;
  assign llrmap_dp_rot_clear_bank = ctrl_llrmap_bank;

  // ===========================================================================
  // Mapping and APP write
  // ===========================================================================

  logic                        map_valid_q;
  logic [ROW_W-1:0]            map_row_q;
  logic [LANES-1:0][APP_W-1:0] map_data_q;
  logic [LANES-1:0][APP_W-1:0] mapped;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [BIN_W-1:0] bin;
      logic [LLR_W-1:0] llr;
      bin          = cwbuf_engine_rsp.data[lane*BIN_W+:BIN_W];
      llr          = llr_q[bin];
      mapped[lane] = {{(APP_W - LLR_W) {llr[LLR_W-1]}}, llr};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
    end else begin
      map_valid_q <= rsp_take && !ctrl_llrmap_abort && !illegal;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      map_row_q  <= ROW_W'(rsp_row_q);
      map_data_q <= mapped;
    end
  end

  assign llrmap_dp_wr_valid = map_valid_q && ((state_q == LOAD_READ) || (state_q == LOAD_TAIL));
  assign llrmap_dp_wr_bank  = bank_q;
  assign llrmap_dp_wr_row   = map_row_q;
  assign llrmap_dp_wr_data  = map_data_q;

  // ===========================================================================
  // Bin histogram
  // ===========================================================================

  logic [NUM_BINS-1:0][BinCountW-1:0] bin_count;
  logic [NUM_BINS-1:0][   HIST_W-1:0] histogram_q;
  logic                               count_valid_q;

  for (genvar bin = 0; bin < NUM_BINS; bin++) begin : g_bin
    logic [LANES-1:0] hit;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        hit[lane] = (cwbuf_engine_rsp.data[lane*BIN_W+:BIN_W] == BIN_W'(bin));
      end
    end

    lsh_dec_popcount #(
        .WIDTH(LANES)
    ) u_bin_count (
        .clk          (clk),
        .rst_n        (rst_n),
        .stage1_enable(rsp_take),
        .bits_in      (hit),
        .stage2_enable(map_valid_q),
        .count_out    (bin_count[bin])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= map_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LOAD_IDLE && ctrl_llrmap_start) begin
      histogram_q <= '0;
    end else if (count_valid_q) begin
      for (int bin = 0; bin < NUM_BINS; bin++) begin
        histogram_q[bin] <= histogram_q[bin] + HIST_W'(bin_count[bin]);
      end
    end
  end

  // ===========================================================================
  // Reports
  // ===========================================================================

  assign llrmap_ctrl_idle = (state_q == LOAD_IDLE);
  assign llrmap_ctrl_done_valid = (state_q == LOAD_TAIL) && (state_next == LOAD_IDLE);
  assign llrmap_ctrl_done_parity = parity_q;
  assign llrmap_ctrl_done_histogram = histogram_q;
  assign llrmap_ctrl_drained_valid = (state_q == LOAD_DRAIN) && (state_next == LOAD_IDLE);
  assign llrmap_ctrl_drained_fault = fault_q;

endmodule

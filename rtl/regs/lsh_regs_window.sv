// =============================================================================
// lsh_regs_window.sv : table window decode and table write bus
// =============================================================================

module lsh_regs_window
  import lsh_pkg::*;
#(
    localparam int WORD_W = AXIL_ADDR_W - 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [     WORD_W-1:0] write_word,
    input  logic        [AXIL_DATA_W-1:0] write_data,
    input  logic                          write_full_strb,
    input  logic                          write_commit,
    input  logic                          active_bank,
    input  logic                          inactive_bank_busy,
    input  logic                          disabled,
    output logic                          write_hit,
    output logic                          write_error,
    input  logic        [     WORD_W-1:0] read_word,
    output logic                          read_hit,
    output logic                          regs_all_tbl_wr_valid,
    output lsh_tbl_wr_t                   regs_all_tbl_wr,
    output logic                          window_fsm_illegal
);

  // ===========================================================================
  // Window map
  // ===========================================================================

  localparam int PROFILE_CAP_MAX = MAX_ITER;
  localparam int PROFILE_WINDOW_LSB = 8;
  localparam int PROFILE_MARGIN_LSB = 16;
  localparam int RETRY_LEN_MAX = MAX_STAGES;
  localparam int NORM_MAX = 16;
  localparam int FP_THETA_MAX = 5;
  localparam int FP_THETA_FIELDS = 8;
  localparam int FP_THETA_STRIDE = 4;
  localparam int FP_PROFILE_MAPPED = 5;
  localparam int TBL_INDEX_W = 10;
  localparam int NEIGHBOR_OFFSET_LSB = 16;
  localparam int NEIGHBOR_NBIT = 24;
  localparam logic [1:0] NEIGHBOR_STROBE_CODE_MAX = 2'd1;

  typedef enum logic [10:0] {
    WINDOW_NONE       = 11'b000_0000_0000,
    WINDOW_LLR        = 11'b000_0000_0001,
    WINDOW_PROFILE    = 11'b000_0000_0010,
    WINDOW_RETRY      = 11'b000_0000_0100,
    WINDOW_RETRY_LEN  = 11'b000_0000_1000,
    WINDOW_SCHED      = 11'b000_0001_0000,
    WINDOW_CODE_PAIR  = 11'b000_0010_0000,
    WINDOW_CODE_LAYER = 11'b000_0100_0000,
    WINDOW_FP_PROFILE = 11'b000_1000_0000,
    WINDOW_NEIGHBOR   = 11'b001_0000_0000,
    WINDOW_STRIPE     = 11'b010_0000_0000
  } window_e;

  // Byte bases: LLR 0x1000, PROFILE 0x1400, FP_PROFILE 0x1500, RETRY 0x1800,
  // RETRY_LEN 0x1900, NEIGHBOR 0x1A00, STRIPE 0x1B00, SCHED 0x2000,
  // CODE_PAIR 0x4000, CODE_LAYER 0x4800.
  function automatic window_e decode_window(input logic [WORD_W-1:0] word);
    window_e window;
    window = WINDOW_NONE;
    if (word[WORD_W-1:7] == 7'h08) begin
      window = WINDOW_LLR;
    end else if (word[WORD_W-1:5] == 9'h028) begin
      window = WINDOW_PROFILE;
    end else if ((word[WORD_W-1:6] == 8'h15) && (word[2:0] < 3'(FP_PROFILE_MAPPED))) begin
      window = WINDOW_FP_PROFILE;
    end else if (word[WORD_W-1:6] == 8'h18) begin
      window = WINDOW_RETRY;
    end else if (word[WORD_W-1:2] == 12'h190) begin
      window = WINDOW_RETRY_LEN;
    end else if (word[WORD_W-1:4] == 10'h068) begin
      window = WINDOW_NEIGHBOR;
    end else if (word[WORD_W-1:6] == 8'h1B) begin
      window = WINDOW_STRIPE;
    end else if (word[WORD_W-1:10] == 4'h2) begin
      window = WINDOW_SCHED;
    end else if ((word[WORD_W-1:9] == 5'h08) && (word[8:0] < 9'(MAX_PAIRS))) begin
      window = WINDOW_CODE_PAIR;
    end else if (word[WORD_W-1:4] == 10'h120) begin
      window = WINDOW_CODE_LAYER;
    end
    return window;
  endfunction

  // ===========================================================================
  // Write mapping and field checks
  // ===========================================================================

  window_e                          write_window;
  lsh_table_e                       tbl_id;
  logic                             tbl_banked;
  logic           [TBL_INDEX_W-1:0] tbl_index;
  logic           [AXIL_DATA_W-1:0] tbl_data;
  logic                             range_error;

  // Only the column fields are range checked.
  /* verilator lint_off UNUSEDSIGNAL */
  lsh_code_pair_t                   code_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  lsh_stage_t                       stage;
  assign code_pair = lsh_code_pair_t'(write_data[$bits(lsh_code_pair_t)-1:0]);
  assign stage = lsh_stage_t'(write_data[$bits(lsh_stage_t)-1:0]);

  assign write_window = decode_window(write_word);
  assign write_hit = (write_window != WINDOW_NONE);
  assign read_hit = (decode_window(read_word) != WINDOW_NONE);

  always_comb begin
    tbl_id      = TBL_CODE_PAIR;
    tbl_banked  = 1'b0;
    tbl_index   = '0;
    tbl_data    = '0;
    range_error = 1'b0;
    unique case (write_window)
      WINDOW_LLR: begin
        tbl_id     = TBL_LLR;
        tbl_banked = 1'b1;
        tbl_index  = TBL_INDEX_W'(write_word[6:0]);
        tbl_data   = AXIL_DATA_W'(write_data[LLR_W-1:0]);
      end
      WINDOW_PROFILE: begin
        tbl_id     = TBL_PROFILE;
        tbl_banked = 1'b1;
        tbl_index  = TBL_INDEX_W'(write_word[4:0]);
        // Only the cap of word 0 is range checked.
        if (write_word[1:0] == 2'd0) begin
          tbl_data[ITER_W-1:0] = write_data[ITER_W-1:0];
          tbl_data[PROFILE_WINDOW_LSB+:STALL_WINDOW_W] =
              write_data[PROFILE_WINDOW_LSB+:STALL_WINDOW_W];
          tbl_data[PROFILE_MARGIN_LSB+:STALL_MARGIN_W] =
              write_data[PROFILE_MARGIN_LSB+:STALL_MARGIN_W];
          range_error = (write_data[ITER_W-1:0] == '0) ||
              (write_data[ITER_W-1:0] > ITER_W'(PROFILE_CAP_MAX));
        end else begin
          tbl_data = AXIL_DATA_W'(write_data[UNSAT_W-1:0]);
        end
      end
      WINDOW_FP_PROFILE: begin
        tbl_id     = TBL_FP_PROFILE;
        tbl_banked = 1'b1;
        tbl_index  = TBL_INDEX_W'(write_word[5:0]);
        if (write_word[2:0] == 3'd0) begin
          tbl_data[ITER_W-1:0] = write_data[ITER_W-1:0];
          range_error = (write_data[ITER_W-1:0] == '0) ||
              (write_data[ITER_W-1:0] > ITER_W'(MAX_ITER));
        end else begin
          // Bit 3 of each threshold nibble is dropped
          for (int k = 0; k < FP_THETA_FIELDS; k++) begin
            tbl_data[FP_THETA_STRIDE*k+:THETA_W] = write_data[FP_THETA_STRIDE*k+:THETA_W];
            if (write_data[FP_THETA_STRIDE*k+:THETA_W] > THETA_W'(FP_THETA_MAX)) begin
              range_error = 1'b1;
            end
          end
        end
      end
      WINDOW_RETRY: begin
        tbl_id      = TBL_RETRY;
        tbl_banked  = 1'b1;
        tbl_index   = TBL_INDEX_W'(write_word[5:0]);
        tbl_data    = AXIL_DATA_W'(stage);
        // A neighbor stage has at most three victim reads
        range_error = stage.neighbor && (stage.strobe_code > NEIGHBOR_STROBE_CODE_MAX);
      end
      WINDOW_RETRY_LEN: begin
        tbl_id = TBL_RETRY_LEN;
        tbl_banked = 1'b1;
        tbl_index = TBL_INDEX_W'(write_word[1:0]);
        tbl_data = AXIL_DATA_W'(write_data[STAGE_CNT_W-1:0]);
        range_error = (write_data[STAGE_CNT_W-1:0] == '0) ||
            (write_data[STAGE_CNT_W-1:0] > STAGE_CNT_W'(RETRY_LEN_MAX));
      end
      WINDOW_NEIGHBOR: begin
        tbl_id = TBL_NEIGHBOR;
        tbl_banked = 1'b1;
        tbl_index = TBL_INDEX_W'(write_word[3:0]);
        tbl_data[PAGE_DELTA_W-1:0] = write_data[PAGE_DELTA_W-1:0];
        tbl_data[NEIGHBOR_OFFSET_LSB+:READ_OFFSET_W] =
            write_data[NEIGHBOR_OFFSET_LSB+:READ_OFFSET_W];
        tbl_data[NEIGHBOR_NBIT] = write_data[NEIGHBOR_NBIT];
      end
      WINDOW_STRIPE: begin
        tbl_id     = TBL_STRIPE;
        tbl_banked = 1'b1;
        tbl_index  = TBL_INDEX_W'(write_word[STRIPE_MAP_W+STRIPE_ENTRY_W-1:0]);
        tbl_data   = AXIL_DATA_W'(write_data[$bits(lsh_stripe_entry_t)-1:0]);
      end
      WINDOW_SCHED: begin
        tbl_id = TBL_SCHED;
        tbl_banked = 1'b1;
        tbl_index = write_word[TBL_INDEX_W-1:0];
        tbl_data = AXIL_DATA_W'(write_data[$bits(lsh_sched_entry_t)-1:0]);
        range_error = (write_data[OFFSET_W+:NORM_W] == '0) ||
            (write_data[OFFSET_W+:NORM_W] > NORM_W'(NORM_MAX));
      end
      WINDOW_CODE_PAIR: begin
        tbl_id = TBL_CODE_PAIR;
        tbl_index = TBL_INDEX_W'(write_word[8:0]);
        tbl_data = AXIL_DATA_W'(write_data[$bits(lsh_code_pair_t)-1:0]);
        range_error = (code_pair.a_valid && (code_pair.a_col >= SET_COL_W'(SET_COLS))) ||
            (code_pair.b_valid && (code_pair.b_col >= SET_COL_W'(SET_COLS)));
      end
      WINDOW_CODE_LAYER: begin
        tbl_id = TBL_CODE_LAYER;
        tbl_index = TBL_INDEX_W'(write_word[LAYER_W-1:0]);
        tbl_data = AXIL_DATA_W'(write_data[LAYER_PAIR_W-1:0]);
        range_error = (write_data[LAYER_PAIR_W-1:0] == '0) ||
            (write_data[LAYER_PAIR_W-1:0] > LAYER_PAIR_W'(MAX_LAYER_PAIRS));
      end
      default: ;
    endcase
  end

  // Banked windows write the inactive bank and wait for it to be free. The
  // code table has one bank and is written only while the block is disabled.
  assign write_error = !write_full_strb || range_error || (tbl_banked && inactive_bank_busy) ||
      (!tbl_banked && !disabled);

  // ===========================================================================
  // Table write bus
  // ===========================================================================

  typedef enum logic [1:0] {
    ACCESS_IDLE = 2'b01,
    ACCESS_SEND = 2'b10
  } access_state_e;

  access_state_e access_state_q;
  logic          access_illegal;
  logic          send_pending_q;
  lsh_tbl_wr_t   tbl_wr_q;
  logic          tbl_load;

  lsh_fsm_check #(
      .WIDTH($bits(access_state_e))
  ) u_access_check (
      .state  (access_state_q),
      .illegal(access_illegal)
  );

  assign tbl_load = write_commit && write_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
    end else begin
      unique case (access_state_q)
        ACCESS_IDLE: if (tbl_load) access_state_q <= ACCESS_SEND;
        ACCESS_SEND: if (!tbl_load) access_state_q <= ACCESS_IDLE;
        default:     access_state_q <= tbl_load ? ACCESS_SEND : ACCESS_IDLE;
      endcase
    end
  end

  // Checkpoint of a write due on the bus this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_pending_q <= 1'b0;
    end else begin
      send_pending_q <= tbl_load;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_load) begin
      tbl_wr_q.table_id <= tbl_id;
      tbl_wr_q.bank     <= tbl_banked ? !active_bank : 1'b0;
      tbl_wr_q.index    <= tbl_index;
      tbl_wr_q.data     <= tbl_data;
    end
  end

  // In an illegal state the checkpoint sends the write, so a table write is
  // neither lost nor repeated.
  assign regs_all_tbl_wr_valid = access_illegal ? send_pending_q : (access_state_q == ACCESS_SEND);
  assign regs_all_tbl_wr = tbl_wr_q;
  assign window_fsm_illegal = access_illegal;

endmodule

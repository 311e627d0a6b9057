// =============================================================================
// lsh_bf_walk.sv : code table copy and column view walk
// =============================================================================

module lsh_bf_walk
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        regs_all_tbl_wr_valid,
    // The code table has one bank.
    /* verilator lint_off UNUSEDSIGNAL */
    input lsh_tbl_wr_t regs_all_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        regs_all_enable,

    output logic bf_regs_fp_unusable,
    output logic walk_ctrl_ready,
    output logic walk_ctrl_start,
    output logic walk_ctrl_illegal,

    input  logic         [COL_W-1:0] decode_walk_column,
    output lsh_bf_view_t             walk_decode_view
);

  // ===========================================================================
  // Code table copy
  // ===========================================================================

  logic                              write_pair;
  logic                              write_layer;
  logic           [LAYER_PAIR_W-1:0] layer_pairs_q[BASE_ROWS];
  logic                              pair_ren;
  logic           [      PAIR_W-1:0] pair_raddr;
  lsh_code_pair_t                    pair_rdata;

  assign write_pair = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_CODE_PAIR)
      && (int'(regs_all_tbl_wr.index) < MAX_PAIRS);
  assign write_layer = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_CODE_LAYER)
      && (int'(regs_all_tbl_wr.index) < BASE_ROWS);

  always_ff @(posedge clk) begin
    if (write_layer) begin
      layer_pairs_q[regs_all_tbl_wr.index[LAYER_W-1:0]] <= regs_all_tbl_wr.data[LAYER_PAIR_W-1:0];
    end
  end

  lsh_ram_1r1w #(
      .DEPTH(MAX_PAIRS),
      .WIDTH($bits(lsh_code_pair_t))
  ) u_pairs (
      .clk  (clk),
      .ren  (pair_ren),
      .raddr(pair_raddr),
      .rdata(pair_rdata),
      .wen  (write_pair),
      .waddr(regs_all_tbl_wr.index[PAIR_W-1:0]),
      .wdata(regs_all_tbl_wr.data)
  );

  // ===========================================================================
  // Walk trigger
  // ===========================================================================

  logic [WALK_STATES-1:0] state_q;
  logic [WALK_STATES-1:0] state_d;
  logic                   illegal;
  logic                   enable_q;
  logic                   dirty_q;
  logic                   walked_q;
  logic                   active_q;
  logic                   unusable_q;
  logic                   walk_start;
  logic                   walk_finish;

  lsh_fsm_check #(
      .WIDTH(WALK_STATES)
  ) u_state_check (
      .state  (state_q),
      .illegal(illegal)
  );

  assign walk_start = regs_all_enable && !enable_q && dirty_q && state_q[WALK_IDLE] && !illegal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      dirty_q  <= 1'b0;
    end else begin
      enable_q <= regs_all_enable;
      if (write_pair || write_layer) begin
        dirty_q <= 1'b1;
      end else if (walk_start) begin
        dirty_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic [     LAYER_W-1:0] layer_q;
  logic [LAYER_PAIR_W-1:0] remaining_q;
  logic [      PAIR_W-1:0] pair_q;
  logic                    read_valid_q;
  logic [     LAYER_W-1:0] read_layer_q;
  logic                    bad_q;
  logic                    pairs_left;
  logic                    last_layer;
  logic                    processing;
  logic                    clear;

  assign pairs_left = (remaining_q != '0) && (int'(pair_q) < MAX_PAIRS);
  assign last_layer = (layer_q == LAYER_W'(BASE_ROWS - 1)) || (int'(pair_q) >= MAX_PAIRS);
  assign pair_ren = state_q[WALK_READ] && !illegal && pairs_left;
  assign pair_raddr = pair_q;
  assign walk_finish = state_q[WALK_FINISH] && !illegal && !read_valid_q;
  assign clear = state_q[WALK_CLEAR] && !illegal;
  assign processing = read_valid_q && !clear;

  always_comb begin
    state_d = state_q;
    if (illegal) begin
      state_d = '0;
      state_d[active_q?WALK_CLEAR : WALK_IDLE] = 1'b1;
    end else if (walk_start) begin
      state_d = '0;
      state_d[WALK_CLEAR] = 1'b1;
    end else if (clear) begin
      state_d = '0;
      state_d[WALK_READ] = 1'b1;
    end else if (state_q[WALK_READ] && !pairs_left && last_layer) begin
      state_d = '0;
      state_d[WALK_FINISH] = 1'b1;
    end else if (walk_finish) begin
      state_d = '0;
      state_d[WALK_IDLE] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= '0;
      state_q[WALK_IDLE] <= 1'b1;
      active_q           <= 1'b0;
      walked_q           <= 1'b0;
      unusable_q         <= 1'b0;
      layer_q            <= '0;
      remaining_q        <= '0;
      pair_q             <= '0;
      read_valid_q       <= 1'b0;
      read_layer_q       <= '0;
    end else begin
      state_q      <= state_d;
      read_valid_q <= pair_ren;
      read_layer_q <= layer_q;
      if (walk_start) begin
        active_q <= 1'b1;
      end else if (walk_finish) begin
        active_q   <= 1'b0;
        walked_q   <= 1'b1;
        unusable_q <= bad_q;
      end
      if (clear) begin
        layer_q     <= '0;
        remaining_q <= layer_pairs_q[0];
        pair_q      <= '0;
      end else if (pair_ren) begin
        remaining_q <= remaining_q - 1'b1;
        pair_q      <= pair_q + 1'b1;
      end else if (state_q[WALK_READ] && !last_layer) begin
        layer_q     <= layer_q + 1'b1;
        remaining_q <= layer_pairs_q[layer_q+1'b1];
      end
    end
  end

  // ===========================================================================
  // Column view
  // ===========================================================================

  logic                 circ_valid [FP_COL_WEIGHT][BASE_COLS];
  logic [  LAYER_W-1:0] circ_layer [FP_COL_WEIGHT][BASE_COLS];
  logic [  SHIFT_W-1:0] circ_shift [FP_COL_WEIGHT][BASE_COLS];
  logic [BASE_COLS-1:0] column_bad;

  // Set-A columns are even and set-B columns odd, so the two circulants of a
  // pair never land in one column.
  for (genvar c = 0; c < BASE_COLS; c++) begin : g_column

    logic                hit;
    logic [ SHIFT_W-1:0] shift;
    logic                same_layer;
    logic                room;
    logic [WEIGHT_W-1:0] count_q;
    logic                valid_q      [FP_COL_WEIGHT];
    logic [ LAYER_W-1:0] entry_layer_q[FP_COL_WEIGHT];
    logic [ SHIFT_W-1:0] entry_shift_q[FP_COL_WEIGHT];

    if ((c % 2) == 0) begin : g_set_a
      assign hit   = processing && pair_rdata.a_valid && (int'(pair_rdata.a_col) == c / 2);
      assign shift = pair_rdata.a_shift;
    end else begin : g_set_b
      assign hit   = processing && pair_rdata.b_valid && (int'(pair_rdata.b_col) == c / 2);
      assign shift = pair_rdata.b_shift;
    end

    always_comb begin
      same_layer = 1'b0;
      for (int k = 0; k < FP_COL_WEIGHT; k++) begin
        if (valid_q[k] && (entry_layer_q[k] == read_layer_q)) begin
          same_layer = 1'b1;
        end
      end
    end

    assign room = (int'(count_q) < FP_COL_WEIGHT);
    assign column_bad[c] = hit && (same_layer || !room);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        for (int k = 0; k < FP_COL_WEIGHT; k++) begin
          valid_q[k] <= 1'b0;
        end
      end else if (clear) begin
        count_q <= '0;
        for (int k = 0; k < FP_COL_WEIGHT; k++) begin
          valid_q[k] <= 1'b0;
        end
      end else if (hit && room) begin
        count_q <= count_q + 1'b1;
        valid_q[count_q[WEIGHT_W-2:0]] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (hit && room) begin
        entry_layer_q[count_q[WEIGHT_W-2:0]] <= read_layer_q;
        entry_shift_q[count_q[WEIGHT_W-2:0]] <= shift;
      end
    end

    for (genvar k = 0; k < FP_COL_WEIGHT; k++) begin : g_entry
      assign circ_valid[k][c] = valid_q[k];
      assign circ_layer[k][c] = entry_layer_q[k];
      assign circ_shift[k][c] = entry_shift_q[k];
    end

  end

  // A column index past the code matches no column and is left out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
    end else if (clear) begin
      bad_q <= 1'b0;
    end else if (column_bad != '0) begin
      bad_q <= 1'b1;
    end
  end

  // View read, one cycle after the column. A column past the code reads an
  // empty view, so the mux has no undefined inputs.
  always_ff @(posedge clk) begin
    for (int k = 0; k < FP_COL_WEIGHT; k++) begin
      walk_decode_view[k] <= '0;
      for (int c = 0; c < BASE_COLS; c++) begin
        if (decode_walk_column == COL_W'(c)) begin
          walk_decode_view[k].valid <= circ_valid[k][c];
          walk_decode_view[k].layer <= circ_layer[k][c];
          walk_decode_view[k].shift <= circ_shift[k][c];
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign bf_regs_fp_unusable = unusable_q;
  assign walk_ctrl_ready = walked_q && state_q[WALK_IDLE] && !illegal && !walk_start;
  assign walk_ctrl_start = walk_start;
  assign walk_ctrl_illegal = illegal;

endmodule

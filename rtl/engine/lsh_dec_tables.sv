// =============================================================================
// lsh_dec_tables.sv : engine copies of the code and decode tables
// =============================================================================

module lsh_dec_tables
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,

    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,

    input  logic                              fetch_tables_pair_ren,
    input  logic           [      PAIR_W-1:0] fetch_tables_pair_raddr,
    output lsh_code_pair_t                    tables_fetch_pair_rdata,
    output logic           [LAYER_PAIR_W-1:0] tables_fetch_layer_pairs[BASE_ROWS],

    input  logic                              llrmap_tables_bank,
    input  logic [LLR_TABLE_W-1:0]            llrmap_tables_table,
    output logic [   NUM_BINS-1:0][LLR_W-1:0] tables_llrmap_llr,

    input  logic                         ctrl_tables_profile_bank,
    input  logic         [PROFILE_W-1:0] ctrl_tables_profile,
    output lsh_profile_t                 tables_ctrl_profile,

    input  logic                                ctrl_tables_sched_ren,
    input  logic             [SCHED_ADDR_W-1:0] ctrl_tables_sched_raddr,
    output lsh_sched_entry_t                    tables_ctrl_sched_rdata
);

  // ===========================================================================
  // Write decode
  // ===========================================================================

  localparam int ProfileWords = 4;
  localparam int StallWindowLsb = 8;
  localparam int StallMarginLsb = 16;
  localparam int LlrEntries = NUM_LLR_TABLES * NUM_BINS;

  logic write_pair;
  logic write_layer;
  logic write_llr;
  logic write_sched;
  logic write_profile;

  always_comb begin
    write_pair = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_CODE_PAIR)
        && (int'(regs_all_tbl_wr.index) < MAX_PAIRS);
    write_layer = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_CODE_LAYER)
        && (int'(regs_all_tbl_wr.index) < BASE_ROWS);
    write_llr = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_LLR)
        && (int'(regs_all_tbl_wr.index) < LlrEntries);
    write_sched = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_SCHED);
    write_profile = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_PROFILE)
        && (int'(regs_all_tbl_wr.index) < NUM_PROFILES * ProfileWords);
  end

  // ===========================================================================
  // Code table
  // ===========================================================================

  lsh_ram_1r1w #(
      .DEPTH(MAX_PAIRS),
      .WIDTH(CODE_PAIR_W)
  ) u_code_ram (
      .clk  (clk),
      .ren  (fetch_tables_pair_ren),
      .raddr(fetch_tables_pair_raddr),
      .rdata(tables_fetch_pair_rdata),
      .wen  (write_pair),
      .waddr(regs_all_tbl_wr.index[PAIR_W-1:0]),
      .wdata(regs_all_tbl_wr.data[CODE_PAIR_W-1:0])
  );

  logic [LAYER_PAIR_W-1:0] layer_pairs_q[BASE_ROWS];

  always_ff @(posedge clk) begin
    for (int layer = 0; layer < BASE_ROWS; layer++) begin
      if (write_layer && (int'(regs_all_tbl_wr.index) == layer)) begin
        layer_pairs_q[layer] <= regs_all_tbl_wr.data[LAYER_PAIR_W-1:0];
      end
    end
  end

  assign tables_fetch_layer_pairs = layer_pairs_q;

  // ===========================================================================
  // LLR tables, both banks
  // ===========================================================================

  logic [LLR_W-1:0] llr_q[2][LlrEntries];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry = 0; entry < LlrEntries; entry++) begin
        if (write_llr && (int'(regs_all_tbl_wr.bank) == bank)
            && (int'(regs_all_tbl_wr.index) == entry)) begin
          llr_q[bank][entry] <= regs_all_tbl_wr.data[LLR_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int bin = 0; bin < NUM_BINS; bin++) begin
      tables_llrmap_llr[bin] = llr_q[llrmap_tables_bank][{llrmap_tables_table, BIN_W'(bin)}];
    end
  end

  // ===========================================================================
  // Profiles, both banks
  // ===========================================================================

  lsh_profile_t                      profile_q          [2][NUM_PROFILES];

  // word 0 holds the cap, the stall window and the stall margin
  logic         [        ITER_W-1:0] write_cap;
  logic         [STALL_WINDOW_W-1:0] write_stall_window;
  logic         [STALL_MARGIN_W-1:0] write_stall_margin;

  assign write_cap          = regs_all_tbl_wr.data[ITER_W-1:0];
  assign write_stall_window = regs_all_tbl_wr.data[StallWindowLsb+:STALL_WINDOW_W];
  assign write_stall_margin = regs_all_tbl_wr.data[StallMarginLsb+:STALL_MARGIN_W];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        if (write_profile && (int'(regs_all_tbl_wr.bank) == bank)
            && (int'(regs_all_tbl_wr.index[9:2]) == profile)) begin
          case (regs_all_tbl_wr.index[1:0])
            2'd0: begin
              profile_q[bank][profile].cap          <= write_cap;
              profile_q[bank][profile].stall_window <= write_stall_window;
              profile_q[bank][profile].stall_margin <= write_stall_margin;
            end
            2'd1:    profile_q[bank][profile].thresh1 <= regs_all_tbl_wr.data[UNSAT_W-1:0];
            2'd2:    profile_q[bank][profile].thresh2 <= regs_all_tbl_wr.data[UNSAT_W-1:0];
            default: profile_q[bank][profile].thresh3 <= regs_all_tbl_wr.data[UNSAT_W-1:0];
          endcase
        end
      end
    end
  end

  assign tables_ctrl_profile = profile_q[ctrl_tables_profile_bank][ctrl_tables_profile];

  // ===========================================================================
  // Schedule entries, both banks in one RAM
  // ===========================================================================

  lsh_ram_1r1w #(
      .DEPTH(SCHED_DEPTH),
      .WIDTH(SCHED_ENTRY_W)
  ) u_sched_ram (
      .clk  (clk),
      .ren  (ctrl_tables_sched_ren),
      .raddr(ctrl_tables_sched_raddr),
      .rdata(tables_ctrl_sched_rdata),
      .wen  (write_sched),
      .waddr({regs_all_tbl_wr.bank, regs_all_tbl_wr.index}),
      .wdata(regs_all_tbl_wr.data[SCHED_ENTRY_W-1:0])
  );

endmodule

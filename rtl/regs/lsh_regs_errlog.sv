// =============================================================================
// lsh_regs_errlog.sv : event log, error count and event causes
// =============================================================================

module lsh_regs_errlog
  import lsh_pkg::*;
#(
    parameter  int NUM_SOURCES = 8,
    localparam int ERR_COUNT_W = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [NUM_SOURCES-1:0] unit_regs_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Sources are in unit order, so the unit of an event is its source index.
    input  lsh_event_t                   unit_regs_event      [NUM_SOURCES],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         log_pop,
    output logic                         log_head_valid,
    output lsh_event_t                   log_head,
    output logic       [ERR_COUNT_W-1:0] log_err_count,
    output logic                         log_event_seen,
    output logic                         log_fatal_seen
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int LOG_CNT_W = LOG_PTR_W + 1;
  localparam int RANK_W = $clog2(NUM_SOURCES + 1);

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic       [NUM_SOURCES-1:0] event_valid_q1;
  logic       [     SLOT_W-1:0] event_slot_q1  [NUM_SOURCES];
  lsh_event_e                   event_code_q1  [NUM_SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q1 <= '0;
    end else begin
      event_valid_q1 <= unit_regs_event_valid;
    end
  end

  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_event_q1
    always_ff @(posedge clk) begin
      if (unit_regs_event_valid[i]) begin
        event_slot_q1[i] <= unit_regs_event[i].slot;
        event_code_q1[i] <= unit_regs_event[i].code;
      end
    end
  end

  // ===========================================================================
  // Rank of each event in this cycle
  // ===========================================================================

  logic       [  LOG_PTR_W-1:0] wr_ptr_q;
  logic       [  LOG_PTR_W-1:0] rd_ptr_q;
  logic       [  LOG_CNT_W-1:0] count_q;
  lsh_event_t                   entry_q      [  LOG_DEPTH];

  logic       [     RANK_W-1:0] event_rank   [NUM_SOURCES];
  logic       [     RANK_W-1:0] event_total;
  logic       [  LOG_CNT_W-1:0] log_space;
  logic       [  LOG_CNT_W-1:0] log_added;
  logic       [NUM_SOURCES-1:0] event_logged;
  logic       [  LOG_PTR_W-1:0] event_pos    [NUM_SOURCES];
  logic                         log_pop_take;

  always_comb begin
    event_total = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      event_rank[i] = event_total;
      event_total   = event_total + RANK_W'(event_valid_q1[i]);
    end
  end

  // Space is taken before this cycle's removal, so an event that meets a read
  // of a full log is counted and dropped.
  assign log_space = LOG_CNT_W'(LOG_DEPTH) - count_q;

  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      event_logged[i] = event_valid_q1[i] && (LOG_CNT_W'(event_rank[i]) < log_space);
      event_pos[i]    = wr_ptr_q + LOG_PTR_W'(event_rank[i]);
    end
  end

  assign log_added = (LOG_CNT_W'(event_total) < log_space) ? LOG_CNT_W'(event_total) : log_space;
  assign log_pop_take = log_pop && (count_q != '0);

  // ===========================================================================
  // Log storage
  // ===========================================================================

  logic       [LOG_DEPTH-1:0] entry_load;
  lsh_event_t                 entry_next [LOG_DEPTH];

  always_comb begin
    for (int e = 0; e < LOG_DEPTH; e++) begin
      entry_load[e] = 1'b0;
      entry_next[e] = entry_q[e];
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (event_logged[i] && (event_pos[i] == LOG_PTR_W'(e))) begin
          entry_load[e] = 1'b1;
          entry_next[e] = '{unit: lsh_unit_e'(i), slot: event_slot_q1[i], code: event_code_q1[i]};
        end
      end
    end
  end

  for (genvar e = 0; e < LOG_DEPTH; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (entry_load[e]) begin
        entry_q[e] <= entry_next[e];
      end
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (log_added != '0) begin
        wr_ptr_q <= wr_ptr_q + LOG_PTR_W'(log_added);
      end
      if (log_pop_take) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if ((log_added != '0) || log_pop_take) begin
        count_q <= count_q + log_added - LOG_CNT_W'(log_pop_take);
      end
    end
  end

  logic [ERR_COUNT_W:0] err_count_sum;

  assign err_count_sum = {1'b0, log_err_count} + (ERR_COUNT_W + 1)'(event_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_err_count <= '0;
    end else if (event_total != '0) begin
      log_err_count <= err_count_sum[ERR_COUNT_W] ? '1 : err_count_sum[ERR_COUNT_W-1:0];
    end
  end

  // ===========================================================================
  // Head and causes
  // ===========================================================================

  assign log_head_valid = (count_q != '0);
  assign log_head = entry_q[rd_ptr_q];

  logic fatal_any;

  always_comb begin
    fatal_any = 1'b0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      fatal_any = fatal_any || (event_valid_q1[i] && (event_code_q1[i] == EV_PTR_FATAL));
    end
  end

  assign log_event_seen = (event_valid_q1 != '0);
  assign log_fatal_seen = fatal_any;

endmodule

// =============================================================================
// lsh_dec_fetch.sv : code-table walk and pair prefetch
// =============================================================================

module lsh_dec_fetch
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              ctrl_fetch_start,
    input logic              ctrl_fetch_flush,
    input logic [ITER_W-1:0] ctrl_fetch_cap,

    output logic                              fetch_tables_pair_ren,
    output logic           [      PAIR_W-1:0] fetch_tables_pair_raddr,
    input  lsh_code_pair_t                    tables_fetch_pair_rdata,
    input  logic           [LAYER_PAIR_W-1:0] tables_fetch_layer_pairs[BASE_ROWS],

    output logic          fetch_lock_valid,
    output lsh_dec_pair_t fetch_lock_pair,
    input  logic          lock_fetch_pop
);

  localparam int Depth = 4;
  localparam int PtrW = $clog2(Depth);
  localparam int CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [PAIR_POS_W-1:0] pos;
    logic                  first;
    logic                  last;
    logic [LAYER_W-1:0]    layer;
    logic [PAIR_W-1:0]     pair;
    logic [ITER_W-1:0]     iter;
  } walk_t;

  // ===========================================================================
  // Walk position
  // ===========================================================================

  logic                             walk_active_q;
  logic          [      PAIR_W-1:0] walk_pair_q;
  logic          [     LAYER_W-1:0] walk_layer_q;
  logic          [  PAIR_POS_W-1:0] walk_pos_q;
  logic          [      ITER_W-1:0] walk_iter_q;
  logic          [LAYER_PAIR_W-1:0] walk_layer_pairs;
  logic                             walk_first;
  logic                             walk_last;
  logic                             walk_issue;

  logic                             flight_valid_q;
  walk_t                            flight_walk_q;

  logic          [      CountW-1:0] fifo_count_q;
  logic          [        PtrW-1:0] fifo_rd_ptr_q;
  logic          [        PtrW-1:0] fifo_wr_ptr_q;
  lsh_dec_pair_t                    fifo_entry_q     [Depth];
  logic                             fifo_push;
  logic                             fifo_pop;

  always_comb begin
    walk_layer_pairs = tables_fetch_layer_pairs[walk_layer_q];
    walk_first = (walk_pos_q == '0);
    walk_last = (LAYER_PAIR_W'(walk_pos_q) + LAYER_PAIR_W'(1)) >= walk_layer_pairs;
    walk_issue = walk_active_q && !ctrl_fetch_flush
        && ((CountW + 1)'(fifo_count_q) + (CountW + 1)'(flight_valid_q) < (CountW + 1)'(Depth));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_pair_q   <= '0;
      walk_layer_q  <= '0;
      walk_pos_q    <= '0;
      walk_iter_q   <= '0;
    end else if (ctrl_fetch_flush) begin
      walk_active_q <= 1'b0;
    end else if (ctrl_fetch_start) begin
      walk_active_q <= 1'b1;
      walk_pair_q   <= '0;
      walk_layer_q  <= '0;
      walk_pos_q    <= '0;
      walk_iter_q   <= ITER_W'(1);
    end else if (walk_issue) begin
      if (!walk_last) begin
        walk_pos_q  <= walk_pos_q + PAIR_POS_W'(1);
        walk_pair_q <= walk_pair_q + PAIR_W'(1);
      end else if (walk_layer_q != LAYER_W'(BASE_ROWS - 1)) begin
        walk_pos_q   <= '0;
        walk_pair_q  <= walk_pair_q + PAIR_W'(1);
        walk_layer_q <= walk_layer_q + LAYER_W'(1);
      end else begin
        walk_pos_q   <= '0;
        walk_pair_q  <= '0;
        walk_layer_q <= '0;
        walk_iter_q  <= walk_iter_q + ITER_W'(1);
        if (walk_iter_q >= ctrl_fetch_cap) begin
          walk_active_q <= 1'b0;
        end
      end
    end
  end

  assign fetch_tables_pair_ren   = walk_issue;
  assign fetch_tables_pair_raddr = walk_pair_q;

  // ===========================================================================
  // Table read in flight
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= 1'b0;
    end else begin
      flight_valid_q <= walk_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_issue) begin
      flight_walk_q.pos   <= walk_pos_q;
      flight_walk_q.first <= walk_first;
      flight_walk_q.last  <= walk_last;
      flight_walk_q.layer <= walk_layer_q;
      flight_walk_q.pair  <= walk_pair_q;
      flight_walk_q.iter  <= walk_iter_q;
    end
  end

  // ===========================================================================
  // Prefetch FIFO
  // ===========================================================================

  lsh_dec_pair_t fetched_pair;

  always_comb begin
    fetched_pair.pos     = flight_walk_q.pos;
    fetched_pair.first   = flight_walk_q.first;
    fetched_pair.last    = flight_walk_q.last;
    fetched_pair.layer   = flight_walk_q.layer;
    fetched_pair.pair    = flight_walk_q.pair;
    fetched_pair.iter    = flight_walk_q.iter;
    fetched_pair.a_valid = tables_fetch_pair_rdata.a_valid;
    fetched_pair.a_col   = tables_fetch_pair_rdata.a_col;
    fetched_pair.a_shift = tables_fetch_pair_rdata.a_shift;
    fetched_pair.b_valid = tables_fetch_pair_rdata.b_valid;
    fetched_pair.b_col   = tables_fetch_pair_rdata.b_col;
    fetched_pair.b_shift = tables_fetch_pair_rdata.b_shift;
    fifo_push            = flight_valid_q && !ctrl_fetch_flush;
    fifo_pop             = lock_fetch_pop && (fifo_count_q != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q  <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
    end else if (ctrl_fetch_flush || ctrl_fetch_start) begin
      fifo_count_q  <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PtrW'(1);
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PtrW'(1);
      end
      fifo_count_q <= fifo_count_q + CountW'(fifo_push) - CountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (fifo_push && (int'(fifo_wr_ptr_q) == entry)) begin
        fifo_entry_q[entry] <= fetched_pair;
      end
    end
  end

  assign fetch_lock_valid = (fifo_count_q != '0);
  assign fetch_lock_pair  = fifo_entry_q[fifo_rd_ptr_q];

endmodule

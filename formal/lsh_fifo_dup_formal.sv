// =============================================================================
// lsh_fifo_dup_formal.sv : proof harness of the duplicated-pointer FIFO
// =============================================================================

module lsh_fifo_dup_formal #(
    parameter  int DEPTH = 4,
    parameter  int WIDTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             track_pick,

    // upsets, each one loads a free value into its register at the edge
    input logic corrupt_wr_a,
    input logic corrupt_wr_b,
    input logic corrupt_rd_a,
    input logic corrupt_rd_b,
    input logic corrupt_count
);

  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int PTR_W = $clog2(2 * DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(2 * DEPTH - 1);

  logic             push_ready;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             ptr_repaired;
  logic             ptr_fatal;
  logic             push;
  logic             pop;

  lsh_fifo_dup #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .pop_valid   (pop_valid),
      .pop_ready   (pop_ready),
      .pop_data    (pop_data),
      .count       (count),
      .ptr_repaired(ptr_repaired),
      .ptr_fatal   (ptr_fatal)
  );

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;
  logic upset;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign upset = corrupt_wr_a || corrupt_wr_b || corrupt_rd_a || corrupt_rd_b || corrupt_count;

  // reset in the first cycle only, at most one register upset per edge
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume ($countones({corrupt_wr_a, corrupt_wr_b, corrupt_rd_a, corrupt_rd_b, corrupt_count}) <= 1);
    if (!rst_n) begin
      assume (!upset);
    end
  end

  // ===========================================================================
  // Reference: occupancy and one tracked entry
  // ===========================================================================

  // The tracked entry is any one push, chosen by track_pick. Its place is the
  // number of entries ahead of it, and it must be the head when that reaches
  // zero and leave with its own data.
  logic [CNT_W-1:0] model_count_q;
  logic             tracking_q;
  logic             tracked_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [CNT_W-1:0] tracked_place_q;
  logic             upset_q;
  logic [PTR_W-1:0] model_wr_q;
  logic [PTR_W-1:0] model_rd_q;

  function automatic logic [PTR_W-1:0] lap_increment(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // pointers of the reference, in laps like the design's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q <= '0;
      model_rd_q <= '0;
    end else begin
      if (push) begin
        model_wr_q <= lap_increment(model_wr_q);
      end
      if (pop) begin
        model_rd_q <= lap_increment(model_rd_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q   <= '0;
      tracking_q      <= 1'b0;
      tracked_q       <= 1'b0;
      tracked_data_q  <= '0;
      tracked_place_q <= '0;
      upset_q         <= 1'b0;
    end else begin
      upset_q       <= upset;
      model_count_q <= model_count_q + CNT_W'(push) - CNT_W'(pop);
      if (push && track_pick && !tracked_q) begin
        tracking_q      <= 1'b1;
        tracked_q       <= 1'b1;
        tracked_data_q  <= push_data;
        tracked_place_q <= model_count_q - CNT_W'(pop);
      end else if (tracking_q && pop) begin
        if (tracked_place_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          tracked_place_q <= tracked_place_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic wr_copies_agree;
  logic rd_copies_agree;

  assign wr_copies_agree = u_fifo.u_ptrs.wr_ptr_copy_a_q == u_fifo.u_ptrs.wr_ptr_copy_b_q;
  assign rd_copies_agree = u_fifo.u_ptrs.rd_ptr_copy_a_q == u_fifo.u_ptrs.rd_ptr_copy_b_q;

  always_comb begin
    if (rst_n && !first_q) begin
      // nothing lost or invented
      assert (count == model_count_q);
      assert (pop_valid == (model_count_q != '0));
      assert (push_ready == (model_count_q != FULL_COUNT));

      // order and data
      if (tracking_q && pop && tracked_place_q == '0) begin
        assert (pop_data == tracked_data_q);
      end
      if (tracking_q) begin
        assert (tracked_place_q < model_count_q);
      end

      // at most one register off the reference, none after a quiet edge
      assert ($countones({u_fifo.u_ptrs.wr_ptr_copy_a_q != model_wr_q,
                          u_fifo.u_ptrs.wr_ptr_copy_b_q != model_wr_q,
                          u_fifo.u_ptrs.rd_ptr_copy_a_q != model_rd_q,
                          u_fifo.u_ptrs.rd_ptr_copy_b_q != model_rd_q,
                          u_fifo.u_ptrs.count_q != model_count_q}) <= (upset_q ? 1 : 0));
      assert (int'(model_wr_q) < 2 * DEPTH && int'(model_rd_q) < 2 * DEPTH);
      assert ((int'(model_wr_q) - int'(model_rd_q) + 2 * DEPTH) % (2 * DEPTH)
              == int'(model_count_q));
      if (tracking_q && tracked_place_q == '0) begin
        assert (pop_data == tracked_data_q);
      end
      if (tracking_q && tracked_place_q != '0) begin
        assert (u_fifo.u_ram.g_flops.mem_q[ADDR_W'((int'(model_rd_q) + int'(tracked_place_q)) % DEPTH)]
                == tracked_data_q);
      end

      // one upset is repaired in the next cycle and is never fatal
      assert (!ptr_fatal);
      if (!wr_copies_agree || !rd_copies_agree) begin
        assert (ptr_repaired);
      end
      if (!upset_q) begin
        assert (!ptr_repaired);
        assert (wr_copies_agree && rd_copies_agree);
      end
    end
  end

endmodule

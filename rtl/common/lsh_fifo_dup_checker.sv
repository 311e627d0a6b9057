// =============================================================================
// lsh_fifo_dup_checker.sv : assertions of the duplicated-pointer FIFO
// =============================================================================

module lsh_fifo_dup_checker #(
    parameter  int DEPTH = 16,
    parameter  int WIDTH = 32,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [CNT_W-1:0] count,
    input logic             ptr_repaired,
    input logic             ptr_fatal
);

  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_handshakes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}))
  else $error("push_valid or pop_ready unknown");

  a_push_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_ready |-> !$isunknown(
      push_data
  ))
  else $error("push data unknown");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_ready |-> count < FULL_COUNT)
  else $error("push accepted while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop_ready |-> count != '0)
  else $error("pop while empty");

  a_pop_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> ptr_fatal || (pop_valid && $stable(
      pop_data
  )))
  else $error("pop side changed before it was taken");

  a_push_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_ready && !push_valid |=> ptr_fatal || push_ready)
  else $error("push_ready fell without a push");

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT)
  else $error("count above depth");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ptr_fatal ##1 !ptr_fatal && !ptr_repaired |->
      count == $past(
      count
  ) + CNT_W'($past(
      push_valid && push_ready
  )) - CNT_W'($past(
      pop_valid && pop_ready
  )))
  else $error("count moved without a transfer");

  a_pop_valid_is_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) !ptr_fatal |-> pop_valid == (count != '0))
  else $error("pop_valid disagrees with the count");

  a_pop_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !$isunknown(pop_data))
  else $error("head data unknown");

  // ===========================================================================
  // Formal proof properties
  // ===========================================================================

  // Reference queue of the entries pushed. A fatal cycle empties the FIFO,
  // and the reference with it.
  localparam int REF_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [REF_ADDR_W-1:0] REF_LAST = REF_ADDR_W'(DEPTH - 1);

  logic [     WIDTH-1:0] ref_mem_q   [DEPTH];
  logic [REF_ADDR_W-1:0] ref_wr_q;
  logic [REF_ADDR_W-1:0] ref_rd_q;
  logic [     CNT_W-1:0] ref_count_q;
  logic                  ref_push;
  logic                  ref_pop;

  assign ref_push = push_valid && push_ready;
  assign ref_pop  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_q    <= '0;
      ref_rd_q    <= '0;
      ref_count_q <= '0;
    end else if (ptr_fatal) begin
      ref_wr_q    <= '0;
      ref_rd_q    <= '0;
      ref_count_q <= '0;
    end else begin
      if (ref_push) begin
        ref_mem_q[ref_wr_q] <= push_data;
        ref_wr_q            <= (ref_wr_q == REF_LAST) ? '0 : ref_wr_q + 1'b1;
      end
      if (ref_pop) begin
        ref_rd_q <= (ref_rd_q == REF_LAST) ? '0 : ref_rd_q + 1'b1;
      end
      ref_count_q <= ref_count_q + CNT_W'(ref_push) - CNT_W'(ref_pop);
    end
  end

  // Order kept through repairs
  a_ref_count :
  assert property (@(posedge clk) disable iff (!rst_n) !ptr_fatal |-> count == ref_count_q)
  else $error("count differs from the entries pushed and popped");

  a_ref_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ptr_fatal |-> (pop_valid == (ref_count_q != '0))
                     && (push_ready == (ref_count_q != FULL_COUNT)))
  else $error("pop_valid or push_ready differs from the entries held");

  a_ref_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !ptr_fatal |-> pop_data == ref_mem_q[ref_rd_q])
  else $error("head is not the oldest entry");

endmodule

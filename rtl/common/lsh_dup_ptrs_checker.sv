// =============================================================================
// lsh_dup_ptrs_checker.sv : assertions of the duplicated pointers
// =============================================================================

module lsh_dup_ptrs_checker #(
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W  = $clog2(DEPTH + 1),
    localparam int PTR_W  = $clog2(2 * DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic [ADDR_W-1:0] wr_ptr,
    input logic [ADDR_W-1:0] rd_ptr,
    input logic [ CNT_W-1:0] count,
    input logic              empty,
    input logic              full,
    input logic              ptr_repaired,
    input logic              ptr_fatal,
    input logic [ PTR_W-1:0] wr_ptr_copy_a_q,
    input logic [ PTR_W-1:0] wr_ptr_copy_b_q,
    input logic [ PTR_W-1:0] rd_ptr_copy_a_q,
    input logic [ PTR_W-1:0] rd_ptr_copy_b_q
);

  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // Range checks are constant when DEPTH is a power of two.
  /* verilator lint_off CMPCONST */

  // ===========================================================================
  // Use by the owner
  // ===========================================================================

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop while empty");

  a_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("push or pop unknown");

  // ===========================================================================
  // Invariants
  // ===========================================================================

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT)
  else $error("count above depth");

  a_addresses_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ptr_fatal |-> (wr_ptr <= LAST_ADDR) && (rd_ptr <= LAST_ADDR))
  else $error("pointer outside the array");

  a_flags_follow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ptr_fatal |-> (empty == (count == '0)) && (full == (count == FULL_COUNT)))
  else $error("empty or full disagrees with the count");

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ptr_repaired && ptr_fatal))
  else $error("repair and fatal together");

  a_copies_agree_after_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptr_repaired |=> (wr_ptr_copy_a_q == wr_ptr_copy_b_q) &&
                       (rd_ptr_copy_a_q == rd_ptr_copy_b_q))
  else $error("copies still differ after a repair");

  a_empty_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_fatal |=> count == '0)
  else $error("not empty after a fatal mismatch");

  a_no_transfer_when_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_fatal |-> !push && !pop)
  else $error("transfer in a fatal cycle");

  /* verilator lint_on CMPCONST */

  // ===========================================================================
  // Formal proof properties
  // ===========================================================================

  // Split copies resolved at once
  a_split_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_ptr_copy_a_q != wr_ptr_copy_b_q) || (rd_ptr_copy_a_q != rd_ptr_copy_b_q)
      |-> ptr_repaired || ptr_fatal)
  else $error("split pointer copies not flagged");

endmodule

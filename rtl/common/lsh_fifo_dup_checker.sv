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

endmodule

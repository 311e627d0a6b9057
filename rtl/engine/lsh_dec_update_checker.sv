// =============================================================================
// lsh_dec_update_checker.sv : Q FIFO and write-back assertions
// =============================================================================

module lsh_dec_update_checker
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LAYER_DEPTH = LAYERS_OPEN_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                         ctrl_dp_flush,
    input logic                         cnu_update_push_valid,
    input logic                         qfifo_pop,
    input logic [      QFIFO_CNT_W-1:0] qfifo_count,
    input logic                         cnu_update_layer_valid,
    input logic                         layer_pop,
    input logic [$clog2(LAYER_DEPTH):0] layer_count_q,
    input logic [     LAYER_PAIR_W-1:0] remaining_q,
    input logic                         dp_ctrl_done_valid,
    input logic                         u4_write
);

  a_qfifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    cnu_update_push_valid |-> (qfifo_count < QFIFO_CNT_W'(QFIFO_DEPTH)) || qfifo_pop);

  a_qfifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    qfifo_pop |-> qfifo_count != '0);

  a_qfifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) qfifo_count <= QFIFO_CNT_W'(QFIFO_DEPTH));

  a_layer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    cnu_update_layer_valid |-> (int'(layer_count_q) < LAYER_DEPTH) || layer_pop);

  a_layer_pairs_present :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    layer_pop |-> qfifo_count != '0);

  a_done_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl_done_valid |-> u4_write);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dp_flush |=> (layer_count_q == '0) && (remaining_q == '0));

endmodule

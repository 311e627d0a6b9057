// =============================================================================
// lsh_dec_interlock.sv : column interlock and pair release
// =============================================================================

module lsh_dec_interlock
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              ctrl_lock_run,
    input logic              ctrl_lock_flush,
    input logic [ITER_W-1:0] ctrl_lock_sched_iter,

    input  logic          fetch_lock_valid,
    input  lsh_dec_pair_t fetch_lock_pair,
    output logic          lock_fetch_pop,

    output logic          lock_dp_pair_valid,
    output lsh_dec_pair_t lock_dp_pair,

    input logic          dp_lock_land_valid,
    input lsh_dec_land_t dp_lock_land,
    input logic          dp_lock_qfifo_pop,
    input logic          dp_lock_layer_start,
    input logic          dp_lock_rec_ready
);

  // ===========================================================================
  // Release decision
  // ===========================================================================

  logic [     SET_COLS-1:0] pending_a_q;
  logic [     SET_COLS-1:0] pending_b_q;
  logic [  QFIFO_CNT_W-1:0] qfifo_used_q;
  logic [LAYERS_OPEN_W-1:0] layers_open_q;

  logic                     hazard_a;
  logic                     hazard_b;
  logic                     credit_ok;
  logic                     layer_ok;
  logic                     sched_ok;
  logic                     record_ok;
  logic                     tail_ok;
  logic                     release_pair;

  always_comb begin
    hazard_a = fetch_lock_pair.a_valid && pending_a_q[fetch_lock_pair.a_col];
    hazard_b = fetch_lock_pair.b_valid && pending_b_q[fetch_lock_pair.b_col];
    credit_ok = (qfifo_used_q < QFIFO_CNT_W'(QFIFO_DEPTH));
    layer_ok = !fetch_lock_pair.first || (layers_open_q < LAYERS_OPEN_W'(LAYERS_OPEN_MAX));
    // The schedule entry of an iteration is only known once the previous
    // iteration's unsatisfied count is summed, so layer 0 waits for it before
    // it can finish.
    sched_ok = !(fetch_lock_pair.last && (fetch_lock_pair.layer == '0))
        || (ctrl_lock_sched_iter == fetch_lock_pair.iter);
    // A layer starts once its old records are read ahead.
    record_ok = !fetch_lock_pair.first || dp_lock_rec_ready;
    // A layer's last pair waits until every earlier layer has begun its
    // write-back, because the record of the layer before stays in the check
    // node until this one finalizes.
    tail_ok = !fetch_lock_pair.last || (layers_open_q == LAYERS_OPEN_W'(!fetch_lock_pair.first));
    release_pair = ctrl_lock_run && !ctrl_lock_flush && fetch_lock_valid && !hazard_a && !hazard_b
        && credit_ok && layer_ok && sched_ok && record_ok && tail_ok;
  end

  assign lock_fetch_pop     = release_pair;
  assign lock_dp_pair_valid = release_pair;
  assign lock_dp_pair       = fetch_lock_pair;

  // ===========================================================================
  // Pending columns
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_a_q <= '0;
      pending_b_q <= '0;
    end else if (ctrl_lock_flush) begin
      pending_a_q <= '0;
      pending_b_q <= '0;
    end else begin
      for (int col = 0; col < SET_COLS; col++) begin
        if (release_pair && fetch_lock_pair.a_valid && (int'(fetch_lock_pair.a_col) == col)) begin
          pending_a_q[col] <= 1'b1;
        end else if (dp_lock_land_valid && dp_lock_land.a_valid
                     && (int'(dp_lock_land.a_col) == col)) begin
          pending_a_q[col] <= 1'b0;
        end
        if (release_pair && fetch_lock_pair.b_valid && (int'(fetch_lock_pair.b_col) == col)) begin
          pending_b_q[col] <= 1'b1;
        end else if (dp_lock_land_valid && dp_lock_land.b_valid
                     && (int'(dp_lock_land.b_col) == col)) begin
          pending_b_q[col] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Q FIFO credits and open layers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qfifo_used_q  <= '0;
      layers_open_q <= '0;
    end else if (ctrl_lock_flush) begin
      qfifo_used_q  <= '0;
      layers_open_q <= '0;
    end else begin
      qfifo_used_q <= qfifo_used_q + QFIFO_CNT_W'(release_pair) - QFIFO_CNT_W'(dp_lock_qfifo_pop);
      layers_open_q <= layers_open_q + LAYERS_OPEN_W'(release_pair && fetch_lock_pair.first)
          - LAYERS_OPEN_W'(dp_lock_layer_start);
    end
  end

endmodule

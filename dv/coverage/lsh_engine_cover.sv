// =============================================================================
// lsh_engine_cover.sv : decoder cover points, bound into every engine
// =============================================================================

module lsh_engine_cover
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // schedule reads and decode ends
    input logic                    sched_read_valid,
    input logic [SCHED_ADDR_W-1:0] sched_read_address,
    input logic                    decode_end,
    input logic                    decode_converged,
    input logic                    decode_abort,
    input logic [      ITER_W-1:0] decode_iteration,
    input logic [      ITER_W-1:0] decode_cap,

    // interlock
    input logic lock_run,
    input logic lock_flush,
    input logic lock_pair_valid,
    input logic lock_hazard_a,
    input logic lock_hazard_b,

    // channel-value load
    input logic                            load_done_valid,
    input logic [NUM_BINS-1:0][ LLR_W-1:0] load_llr,
    input logic [NUM_BINS-1:0][HIST_W-1:0] load_histogram,

    // revoke answer
    input logic revoke_ack_valid,
    input logic revoke_ack_hit,

    // stall rule and its end
    input logic                      stall_rule_valid,
    input logic                      stall_rule_first,
    input logic                      stall_rule_zero,
    input logic                      stall_rule_progress,
    input logic [        ITER_W-1:0] stall_rule_iteration,
    input logic [        ITER_W-1:0] stall_cap,
    input logic [STALL_WINDOW_W-1:0] stall_count_next,
    input logic                      stall_found_next,
    input logic [STALL_WINDOW_W-1:0] stall_window,
    input logic                      stall_pending,
    input logic                      stall_end
);

  logic all_erased;

  // every bin that occurs in the codeword maps to a zero channel value
  always_comb begin
    all_erased = 1'b1;
    for (int bin = 0; bin < NUM_BINS; bin++) begin
      if (load_histogram[bin] != '0 && load_llr[bin] != '0) begin
        all_erased = 1'b0;
      end
    end
  end

  covergroup cg_engine_band @(posedge clk);
    cp_band: coverpoint sched_read_address[BAND_W-1:0] iff (rst_n && sched_read_valid) {
      bins band[] = {[0 : NUM_BANDS - 1]};
    }
  endgroup

  cg_engine_band u_cg_band = new();

  c_converged_on_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
    decode_end && decode_converged && !decode_abort && decode_iteration == decode_cap);

  c_all_erasure_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_done_valid && all_erased);

  c_interlock_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
    lock_run && !lock_flush && lock_pair_valid && (lock_hazard_a || lock_hazard_b));

  c_revoke_miss :
  cover property (@(posedge clk) disable iff (!rst_n) revoke_ack_valid && !revoke_ack_hit);

  // ===========================================================================
  // Stall detection
  // ===========================================================================

  logic stall_rule_on;

  assign stall_rule_on = stall_rule_valid && (stall_window != '0);

  c_stall_row_first :
  cover property (@(posedge clk) disable iff (!rst_n) stall_rule_on && stall_rule_first);

  c_stall_row_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
    stall_rule_on && !stall_rule_first && stall_rule_zero);

  c_stall_row_progress :
  cover property (@(posedge clk) disable iff (!rst_n)
    stall_rule_on && !stall_rule_first && !stall_rule_zero && stall_rule_progress);

  c_stall_row_no_progress :
  cover property (@(posedge clk) disable iff (!rst_n)
    stall_rule_on && !stall_rule_first && !stall_rule_zero && !stall_rule_progress);

  c_stall_at_once :
  cover property (@(posedge clk) disable iff (!rst_n)
    decode_end && stall_end && !stall_pending && !decode_abort);

  c_stall_deferred_broken :
  cover property (@(posedge clk) disable iff (!rst_n)
    decode_end && stall_end && stall_pending && !decode_abort);

  c_stall_deferred_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
    decode_end && decode_converged && stall_pending && !decode_abort);

  c_stall_found_before_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
    stall_rule_valid && stall_found_next && (stall_rule_iteration == stall_cap - ITER_W'(1)));

  c_stall_window_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
    stall_rule_on && (stall_count_next >= stall_window) && (stall_rule_iteration == stall_cap));

endmodule

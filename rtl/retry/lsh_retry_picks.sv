// =============================================================================
// lsh_retry_picks.sv : round-robin picks of the slots' pending work
// =============================================================================

module lsh_retry_picks
  import lsh_pkg::*;
  import lsh_retry_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Reduced-build size override
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES
    /* verilator lint_on VARHIDDEN */
) (
    input logic        clk,
    input logic        rst_n,
    input slot_state_t slot_q[NUM_SLOTS],

    // Rebuild owner, whose stages and end wait for its output command
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the owner's slot and command state are used here.
    input owner_ctx_t owner,
    /* verilator lint_on UNUSEDSIGNAL */

    // Hand-over conditions
    input logic issue_expect_valid,
    input logic retry_output_end_valid,
    input logic retry_output_end_ready,

    output logic [NUM_SLOTS-1:0] start_request,
    output logic [   SLOT_W-1:0] ready_pick_slot,
    output logic                 ready_pick_fire,
    output logic [   SLOT_W-1:0] stop_pick_slot,
    output logic                 stop_pick_fire,
    output logic [   SLOT_W-1:0] clear_pick_slot,
    output logic                 clear_pick_fire,
    output logic [   SLOT_W-1:0] end_pick_slot,
    output logic                 end_pick_fire,
    output logic                 release_pick_valid,
    output logic [   SLOT_W-1:0] release_pick_slot,

    // Engine results
    input  logic            engine_retry_result_valid[NUM_ENGINES],
    output logic            retry_engine_result_ready[NUM_ENGINES],
    input  lsh_dec_result_t engine_retry_result      [NUM_ENGINES],
    input  logic            bf_retry_result_valid,
    output logic            retry_bf_result_ready,
    input  lsh_dec_result_t bf_retry_result,
    output logic            result_valid,
    output lsh_dec_result_t result,
    output logic            result_taken_valid
);

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic [NUM_SLOTS-1:0] ready_request;
  logic                 ready_pick_valid;
  logic [NUM_SLOTS-1:0] stop_request;
  logic                 stop_pick_valid;
  logic [NUM_SLOTS-1:0] clear_request;
  logic                 clear_pick_valid;
  logic [NUM_SLOTS-1:0] end_request;
  logic                 end_pick_valid;
  logic [NUM_SLOTS-1:0] release_request;
  logic [NUM_SLOTS-1:0] owner_waits;

  // A stage starts only with no read of the slot outstanding and its old
  // expectation cleared, so no packet of an older epoch is ever in flight.
  // A slot parked in a rebuild state other than a member walk starts none.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owner_waits[s] = owner.valid && owner.slot == SLOT_W'(s) && owner.command_busy;
      start_request[s] = slot_q[s].phase == PH_START && slot_q[s].outstanding == '0
          && !slot_q[s].clear_pending && !slot_q[s].stop_pending && !slot_q[s].lookup_pending
          && (slot_q[s].rb_state == RBS_NONE
              || (slot_q[s].rb_state == RBS_MEMBER && !owner_waits[s]))
          && !slot_q[s].rb_restart && !slot_q[s].rb_own_pending;
      ready_request[s] = slot_q[s].phase == PH_QUEUED && slot_q[s].ready_pending
          && !slot_q[s].stop_pending && !slot_q[s].rb_restart;
      stop_request[s] = slot_q[s].engine_held && !slot_q[s].stop_sent
          && (slot_q[s].stop_pending || slot_q[s].phase == PH_RECOVER || slot_q[s].rb_restart);
      clear_request[s] = slot_q[s].clear_pending;
      end_request[s] = slot_q[s].end_pending && !owner_waits[s];
      release_request[s] = slot_q[s].phase == PH_ENDED && slot_q[s].record_done
          && !slot_q[s].end_pending && !slot_q[s].clear_pending && slot_q[s].outstanding == '0
          && !slot_q[s].quarantined;
    end
  end

  // ===========================================================================
  // Picks
  // ===========================================================================

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_ready_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready_request),
      .advance    (ready_pick_fire),
      .grant_valid(ready_pick_valid),
      .grant_index(ready_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_stop_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (stop_request),
      .advance    (stop_pick_fire),
      .grant_valid(stop_pick_valid),
      .grant_index(stop_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_clear_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (clear_request),
      .advance    (clear_pick_fire),
      .grant_valid(clear_pick_valid),
      .grant_index(clear_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_end_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (end_request),
      .advance    (end_pick_fire),
      .grant_valid(end_pick_valid),
      .grant_index(end_pick_slot)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_release_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_request),
      .advance    (release_pick_valid),
      .grant_valid(release_pick_valid),
      .grant_index(release_pick_slot)
  );

  assign ready_pick_fire = ready_pick_valid;
  assign stop_pick_fire  = stop_pick_valid;
  assign clear_pick_fire = clear_pick_valid && !issue_expect_valid;
  assign end_pick_fire   = end_pick_valid && (!retry_output_end_valid || retry_output_end_ready);

  // ===========================================================================
  // Engine results, one per cycle, the first-pass engine last
  // ===========================================================================

  always_comb begin
    result_valid = 1'b0;
    result       = engine_retry_result[0];
    for (int e = 0; e < NUM_ENGINES; e++) begin
      retry_engine_result_ready[e] = engine_retry_result_valid[e] && !result_valid;
      if (engine_retry_result_valid[e] && !result_valid) begin
        result_valid = 1'b1;
        result       = engine_retry_result[e];
      end
    end
    retry_bf_result_ready = bf_retry_result_valid && !result_valid;
    if (bf_retry_result_valid && !result_valid) begin
      result_valid = 1'b1;
      result       = bf_retry_result;
    end
  end

  // Converged min-sum decode for the verdict and the offset direction
  assign result_taken_valid = result_valid && !first_pass_of(
      slot_q[result.jid.slot]
  ) && result.converged && !result.stalled && !result.aborted && !result.fault &&
      !result.parity_error && slot_q[result.jid.slot].engine_held &&
      slot_q[result.jid.slot].epoch == result.jid.epoch;

endmodule

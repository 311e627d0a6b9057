// =============================================================================
// lsh_top_stop_probe.sv : pops, hand-overs and stops of each job
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only the slot and tag of the messages are needed
/* verilator lint_off UNUSEDSIGNAL */
module lsh_top_stop_probe
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic                      clk,
    input logic                      sched_retry_admit_valid,
    input lsh_admit_t                sched_retry_admit,
    input logic                      dispatch_fire,
    input logic         [SLOT_W-1:0] pop_slot,
    input logic                      fp_dispatch_fire,
    input logic         [SLOT_W-1:0] fp_pop_slot,
    input logic                      sched_engine_dispatch_valid[NUM_ENGINES],
    input logic                      engine_sched_dispatch_ready[NUM_ENGINES],
    input lsh_job_ctx_t              sched_engine_dispatch      [NUM_ENGINES],
    input logic                      sched_bf_dispatch_valid,
    input logic                      bf_sched_dispatch_ready,
    input lsh_job_ctx_t              sched_bf_dispatch,
    input logic                      retry_sched_stop_valid,
    input logic         [SLOT_W-1:0] retry_sched_stop_slot
);

  int slot_job[NUM_SLOTS];

  initial begin
    stop_probe_present = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) slot_job[s] = -1;
  end

  // first event of each kind after the admission, as cycles
  always @(posedge clk) begin
    int job;
    if (sched_retry_admit_valid && int'(sched_retry_admit.desc.tag) < num_jobs) begin
      job = int'(sched_retry_admit.desc.tag);
      slot_job[sched_retry_admit.slot] = job;
      pop_cycle[job] = -1;
      handover_cycle[job] = -1;
      stop_cycle[job] = -1;
    end

    // pops of the two kinds of ready list
    if (dispatch_fire) begin
      job = slot_job[pop_slot];
      if (job >= 0 && pop_cycle[job] < 0) begin
        pop_cycle[job] = cycle;
        popped_first_pass[job] = 1'b0;
      end
    end
    if (fp_dispatch_fire) begin
      job = slot_job[fp_pop_slot];
      if (job >= 0 && pop_cycle[job] < 0) begin
        pop_cycle[job] = cycle;
        popped_first_pass[job] = 1'b1;
      end
    end

    // hand-overs to an engine
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (sched_engine_dispatch_valid[e] && engine_sched_dispatch_ready[e]) begin
        job = slot_job[sched_engine_dispatch[e].jid.slot];
        if (job >= 0 && handover_cycle[job] < 0) handover_cycle[job] = cycle;
      end
    end
    if (sched_bf_dispatch_valid && bf_sched_dispatch_ready) begin
      job = slot_job[sched_bf_dispatch.jid.slot];
      if (job >= 0 && handover_cycle[job] < 0) handover_cycle[job] = cycle;
    end

    if (retry_sched_stop_valid) begin
      job = slot_job[retry_sched_stop_slot];
      if (job >= 0 && stop_cycle[job] < 0) stop_cycle[job] = cycle;
    end
  end

endmodule

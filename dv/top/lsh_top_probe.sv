// =============================================================================
// lsh_top_probe.sv : job events inside lsh_top for timed upsets
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Only the slot, the tag and the destination of the messages are needed
/* verilator lint_off UNUSEDSIGNAL */
module lsh_top_probe
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic clk,
    input logic sched_retry_admit_valid,
    input lsh_admit_t sched_retry_admit,
    input logic engine_retry_result_valid[NUM_ENGINES],
    input logic retry_engine_result_ready[NUM_ENGINES],
    input lsh_dec_result_t engine_retry_result[NUM_ENGINES],
    input logic engine_output_unload_valid[NUM_ENGINES],
    input lsh_unload_hdr_t engine_output_unload_hdr[NUM_ENGINES]
);

  // slot to job, from the admission
  int slot_job[NUM_SLOTS];

  initial begin
    probe_present = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) slot_job[s] = -1;
  end

  always @(posedge clk) begin
    int job;
    if (sched_retry_admit_valid) begin
      job = int'(sched_retry_admit.desc.tag);
      if (job < num_jobs) begin
        admit_cycle[job] = cycle;
        slot_job[sched_retry_admit.slot] = job;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (engine_retry_result_valid[e] && retry_engine_result_ready[e]) begin
        job = slot_job[engine_retry_result[e].jid.slot];
        if (job >= 0 && result_cycle[job] < 0) result_cycle[job] = cycle;
      end
      if (engine_output_unload_valid[e]) begin
        job = int'((engine_output_unload_hdr[e].dest_addr - ADDR_W'(DATA_BASE)) / ADDR_W'(JOB_STRIDE));
        if (job >= 0 && job < num_jobs && unload_cycle[job] < 0) unload_cycle[job] = cycle;
      end
    end
  end

endmodule

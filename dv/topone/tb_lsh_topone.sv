// =============================================================================
// tb_lsh_topone.sv : top-level testbench with one engine built
// =============================================================================

`timescale 1ns / 1ps

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
module tb_lsh_topone;
  import lsh_pkg::*;
  import lsh_tb_pkg::*;

  localparam int ENGINES_BUILT = `LSH_TB_ENGINES_BUILT;

  // ===========================================================================
  // Top-level environment
  // ===========================================================================

  tb_lsh_top u_tb ();

  logic clk;
  logic checking;

  assign clk = u_tb.clk;
  assign checking = u_tb.rst_n && u_tb.edges_since_release >= 2;

  // ===========================================================================
  // Engines left out
  // ===========================================================================

  for (genvar e = ENGINES_BUILT; e < NUM_ENGINES; e++) begin : g_absent
    lsh_absent_engine_monitor #(
        .ENGINE(e)
    ) u_monitor (
        .clk                 (clk),
        .checking            (checking),
        .dispatch_valid      (u_tb.u_dut.sched_engine_dispatch_valid[e]),
        .revoke_valid        (u_tb.u_dut.sched_engine_revoke_valid[e]),
        .revoke_ack_valid    (u_tb.u_dut.engine_sched_revoke_ack_valid[e]),
        .start_valid         (u_tb.u_dut.engine_sched_start_valid[e]),
        .end_valid           (u_tb.u_dut.engine_sched_end_valid[e]),
        .result_valid        (u_tb.u_dut.engine_retry_result_valid[e]),
        .unload_valid        (u_tb.u_dut.engine_output_unload_valid[e]),
        .buffer_request_valid(u_tb.u_dut.engine_cwbuf_req_valid[e]),
        .event_valid         (u_tb.u_dut.engine_regs_event_valid[e]),
        .araddr              (u_tb.s_axil_araddr),
        .arvalid             (u_tb.s_axil_arvalid),
        .arready             (u_tb.s_axil_arready),
        .rdata               (u_tb.s_axil_rdata),
        .rvalid              (u_tb.s_axil_rvalid),
        .rready              (u_tb.s_axil_rready)
    );
  end

  // ===========================================================================
  // Engines built
  // ===========================================================================

  int dispatches [NUM_ENGINES];
  int decode_ends[NUM_ENGINES];

  initial begin
    if (ENGINES_BUILT < 1 || ENGINES_BUILT >= NUM_ENGINES)
      $fatal(1, "LSH_TB_ENGINES_BUILT is %0d, expected 1 to %0d", ENGINES_BUILT, NUM_ENGINES - 1);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dispatches[e]  = 0;
      decode_ends[e] = 0;
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES_BUILT; e++) begin
      if (u_tb.u_dut.sched_engine_dispatch_valid[e] && u_tb.u_dut.engine_sched_dispatch_ready[e])
        dispatches[e]++;
      if (u_tb.u_dut.engine_sched_end_valid[e]) decode_ends[e]++;
    end
  end

  // every decode of the model walks ran on the engines built
  bit decodes_checked;
  int model_decodes;
  int decode_total;

  initial decodes_checked = 1'b0;

  always @(posedge clk) begin
    if (!decodes_checked && num_jobs > 0 && u_tb.completions == num_jobs) begin
      decodes_checked = 1'b1;
      model_decodes = 0;
      decode_total = 0;
      for (int j = 0; j < num_jobs; j++) model_decodes += job_decodes[j];
      for (int e = 0; e < ENGINES_BUILT; e++) decode_total += decode_ends[e];
      $display("%0d: %0d decode ends on the engines built, %0d in the model walks", cycle,
               decode_total, model_decodes);
      if (decode_total != model_decodes) begin
        errors++;
        $error("%0d decode ends on the engines built, the model walks have %0d", decode_total,
               model_decodes);
      end
    end
  end

  final begin
    for (int e = 0; e < ENGINES_BUILT; e++) begin
      $display("ENGINE %0d: %0d dispatches, %0d decode ends", e, dispatches[e], decode_ends[e]);
    end
  end

endmodule

// =============================================================================
// lsh_topupset_unload.sv : engine unload upsets and single data writes
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
module lsh_topupset_unload
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [39:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Target number of the unload FSM in the upset list, after those of
  // lsh_topupset
  localparam int T_UNLOAD = 13;
  localparam int UNLOAD_W = 3;
  localparam int HAND_NONE = 0;

  int unload_upsets;
  bit data_once;
  int data_beats[MAX_JOBS];

  initial begin
    unload_upsets = 0;
    data_once = $test$plusargs("data_once");
    for (int j = 0; j < MAX_JOBS; j++) data_beats[j] = 0;
  end

  // ===========================================================================
  // Deposits, at a falling edge while the state is held
  // ===========================================================================

  // The unload carries on from its column count, so no record changes and
  // the job in hand is not relaxed.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_unload
    always @(negedge clk) begin
      logic [UNLOAD_W-1:0] wanted;
      logic [UNLOAD_W-1:0] value;
      int slot;
      if (rst_n && u_topupset.request_target == T_UNLOAD && u_topupset.request_index == e) begin
        wanted = UNLOAD_W'(1) << u_topupset.request_state;
        if (UNLOAD_W'(g_engine[e].u_engine.u_unload.state_q) == wanted) begin
          value = u_topupset.request_zero ? '0 : (wanted | {wanted[UNLOAD_W-2:0], wanted[UNLOAD_W-1]});
          for (int b = 0; b < UNLOAD_W; b++)
          g_engine[e].u_engine.u_unload.state_q[b] = value[b];
          slot = u_topupset.request_state == 0 ? -1 :
              int'(g_engine[e].u_engine.u_unload.queue_q[0].hdr.jid.slot);
          unload_upsets++;
          u_topupset.hit_unit = int'(UNIT_ENGINE0) + e;
          u_topupset.hit_code = int'(EV_FSM_ILLEGAL);
          u_topupset.hit_slot = slot;
          u_topupset.hit_hand = HAND_NONE;
          u_topupset.hit_cycle = cycle;
          u_topupset.hit_job = -1;
          u_topupset.request_target = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Data written once
  // ===========================================================================

  // Beats of data bursts per job, counted at the address handshake
  always @(posedge clk) begin
    longint unsigned address;
    int job;
    if (rst_n && data_once && m_axi_awvalid && m_axi_awready) begin
      address = 64'(m_axi_awaddr);
      if (address >= DATA_BASE && address < DATA_BASE + 64'(MAX_JOBS) * JOB_STRIDE) begin
        job = int'((address - DATA_BASE) / JOB_STRIDE);
        data_beats[job] += int'(m_axi_awlen) + 1;
        if (data_beats[job] > DATA_BEATS) begin
          $error("job %0d: %0d data beats written, more than one result", job, data_beats[job]);
          errors++;
        end
      end
    end
  end

  initial begin
    wait (job_hold[MAX_JOBS-1]);
    $display("unload upsets: %0d", unload_upsets);
  end

endmodule

bind lsh_top lsh_topupset_unload u_topupset_unload (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready)
);

// =============================================================================
// lsh_topupset_cwbuf.sv : codeword buffer hold FSM upsets under traffic
// =============================================================================

// The deposit keeps the sequencer's bookkeeping in blocking variables
/* verilator lint_off BLKSEQ */
// Only the slot of an engine read is used
/* verilator lint_off UNUSEDSIGNAL */
module lsh_topupset_cwbuf
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         engine_cwbuf_req_valid[NUM_ENGINES],
    input lsh_buf_req_t engine_cwbuf_req      [NUM_ENGINES]
);

  // Target number in the upset lists, beside those of lsh_topupset
  localparam int T_CWBUF_HOLD = 20;
  localparam int HOLD_STATE_W = 3;
  localparam int HAND_NONE = 0;

  // Slot of each engine lane's last read, which the fault event must name
  int last_slot[NUM_ENGINES];

  always @(posedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!rst_n) last_slot[e] = 0;
      else if (engine_cwbuf_req_valid[e]) last_slot[e] = int'(engine_cwbuf_req[e].slot);
    end
  end

  // Hold FSM of each engine lane, upset at a falling edge while it holds the
  // named state. The lane's reads sit in its queue, so no job is in hand and
  // every record must match the model.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_hold_fsm
    always @(negedge clk) begin
      logic [HOLD_STATE_W-1:0] wanted;
      logic [HOLD_STATE_W-1:0] value;
      wanted = HOLD_STATE_W'(1) << u_topupset.request_state;
      if (rst_n && u_topupset.request_target == T_CWBUF_HOLD && u_topupset.request_index == e &&
          HOLD_STATE_W'(u_cwbuf.g_engine_hold[e].u_hold.state_q) == wanted) begin
        value = HOLD_STATE_W'(u_topupset.illegal_of(8'(wanted), HOLD_STATE_W,
                                                    u_topupset.request_zero));
        for (int b = 0; b < HOLD_STATE_W; b++) u_cwbuf.g_engine_hold[e].u_hold.state_q[b] = value[b];
        $display("%0d: engine %0d lane hold FSM upset from %b to %b, last read slot %0d", cycle, e,
                 wanted, value, last_slot[e]);
        u_topupset.deposited(UNIT_CWBUF, EV_FSM_ILLEGAL, last_slot[e], HAND_NONE);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */

bind lsh_top lsh_topupset_cwbuf u_topupset_cwbuf (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .engine_cwbuf_req_valid(engine_cwbuf_req_valid),
    .engine_cwbuf_req      (engine_cwbuf_req)
);

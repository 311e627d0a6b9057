// =============================================================================
// lsh_top_upset.sv : illegal encodings deposited into lsh_retry
// =============================================================================

module lsh_top_upset
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic clk
);

  localparam logic [6:0] PHASE_SENSING = 7'b0001000;
  localparam logic [6:0] PHASE_ILLEGAL = 7'b0011000;
  localparam logic [3:0] ISSUE_SENDING = 4'b1000;
  localparam logic [3:0] ISSUE_ILLEGAL = 4'b1100;

  initial upset_present = 1'b1;

  // slot phase, deposited at a falling edge while the slot senses
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always @(negedge clk) begin
      if (upset_request == 1 && upset_slot == s && u_retry.slot_q[s].phase == PHASE_SENSING) begin
        u_retry.slot_q[s].phase = PHASE_ILLEGAL;
        upset_request = 0;
      end
    end
  end

  // stage-issue state, deposited while read commands go out
  always @(negedge clk) begin
    if (upset_request == 2 && u_retry.u_issue.issue_state_q == ISSUE_SENDING) begin
      u_retry.u_issue.issue_state_q = ISSUE_ILLEGAL;
      upset_request = 0;
    end
  end

endmodule

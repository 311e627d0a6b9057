// =============================================================================
// lsh_retry_events.sv : retry sequencer events for the event log
// =============================================================================

module lsh_retry_events
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [NUM_SLOTS-1:0] fault_event,
    input  logic                       issue_fault_valid,
    input  logic       [   SLOT_W-1:0] issue_fault_slot,
    input  logic       [NUM_SLOTS-1:0] expire,
    input  logic       [NUM_SLOTS-1:0] lost,
    output logic       [NUM_SLOTS-1:0] event_pending_q         [3],
    output logic                       retry_regs_event_valid,
    output lsh_event_t                 retry_regs_event
);

  // FSM faults first, then watchdog expiries, then lost reads
  localparam int NUM_EVENT_KINDS = 3;
  localparam lsh_event_e EVENT_CODE[NUM_EVENT_KINDS] = '{EV_FSM_ILLEGAL, EV_WATCHDOG, EV_READ_LOST};

  logic       [NUM_SLOTS-1:0] event_raise      [NUM_EVENT_KINDS];
  logic       [NUM_SLOTS-1:0] event_take       [NUM_EVENT_KINDS];
  logic                       event_any;
  lsh_event_e                 event_code;
  logic       [   SLOT_W-1:0] event_slot;
  lsh_event_e                 event_out_code_q;
  logic       [   SLOT_W-1:0] event_out_slot_q;

  // A dead issue state is logged with its last slot, even when it holds none.
  assign event_raise[0] = fault_event | (NUM_SLOTS'(issue_fault_valid) << issue_fault_slot);
  assign event_raise[1] = expire;
  assign event_raise[2] = lost;

  always_comb begin
    event_any  = 1'b0;
    event_code = EV_NONE;
    event_slot = '0;
    for (int k = NUM_EVENT_KINDS - 1; k >= 0; k--) begin
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (event_pending_q[k][s]) begin
          event_any  = 1'b1;
          event_code = EVENT_CODE[k];
          event_slot = SLOT_W'(s);
        end
      end
    end
    for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        event_take[k][s] = event_any && event_code == EVENT_CODE[k] && event_slot == SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
        event_pending_q[k] <= '0;
      end
      retry_regs_event_valid <= 1'b0;
      event_out_slot_q       <= '0;
      event_out_code_q       <= EV_NONE;
    end else begin
      for (int k = 0; k < NUM_EVENT_KINDS; k++) begin
        event_pending_q[k] <= (event_pending_q[k] & ~event_take[k]) | event_raise[k];
      end
      retry_regs_event_valid <= event_any;
      if (event_any) begin
        event_out_slot_q <= event_slot;
        event_out_code_q <= event_code;
      end
    end
  end

  assign retry_regs_event = '{unit: UNIT_RETRY, slot: event_out_slot_q, code: event_out_code_q};

endmodule

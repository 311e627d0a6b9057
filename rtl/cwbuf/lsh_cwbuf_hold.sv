// =============================================================================
// lsh_cwbuf_hold.sv : engine lane wait and bank hold FSM
// =============================================================================

module lsh_cwbuf_hold
  import lsh_pkg::*;
#(
    parameter int NUM_BANKS   = 4,
    parameter int HOLD_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                         lane_hold_valid_s0,
    input logic                         lane_hold_wait_s0,
    input logic [$clog2(NUM_BANKS)-1:0] lane_hold_bank_s0,
    input logic [           SLOT_W-1:0] lane_hold_slot_s0,

    output logic                         hold_arbiter_active_s0,
    output logic [$clog2(NUM_BANKS)-1:0] hold_arbiter_bank_s0,

    output logic              hold_event_illegal,
    output logic [SLOT_W-1:0] hold_event_slot
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int COUNT_W = $clog2(HOLD_CYCLES);

  typedef enum logic [2:0] {
    HOLD_IDLE   = 3'b001,
    HOLD_WAIT   = 3'b010,
    HOLD_ACTIVE = 3'b100
  } hold_state_e;

  typedef logic [COUNT_W-1:0] count_t;

  // ===========================================================================
  // State
  // ===========================================================================

  // A read that has waited HOLD_CYCLES cycles at the head of its lane holds
  // its bank. The read itself stays in the lane's queue, apart from this
  // state, so a fault of the state loses no read. The recovery holds the
  // bank at once for a read still waiting, so that the fault never lengthens
  // the wait past its bound.
  hold_state_e              state_q;
  hold_state_e              state_next;
  logic                     state_illegal;
  count_t                   count_q;
  count_t                   count_next;
  logic        [BANK_W-1:0] bank_q;
  logic        [SLOT_W-1:0] slot_q;

  lsh_fsm_check #(
      .WIDTH($bits(hold_state_e))
  ) u_state_check (
      .state  (state_q),
      .illegal(state_illegal)
  );

  always_comb begin
    state_next = state_q;
    count_next = count_q;
    if (state_illegal) begin
      state_next = lane_hold_wait_s0 ? HOLD_ACTIVE : HOLD_IDLE;
    end else begin
      unique case (state_q)
        HOLD_IDLE: begin
          if (lane_hold_wait_s0) begin
            state_next = HOLD_WAIT;
            count_next = count_t'(1);
          end
        end
        HOLD_WAIT: begin
          if (!lane_hold_wait_s0) begin
            state_next = HOLD_IDLE;
          end else if (count_q == count_t'(HOLD_CYCLES - 1)) begin
            state_next = HOLD_ACTIVE;
          end else begin
            count_next = count_q + 1'b1;
          end
        end
        HOLD_ACTIVE: begin
          if (!lane_hold_wait_s0) begin
            state_next = HOLD_IDLE;
          end
        end
        default: state_next = HOLD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HOLD_IDLE;
      count_q <= '0;
      bank_q  <= '0;
      slot_q  <= '0;
    end else begin
      state_q <= state_next;
      count_q <= count_next;
      if (lane_hold_wait_s0) begin
        bank_q <= lane_hold_bank_s0;
      end
      if (lane_hold_valid_s0) begin
        slot_q <= lane_hold_slot_s0;
      end
    end
  end

  // Only flops feed the hold, to keep the engine request out of the
  // assembler's ready path. An illegal state also holds the last waiting
  // bank for its one cycle. Otherwise an assembler read let in then would
  // add a write behind the hold and could push a held read past its bound.
  assign hold_arbiter_active_s0 = (state_q == HOLD_ACTIVE) || state_illegal;
  assign hold_arbiter_bank_s0 = bank_q;

  // The fault names the slot of the lane's last read, which is the read in
  // hand when one was waiting.
  assign hold_event_illegal = state_illegal;
  assign hold_event_slot = slot_q;

endmodule

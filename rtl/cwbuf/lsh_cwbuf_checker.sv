// =============================================================================
// lsh_cwbuf_checker.sv : codeword buffer assertions
// =============================================================================

// A checker takes every port of its module by name, and not every bit is checked.
/* verilator lint_off UNUSEDSIGNAL */
// The reset that disables the properties also resets the counters below.
/* verilator lint_off SYNCASYNCNET */
module lsh_cwbuf_checker
  import lsh_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES,
    /* verilator lint_on VARHIDDEN */
    parameter int ENGINE_WAIT_MAX = 12,
    parameter int NUM_BANKS = 4,
    localparam int NUM_PORTS = NUM_ENGINES + 2
) (
    input logic clk,
    input logic rst_n,

    input logic         assembler_cwbuf_req_valid,
    input logic         cwbuf_assembler_req_ready,
    input lsh_buf_req_t assembler_cwbuf_req,
    input logic         assembler_cwbuf_wr_valid,
    input lsh_buf_req_t assembler_cwbuf_wr,
    input logic         assembler_cwbuf_wr_poison,
    input logic         cwbuf_assembler_rsp_valid,
    input lsh_buf_rsp_t cwbuf_assembler_rsp,

    input logic         engine_cwbuf_req_valid[NUM_ENGINES],
    input logic         cwbuf_engine_req_ready[NUM_ENGINES],
    input lsh_buf_req_t engine_cwbuf_req      [NUM_ENGINES],
    input logic         cwbuf_engine_rsp_valid[NUM_ENGINES],
    input lsh_buf_rsp_t cwbuf_engine_rsp      [NUM_ENGINES],

    input logic              bf_cwbuf_req_valid,
    input logic              cwbuf_bf_req_ready,
    input lsh_buf_req_t      bf_cwbuf_req,
    input logic              cwbuf_bf_rsp_valid,
    input lsh_buf_hard_rsp_t cwbuf_bf_rsp,

    input logic       cwbuf_regs_event_valid,
    input lsh_event_t cwbuf_regs_event,

    input logic [NUM_BANKS-1:0] bank_hold_s0,
    input logic                 port_valid_s0      [  NUM_PORTS],
    input logic [   SLOT_W-1:0] port_slot_s0       [  NUM_PORTS],
    input logic [    ROW_W-1:0] port_row_s0        [  NUM_PORTS],
    input logic [          1:0] port_bank_s0       [  NUM_PORTS],
    input logic                 port_grant_s0      [  NUM_PORTS],
    input logic [          1:0] write_bank_s0,
    input logic                 engine_hold_illegal[NUM_ENGINES]
);

  localparam int RSP_LATENCY = 3;
  localparam int WRITE_LAG = 3;

  // An engine read that meets a free bank and an empty queue is granted at
  // once. A read that enters behind another waits out the head's wait and
  // then its own, so it returns within two waits of the queue head.
  localparam int ENGINE_RSP_MIN = RSP_LATENCY;
  localparam int ENGINE_RSP_MAX = RSP_LATENCY + 1 + 2 * ENGINE_WAIT_MAX;

  // ===========================================================================
  // Assembler lanes
  // ===========================================================================

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && !cwbuf_assembler_req_ready
    |=> assembler_cwbuf_req_valid && $stable(
      assembler_cwbuf_req
  ));

  a_read_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid |-> !assembler_cwbuf_req.write);

  a_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid |-> int'(assembler_cwbuf_req.row) < BASE_COLS);

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid |-> int'(assembler_cwbuf_wr.row) < BASE_COLS);

  a_write_poison_known :
  assert property (@(posedge clk) disable iff (!rst_n) assembler_cwbuf_wr_valid |-> !$isunknown(
      assembler_cwbuf_wr_poison
  ));

  a_read_yields_to_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid && assembler_cwbuf_req_valid
    && (assembler_cwbuf_wr.row[1:0] == assembler_cwbuf_req.row[1:0])
    |-> !cwbuf_assembler_req_ready);

  a_read_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && cwbuf_assembler_req_ready
    |-> !bank_hold_s0[assembler_cwbuf_req.row[1:0]]);

  // A write takes only a row that the read lane showed ready three cycles
  // before, as a merge read or a plain write. The engine wait bound below
  // rests on this rule.
  logic [WRITE_LAG-1:0]            lane_ready_q;
  logic [WRITE_LAG-1:0][ROW_W-1:0] lane_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ready_q <= '0;
      lane_row_q   <= '0;
    end else begin
      lane_ready_q <= {lane_ready_q[WRITE_LAG-2:0], cwbuf_assembler_req_ready};
      lane_row_q   <= {lane_row_q[WRITE_LAG-2:0], assembler_cwbuf_req.row};
    end
  end

  a_write_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_wr_valid
    |-> lane_ready_q[WRITE_LAG-1] && (lane_row_q[WRITE_LAG-1] == assembler_cwbuf_wr.row));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    assembler_cwbuf_req_valid && cwbuf_assembler_req_ready
    |-> ##RSP_LATENCY cwbuf_assembler_rsp_valid);

  a_read_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) cwbuf_assembler_rsp_valid |-> $past(
      assembler_cwbuf_req_valid && cwbuf_assembler_req_ready, RSP_LATENCY
  ));

  // ===========================================================================
  // Engine lanes
  // ===========================================================================

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic         engine_valid;
    logic         engine_ready;
    lsh_buf_req_t engine_req;
    logic         engine_rsp_valid;

    // Copies of the array elements, because the simulator cannot sample an
    // element of an unpacked port array in $past.
    assign engine_valid     = engine_cwbuf_req_valid[engine];
    assign engine_ready     = cwbuf_engine_req_ready[engine];
    assign engine_req       = engine_cwbuf_req[engine];
    assign engine_rsp_valid = cwbuf_engine_rsp_valid[engine];

    // Registered copies, because the simulator mixes up $stable and $past of
    // signals declared inside a generate loop.
    logic         engine_wait_q;
    logic         engine_ready_q;
    logic         engine_accept_q;
    lsh_buf_req_t engine_req_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        engine_wait_q   <= 1'b0;
        engine_ready_q  <= 1'b1;
        engine_accept_q <= 1'b0;
        engine_req_q    <= '0;
      end else begin
        engine_wait_q   <= engine_valid && !engine_ready;
        engine_ready_q  <= engine_ready;
        engine_accept_q <= engine_valid && engine_ready;
        engine_req_q    <= engine_req;
      end
    end

    // Reads accepted up to each of the last cycles, newest first, against
    // the responses given, so that response n belongs to accepted read n.
    int unsigned engine_accepts_q[ENGINE_RSP_MAX];
    int unsigned engine_responses_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int age = 0; age < ENGINE_RSP_MAX; age++) begin
          engine_accepts_q[age] <= 0;
        end
        engine_responses_q <= 0;
      end else begin
        engine_accepts_q[0] <= engine_accepts_q[0] + ((engine_valid && engine_ready) ? 1 : 0);
        for (int age = 1; age < ENGINE_RSP_MAX; age++) begin
          engine_accepts_q[age] <= engine_accepts_q[age-1];
        end
        engine_responses_q <= engine_responses_q + (engine_rsp_valid ? 1 : 0);
      end
    end

    a_engine_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_wait_q |-> engine_valid && (engine_req == engine_req_q));

    a_engine_is_read :
    assert property (@(posedge clk) disable iff (!rst_n) engine_valid |-> !engine_req.write);

    a_engine_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_valid |-> int'(engine_req.row) < BASE_COLS);

    a_engine_rsp_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_rsp_valid |-> engine_accepts_q[ENGINE_RSP_MIN-1] > engine_responses_q);

    a_engine_rsp_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_accepts_q[ENGINE_RSP_MAX-1] <= engine_responses_q + (engine_rsp_valid ? 1 : 0));

    // Ready is taken from the lane's queue alone, so it only falls in the
    // cycle after the lane accepted a read.
    a_engine_ready_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
      !engine_ready |-> engine_accept_q || !engine_ready_q);

    // The head of a queue that has waited eight cycles holds its bank, the
    // assembler's writes to it stop three cycles later and the other engine
    // can go first once, so the head is granted within twelve cycles. Ready
    // is low only while the queue is full, and its head was already waiting
    // in the cycle before, so a wait at the port ends within twelve cycles
    // as well.
    a_engine_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
      (engine_valid && !engine_ready) [* ENGINE_WAIT_MAX]
      |=> engine_ready);
  end

  // ===========================================================================
  // First-pass lane
  // ===========================================================================

  localparam int FIRST_PORT = NUM_ENGINES + 1;
  localparam int FIRST_DEPTH = 2;
  localparam int FIRST_TRACK = 4;

  logic              first_valid;
  logic              first_grant;
  logic [SLOT_W-1:0] first_grant_slot;
  logic [ ROW_W-1:0] first_grant_row;
  logic [       1:0] first_bank;
  logic              first_bank_asked;

  // Copies of the array elements, for the same reason as on the engine lanes
  assign first_valid      = port_valid_s0[FIRST_PORT];
  assign first_grant      = port_grant_s0[FIRST_PORT];
  assign first_grant_slot = port_slot_s0[FIRST_PORT];
  assign first_grant_row  = port_row_s0[FIRST_PORT];
  assign first_bank       = port_bank_s0[FIRST_PORT];

  // Another lane asks for the bank when its request is valid, granted or not
  always_comb begin
    first_bank_asked = assembler_cwbuf_wr_valid && (write_bank_s0 == first_bank);
    for (int port = 0; port < FIRST_PORT; port++) begin
      if (port_valid_s0[port] && (port_bank_s0[port] == first_bank)) begin
        first_bank_asked = 1'b1;
      end
    end
  end

  logic         first_wait_q;
  logic         first_ready_q;
  logic         first_accept_q;
  lsh_buf_req_t first_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_q   <= 1'b0;
      first_ready_q  <= 1'b1;
      first_accept_q <= 1'b0;
      first_req_q    <= '0;
    end else begin
      first_wait_q   <= bf_cwbuf_req_valid && !cwbuf_bf_req_ready;
      first_ready_q  <= cwbuf_bf_req_ready;
      first_accept_q <= bf_cwbuf_req_valid && cwbuf_bf_req_ready;
      first_req_q    <= bf_cwbuf_req;
    end
  end

  // Reads accepted and not yet granted, oldest first. A read may be accepted
  // and granted in the same cycle.
  logic        [SLOT_W-1:0] first_track_slot_q  [FIRST_TRACK];
  logic        [ ROW_W-1:0] first_track_row_q   [FIRST_TRACK];
  int unsigned              first_track_count_q;
  logic        [SLOT_W-1:0] first_oldest_slot;
  logic        [ ROW_W-1:0] first_oldest_row;
  logic                     first_oldest_valid;

  always_comb begin
    first_oldest_valid = (first_track_count_q != 0) || (bf_cwbuf_req_valid && cwbuf_bf_req_ready);
    first_oldest_slot  = bf_cwbuf_req.slot;
    first_oldest_row   = bf_cwbuf_req.row;
    if (first_track_count_q != 0) begin
      first_oldest_slot = first_track_slot_q[0];
      first_oldest_row  = first_track_row_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_track_count_q <= 0;
      for (int entry = 0; entry < FIRST_TRACK; entry++) begin
        first_track_slot_q[entry] <= '0;
        first_track_row_q[entry]  <= '0;
      end
    end else begin
      automatic int unsigned count = first_track_count_q;
      automatic logic [SLOT_W-1:0] slots[FIRST_TRACK] = first_track_slot_q;
      automatic logic [ROW_W-1:0] rows[FIRST_TRACK] = first_track_row_q;
      if (bf_cwbuf_req_valid && cwbuf_bf_req_ready && (count < FIRST_TRACK)) begin
        slots[count] = bf_cwbuf_req.slot;
        rows[count]  = bf_cwbuf_req.row;
        count++;
      end
      if (first_grant && (count > 0)) begin
        for (int entry = 0; entry < FIRST_TRACK - 1; entry++) begin
          slots[entry] = slots[entry+1];
          rows[entry]  = rows[entry+1];
        end
        count--;
      end
      first_track_count_q <= count;
      first_track_slot_q  <= slots;
      first_track_row_q   <= rows;
    end
  end

  a_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_wait_q |-> bf_cwbuf_req_valid && (bf_cwbuf_req == first_req_q));

  a_first_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) bf_cwbuf_req_valid |-> !bf_cwbuf_req.write);

  a_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    bf_cwbuf_req_valid |-> int'(bf_cwbuf_req.row) < BASE_COLS);

  a_first_ready_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cwbuf_bf_req_ready |-> first_accept_q || !first_ready_q);

  // The lane takes only a bank that no other lane asks for in the cycle, so
  // it never delays the assembler or an engine.
  a_first_yields :
  assert property (@(posedge clk) disable iff (!rst_n) first_grant |-> !first_bank_asked);

  a_first_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_valid && !first_bank_asked |-> first_grant);

  // Every accepted read is granted once, oldest first, and every grant gives
  // one response three cycles later.
  a_first_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_grant |-> first_oldest_valid && (first_grant_slot == first_oldest_slot)
                    && (first_grant_row == first_oldest_row));

  a_first_waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) first_track_count_q <= FIRST_DEPTH);

  a_first_queue_head :
  assert property (@(posedge clk) disable iff (!rst_n) (first_track_count_q != 0) |-> first_valid);

  a_first_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_grant |-> ##RSP_LATENCY cwbuf_bf_rsp_valid);

  a_first_rsp_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) cwbuf_bf_rsp_valid |-> $past(
      first_grant, RSP_LATENCY
  ));

  c_first_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) first_valid && !first_grant);

  // ===========================================================================
  // Events
  // ===========================================================================

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    cwbuf_regs_event_valid
    |-> (cwbuf_regs_event.unit == UNIT_CWBUF)
        && ((cwbuf_regs_event.code == EV_BUF_PARITY) || (cwbuf_regs_event.code == EV_FSM_ILLEGAL)));

  // Event count bound
  int unsigned parity_error_count;
  int unsigned parity_event_count;
  int unsigned illegal_count;
  int unsigned illegal_event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_count  <= 0;
      parity_event_count  <= 0;
      illegal_count       <= 0;
      illegal_event_count <= 0;
    end else begin
      automatic int unsigned errors = 0;
      automatic int unsigned illegal = 0;
      if (cwbuf_assembler_rsp_valid && cwbuf_assembler_rsp.parity_error) begin
        errors++;
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (cwbuf_engine_rsp_valid[engine] && cwbuf_engine_rsp[engine].parity_error) begin
          errors++;
        end
        if (engine_hold_illegal[engine]) begin
          illegal++;
        end
      end
      if (cwbuf_bf_rsp_valid && cwbuf_bf_rsp.parity_error) begin
        errors++;
      end
      parity_error_count <= parity_error_count + errors;
      illegal_count <= illegal_count + illegal;
      if (cwbuf_regs_event_valid && (cwbuf_regs_event.code == EV_BUF_PARITY)) begin
        parity_event_count <= parity_event_count + 1;
      end
      if (cwbuf_regs_event_valid && (cwbuf_regs_event.code == EV_FSM_ILLEGAL)) begin
        illegal_event_count <= illegal_event_count + 1;
      end
    end
  end

  a_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    cwbuf_regs_event_valid && (cwbuf_regs_event.code == EV_BUF_PARITY)
    |-> parity_event_count < parity_error_count);

  a_event_illegal_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    cwbuf_regs_event_valid && (cwbuf_regs_event.code == EV_FSM_ILLEGAL)
    |-> illegal_event_count < illegal_count);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

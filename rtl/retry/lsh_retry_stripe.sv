// =============================================================================
// lsh_retry_stripe.sv : stripe maps, map check and accumulator grant
// =============================================================================

module lsh_retry_stripe
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table writes
    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,

    // Map check
    input  logic                      check_valid,
    input  logic [        SLOT_W-1:0] check_slot,
    input  logic                      check_bank,
    input  logic [  STRIPE_MAP_W-1:0] check_map,
    input  logic [               3:0] check_channel,
    input  logic [               3:0] check_die,
    output logic                      check_done_valid,
    output logic [        SLOT_W-1:0] check_done_slot,
    output logic                      check_done_usable,
    output logic [STRIPE_ENTRIES-1:0] check_done_members,
    output logic                      check_done_even,

    // Entry read
    input  logic                                   entry_bank,
    input  logic              [  STRIPE_MAP_W-1:0] entry_map,
    input  logic              [STRIPE_ENTRY_W-1:0] entry_index,
    output lsh_stripe_entry_t                      entry,

    // Accumulator grant
    input  logic [NUM_SLOTS-1:0]              wait_mask,
    input  logic [NUM_SLOTS-1:0][QUEUE_W-1:0] slot_queue,
    output logic                              grant_valid,
    output logic [   SLOT_W-1:0]              grant_slot,
    input  logic                              grant_take
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int CHECK_LATENCY = 2;
  localparam int GRANT_LATENCY = 3;
  localparam int NUM_BANKS = 2;
  localparam int STRIPE_INDEX_W = STRIPE_MAP_W + STRIPE_ENTRY_W;
  localparam int STRIPE_DATA_W = $bits(lsh_stripe_entry_t);
  localparam int PICK_N = (NUM_QUEUES > NUM_SLOTS) ? NUM_QUEUES : NUM_SLOTS;
  localparam int PICK_W = $clog2(PICK_N);

  typedef lsh_stripe_entry_t [STRIPE_ENTRIES-1:0] stripe_map_t;

  // ===========================================================================
  // Stripe maps, both banks
  // ===========================================================================

  stripe_map_t                            map_q           [NUM_BANKS][NUM_STRIPE_MAPS];
  logic                                   map_write;
  logic              [  STRIPE_MAP_W-1:0] map_write_map;
  logic              [STRIPE_ENTRY_W-1:0] map_write_entry;
  lsh_stripe_entry_t                      map_write_data;

  assign map_write = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_STRIPE);
  assign {map_write_map, map_write_entry} = regs_all_tbl_wr.index[STRIPE_INDEX_W-1:0];
  assign map_write_data = lsh_stripe_entry_t'(regs_all_tbl_wr.data[STRIPE_DATA_W-1:0]);

  always_ff @(posedge clk) begin
    if (map_write) begin
      map_q[regs_all_tbl_wr.bank][map_write_map][map_write_entry] <= map_write_data;
    end
  end

  assign entry = map_q[entry_bank][entry_map][entry_index];

  // ===========================================================================
  // Map check, stage 1: the map of the request cycle
  // ===========================================================================

  logic                     valid_check_q1;
  logic        [SLOT_W-1:0] slot_check_q1;
  stripe_map_t              map_check_q1;
  logic        [       3:0] channel_check_q1;
  logic        [       3:0] die_check_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_check_q1 <= 1'b0;
    end else begin
      valid_check_q1 <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      slot_check_q1    <= check_slot;
      map_check_q1     <= map_q[check_bank][check_map];
      channel_check_q1 <= check_channel;
      die_check_q1     <= check_die;
    end
  end

  // ===========================================================================
  // Map check, stage 2: the rules
  // ===========================================================================

  logic [STRIPE_ENTRIES-1:0] entry_valid;
  logic [STRIPE_ENTRIES-1:0] entry_parity;
  logic [STRIPE_ENTRIES-1:0] entry_data;
  logic [STRIPE_ENTRIES-1:0] entry_own;
  logic                      pair_repeated;
  logic                      parity_single;
  logic                      own_is_data;
  logic                      other_data;

  always_comb begin
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      entry_valid[e] = map_check_q1[e].valid;
      entry_parity[e] = map_check_q1[e].valid && map_check_q1[e].parity;
      entry_data[e] = map_check_q1[e].valid && !map_check_q1[e].parity;

      entry_own[e] = map_check_q1[e].valid && (map_check_q1[e].channel == channel_check_q1) &&
          (map_check_q1[e].die == die_check_q1);
    end
  end

  // Pairs of valid entries naming one die
  always_comb begin
    pair_repeated = 1'b0;
    for (int i = 0; i < STRIPE_ENTRIES; i++) begin
      for (int j = i + 1; j < STRIPE_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] &&
            (map_check_q1[i].channel == map_check_q1[j].channel) &&
            (map_check_q1[i].die == map_check_q1[j].die)) begin
          pair_repeated = 1'b1;
        end
      end
    end
  end

  assign parity_single = (entry_parity != '0) && ((entry_parity & (entry_parity - 1'b1)) == '0);
  assign own_is_data = |(entry_own & entry_data);
  assign other_data = |(entry_data & ~entry_own);

  // ===========================================================================
  // Map check, answer
  // ===========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic                      usable;
    logic [STRIPE_ENTRIES-1:0] members;
    logic                      even;
  } check_answer_t;

  logic          answer_valid[CHECK_LATENCY];
  check_answer_t answer      [CHECK_LATENCY];

  assign answer_valid[0]   = valid_check_q1;
  assign answer[0].slot    = slot_check_q1;
  assign answer[0].usable  = !pair_repeated && parity_single && own_is_data && other_data;
  assign answer[0].members = entry_valid & ~entry_own;
  assign answer[0].even    = !(^entry_data);

  for (genvar k = 1; k < CHECK_LATENCY; k++) begin : g_answer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answer_valid[k] <= 1'b0;
      end else begin
        answer_valid[k] <= answer_valid[k-1];
      end
    end

    always_ff @(posedge clk) begin
      if (answer_valid[k-1]) begin
        answer[k] <= answer[k-1];
      end
    end
  end

  assign check_done_valid   = answer_valid[CHECK_LATENCY-1];
  assign check_done_slot    = answer[CHECK_LATENCY-1].slot;
  assign check_done_usable  = answer[CHECK_LATENCY-1].usable;
  assign check_done_members = answer[CHECK_LATENCY-1].members;
  assign check_done_even    = answer[CHECK_LATENCY-1].even;

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================

  // The lowest request above last, or the lowest request when none is above.
  function automatic logic [PICK_W-1:0] pick_after(input logic [PICK_N-1:0] request,
                                                   input logic [PICK_W-1:0] last);
    logic [PICK_N-1:0] above;
    logic [PICK_W-1:0] index_above;
    logic [PICK_W-1:0] index_any;
    for (int i = 0; i < PICK_N; i++) begin
      above[i] = request[i] && (i > int'(last));
    end
    index_above = '0;
    index_any   = '0;
    for (int i = PICK_N - 1; i >= 0; i--) begin
      if (above[i]) index_above = PICK_W'(i);
      if (request[i]) index_any = PICK_W'(i);
    end
    return (above != '0) ? index_above : index_any;
  endfunction

  // ===========================================================================
  // Grant, stage 1: waiting slots
  // ===========================================================================

  logic [NUM_SLOTS-1:0]              wait_grant_q1;
  logic [NUM_SLOTS-1:0][QUEUE_W-1:0] queue_grant_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_grant_q1 <= '0;
    end else begin
      wait_grant_q1 <= wait_mask;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_queue
    always_ff @(posedge clk) begin
      if (wait_mask[s]) begin
        queue_grant_q1[s] <= slot_queue[s];
      end
    end
  end

  // ===========================================================================
  // Grant, stage 2: queue after the queue granted last
  // ===========================================================================

  logic [   QUEUE_W-1:0]             last_queue_q;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] last_slot_q;
  logic [NUM_QUEUES-1:0]             queue_waiting;
  logic [   QUEUE_W-1:0]             queue_pick;
  logic [ NUM_SLOTS-1:0]             queue_pick_slots;

  always_comb begin
    queue_waiting = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (wait_grant_q1[s]) queue_waiting[queue_grant_q1[s]] = 1'b1;
    end
  end

  assign queue_pick = QUEUE_W'(pick_after(PICK_N'(queue_waiting), PICK_W'(last_queue_q)));

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      queue_pick_slots[s] = wait_grant_q1[s] && (queue_grant_q1[s] == queue_pick);
    end
  end

  logic                 valid_grant_q2;
  logic [  QUEUE_W-1:0] queue_grant_q2;
  logic [NUM_SLOTS-1:0] slots_grant_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_grant_q2 <= 1'b0;
    end else begin
      valid_grant_q2 <= (queue_waiting != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_waiting != '0) begin
      queue_grant_q2 <= queue_pick;
      slots_grant_q2 <= queue_pick_slots;
    end
  end

  // ===========================================================================
  // Grant, stage 3: slot after the slot granted last in that queue
  // ===========================================================================

  logic [ SLOT_W-1:0] slot_last;
  logic [ SLOT_W-1:0] slot_pick;
  logic               valid_grant_q3;
  logic [QUEUE_W-1:0] queue_grant_q3;
  logic [ SLOT_W-1:0] slot_grant_q3;

  assign slot_last = last_slot_q[queue_grant_q2];
  assign slot_pick = SLOT_W'(pick_after(PICK_N'(slots_grant_q2), PICK_W'(slot_last)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_grant_q3 <= 1'b0;
    end else begin
      valid_grant_q3 <= valid_grant_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_grant_q2) begin
      queue_grant_q3 <= queue_grant_q2;
      slot_grant_q3  <= slot_pick;
    end
  end

  // ===========================================================================
  // Grant and pointers
  // ===========================================================================

  logic [GRANT_LATENCY-2:0] take_history_q;
  logic                     take;

  // The stages hold picks made with the old pointers for two cycles after a
  // take, so the grant is hidden until the pick with the new pointers shows.
  assign grant_valid = valid_grant_q3 && wait_mask[slot_grant_q3] && (take_history_q == '0);
  assign grant_slot  = slot_grant_q3;
  assign take        = grant_valid && grant_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q <= '0;
    end else begin
      take_history_q <= {take_history_q[GRANT_LATENCY-3:0], take};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_queue_q <= QUEUE_W'(NUM_QUEUES - 1);
      last_slot_q  <= {NUM_QUEUES{SLOT_W'(NUM_SLOTS - 1)}};
    end else if (take) begin
      last_queue_q                <= queue_grant_q3;
      last_slot_q[queue_grant_q3] <= slot_grant_q3;
    end
  end

endmodule

// =============================================================================
// lsh_sched_revoke.sv : decode-end re-check of loaded jobs
// =============================================================================

module lsh_sched_revoke
  import lsh_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Reduced-build size override
    parameter  int NUM_ENGINES  = lsh_pkg::NUM_ENGINES,
    /* verilator lint_on VARHIDDEN */
    localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Queue and engine state from the arbiter
    input logic [NUM_QUEUES-1:0] eligible,
    input logic [NUM_QUEUES-1:0] refunded_eligible,
    input logic                  active_valid     [NUM_ENGINES],
    input logic [   QUEUE_W-1:0] active_queue     [NUM_ENGINES],
    input logic                  loaded_valid     [NUM_ENGINES],
    input logic [   QUEUE_W-1:0] loaded_queue     [NUM_ENGINES],
    input logic [    SLOT_W-1:0] loaded_slot      [NUM_ENGINES],
    input logic                  loaded_cross     [NUM_ENGINES],
    input logic                  start_valid      [NUM_ENGINES],
    input logic [   QUEUE_W-1:0] start_queue      [NUM_ENGINES],
    input logic                  dispatch_fire,

    // Loaded jobs that a stop met on their way to the engine
    input logic stop_revoke_request[NUM_ENGINES],

    // Engines
    input  logic               engine_sched_end_valid       [NUM_ENGINES],
    input  logic [CYCLE_W-1:0] engine_sched_end_cycles      [NUM_ENGINES],
    output logic               sched_engine_revoke_valid    [NUM_ENGINES],
    input  logic               engine_sched_revoke_ack_valid[NUM_ENGINES],
    input  logic               engine_sched_revoke_ack_hit  [NUM_ENGINES],

    // Stops from the retry sequencer
    input logic              retry_sched_stop_valid,
    input logic [SLOT_W-1:0] retry_sched_stop_slot,

    // Outcome
    output logic               revoke_wait,
    output logic               revoke_for_stop,
    output logic               revoke_hit_valid     [NUM_ENGINES],
    output logic               revoke_restore_valid,
    output logic [QUEUE_W-1:0] revoke_restore_queue,
    output logic [ SLOT_W-1:0] revoke_restore_slot,
    output logic               revoke_restore_cancel,
    output logic               force_valid,
    output logic [QUEUE_W-1:0] force_queue
);

  // ===========================================================================
  // Order of the last decode starts
  // ===========================================================================

  // Row q holds the queues whose last decode started before that of queue q.
  // Queues that never started sit before every queue that has.
  logic [NUM_QUEUES-1:0] started_before_q   [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] started_before_next[NUM_QUEUES];
  logic                  order_update;

  // Starts in one cycle are ordered by engine, so the last engine counts as
  // the newest.
  always_comb begin
    order_update = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      started_before_next[q] = started_before_q[q];
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (start_valid[e]) begin
        order_update = 1'b1;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          started_before_next[q][start_queue[e]] = 1'b0;
        end
        started_before_next[start_queue[e]] = ~(NUM_QUEUES'(1) << start_queue[e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        started_before_q[q] <= '0;
      end
    end else if (order_update) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        started_before_q[q] <= started_before_next[q];
      end
    end
  end

  // ===========================================================================
  // Re-check, one cycle ahead of the decode end
  // ===========================================================================

  // The decision is registered so that the revoke reaches the engine in the
  // cycle of its end pulse, before the loaded job can start.
  logic [NUM_ENGINES-1:0] want_q;
  logic [    QUEUE_W-1:0] target_q[NUM_ENGINES];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_check
    logic [NUM_QUEUES-1:0] held_elsewhere;
    logic [NUM_QUEUES-1:0] ending_queue;
    logic                  revocable;
    logic [NUM_QUEUES-1:0] candidate;
    logic [NUM_QUEUES-1:0] oldest;
    logic [   QUEUE_W-1:0] target;

    always_comb begin
      held_elsewhere = '0;
      for (int other = 0; other < NUM_ENGINES; other++) begin
        if (other != e && active_valid[other]) begin
          held_elsewhere[active_queue[other]] = 1'b1;
        end
        if (other != e && loaded_valid[other]) begin
          held_elsewhere[loaded_queue[other]] = 1'b1;
        end
      end
    end

    // Only a job loaded behind a decode of its own queue, or loaded across
    // from a queue decoding on another engine, can be revoked, and only for
    // a queue with no job on another engine. A job that already waited
    // behind another queue would otherwise wait twice, and a queue that
    // holds an engine gains no latency from a second one. The queue whose
    // decode ends is no candidate, so a job loaded across is never revoked
    // for the queue it displaced.
    assign revocable = active_queue[e] == loaded_queue[e] || loaded_cross[e];
    assign ending_queue = NUM_QUEUES'(1) << active_queue[e];
    assign candidate = refunded_eligible & started_before_q[loaded_queue[e]] & ~held_elsewhere
        & ~ending_queue;

    always_comb begin
      target = '0;
      for (int c = NUM_QUEUES - 1; c >= 0; c--) begin
        oldest[c] = candidate[c] && ((candidate & started_before_q[c]) == '0);
        if (oldest[c]) begin
          target = QUEUE_W'(c);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        want_q[e]   <= 1'b0;
        target_q[e] <= '0;
      end else begin
        want_q[e] <= active_valid[e] && loaded_valid[e] && revocable && (candidate != '0);
        if (candidate != '0) begin
          target_q[e] <= target;
        end
      end
    end
  end

  // ===========================================================================
  // Revoke pulse, one in flight
  // ===========================================================================

  logic [ NUM_ENGINES-1:0] revoke_fire;
  logic                    revoke_any;
  logic [ENGINE_IDX_W-1:0] revoke_engine;
  logic                    end_revoke_any;

  // A revoke at a decode end has to reach the engine in the end cycle, so a
  // revoke for a stop waits for a cycle that none of them uses.
  always_comb begin
    revoke_any    = 1'b0;
    revoke_engine = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      revoke_fire[e] = !revoke_any && !revoke_wait && want_q[e] && engine_sched_end_valid[e]
          && engine_sched_end_cycles[e] != '0 && active_valid[e] && loaded_valid[e];
      if (revoke_fire[e]) begin
        revoke_any    = 1'b1;
        revoke_engine = ENGINE_IDX_W'(e);
      end
    end
    end_revoke_any = revoke_any;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!revoke_any && !revoke_wait && stop_revoke_request[e] && loaded_valid[e]) begin
        revoke_fire[e] = 1'b1;
        revoke_any     = 1'b1;
        revoke_engine  = ENGINE_IDX_W'(e);
      end
    end
  end

  assign revoke_for_stop = revoke_any && !end_revoke_any;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_pulse
    assign sched_engine_revoke_valid[e] = revoke_fire[e];
  end

  // ===========================================================================
  // Revoke answer
  // ===========================================================================

  logic [NUM_ENGINES-1:0] wait_q;
  logic [    QUEUE_W-1:0] held_queue_q;
  logic [     SLOT_W-1:0] held_slot_q;
  logic [    QUEUE_W-1:0] held_target_q;
  logic                   held_stop_q;
  logic                   held_force_q;
  logic                   hit_any;

  // A stop that meets the revoke is dropped by the engine, so it is kept
  // here and marks the restored entry instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= '0;
      held_queue_q  <= '0;
      held_slot_q   <= '0;
      held_target_q <= '0;
      held_stop_q   <= 1'b0;
      held_force_q  <= 1'b0;
    end else begin
      wait_q <= revoke_fire;
      if (revoke_any) begin
        held_queue_q <= loaded_queue[revoke_engine];
        held_slot_q <= loaded_slot[revoke_engine];
        held_target_q <= target_q[revoke_engine];
        held_stop_q   <= stop_revoke_request[revoke_engine] || (retry_sched_stop_valid
            && retry_sched_stop_slot == loaded_slot[revoke_engine]);
        held_force_q <= end_revoke_any;
      end
    end
  end

  assign revoke_wait = wait_q != '0;

  always_comb begin
    hit_any = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      revoke_hit_valid[e] = wait_q[e] && engine_sched_revoke_ack_valid[e]
          && engine_sched_revoke_ack_hit[e];
      hit_any = hit_any || revoke_hit_valid[e];
    end
  end

  assign revoke_restore_valid = hit_any;
  assign revoke_restore_queue = held_queue_q;
  assign revoke_restore_slot = held_slot_q;
  assign revoke_restore_cancel = held_stop_q
      || (retry_sched_stop_valid && retry_sched_stop_slot == held_slot_q);

  // ===========================================================================
  // Next pick goes to the queue the revoke was for
  // ===========================================================================

  logic               force_valid_q;
  logic [QUEUE_W-1:0] force_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_valid_q <= 1'b0;
      force_queue_q <= '0;
    end else begin
      if (hit_any && held_force_q) begin
        force_valid_q <= 1'b1;
        force_queue_q <= held_target_q;
      end else if (dispatch_fire || !eligible[force_queue_q]) begin
        force_valid_q <= 1'b0;
      end
    end
  end

  assign force_valid = force_valid_q;
  assign force_queue = force_queue_q;

endmodule

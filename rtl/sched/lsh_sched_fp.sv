// =============================================================================
// lsh_sched_fp.sv : first-pass ready lists and dispatch
// =============================================================================

module lsh_sched_fp
  import lsh_pkg::*;
#(
    localparam int HELD_W   = 2,
    localparam int CREDIT_W = 8 + 16
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                       regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                regs_all_tbl_wr,
    input logic                       regs_all_active_bank,
    input logic        [CREDIT_W-1:0] queue_credit         [NUM_QUEUES],
    input logic        [CREDIT_W-1:0] queue_credit_max,

    // Ready messages of first-pass jobs
    input logic                      push_valid,
    input lsh_job_ctx_t              push_ctx,
    input logic                      retry_sched_stop_valid,
    input logic         [SLOT_W-1:0] retry_sched_stop_slot,
    input logic                      retry_sched_release_valid,
    input logic         [SLOT_W-1:0] retry_sched_release_slot,

    // Drop of a stopped entry, when the min-sum lists leave the port free
    input  logic              drop_blocked,
    output logic              drop_valid,
    output logic [SLOT_W-1:0] drop_slot,

    // First-pass engine
    output logic                       sched_bf_dispatch_valid,
    input  logic                       bf_sched_dispatch_ready,
    output lsh_job_ctx_t               sched_bf_dispatch,
    output logic                       sched_bf_dispatch_stop,
    input  logic                       bf_sched_start_valid,
    input  logic                       bf_sched_end_valid,
    input  logic         [CYCLE_W-1:0] bf_sched_end_cycles,
    input  lsh_jid_t                   bf_sched_end_jid,

    // Lists, for the checkers
    output logic [NUM_QUEUES-1:0] fp_listed,
    output logic [    HELD_W-1:0] fp_held_count
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int CTX_W = $bits(lsh_job_ctx_t);

  // ===========================================================================
  // Ready lists
  // ===========================================================================

  logic [    SLOT_W-1:0] list_next_q   [ NUM_SLOTS];
  logic [    SLOT_W-1:0] list_head_q   [NUM_QUEUES];
  logic [    SLOT_W-1:0] list_tail_q   [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] list_valid_q;
  logic [ NUM_SLOTS-1:0] on_list_q;
  logic [ NUM_SLOTS-1:0] cancelled_q;
  logic [ NUM_SLOTS-1:0] sent_q;

  logic                  push_front;
  logic [   QUEUE_W-1:0] push_queue;
  logic [    SLOT_W-1:0] push_slot;
  logic                  pop_valid;
  logic [   QUEUE_W-1:0] pop_queue;
  logic [    SLOT_W-1:0] pop_slot;
  logic [NUM_QUEUES-1:0] pop_here;
  logic [NUM_QUEUES-1:0] back_here;
  logic [NUM_QUEUES-1:0] front_here;
  logic [NUM_QUEUES-1:0] last_entry;
  logic [NUM_QUEUES-1:0] emptied;
  logic                  dispatch_fire;

  // A job sent to the engine before comes back only after a fault or a
  // parity error of its load, and goes to the head of its list.
  assign push_front = sent_q[push_ctx.jid.slot];
  assign push_queue = push_ctx.queue;
  assign push_slot  = push_ctx.jid.slot;
  assign pop_slot   = list_head_q[pop_queue];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pop_here[q]   = pop_valid && pop_queue == QUEUE_W'(q);
      back_here[q]  = push_valid && !push_front && push_queue == QUEUE_W'(q);
      front_here[q] = push_valid && push_front && push_queue == QUEUE_W'(q);
      last_entry[q] = list_head_q[q] == list_tail_q[q];
      emptied[q]    = !list_valid_q[q] || (pop_here[q] && last_entry[q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        list_head_q[q] <= '0;
        list_tail_q[q] <= '0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        list_next_q[s] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        // head
        if (front_here[q] || (back_here[q] && emptied[q])) begin
          list_head_q[q] <= push_slot;
        end else if (pop_here[q]) begin
          list_head_q[q] <= list_next_q[list_head_q[q]];
        end

        // tail
        if (back_here[q] || (front_here[q] && emptied[q])) begin
          list_tail_q[q] <= push_slot;
        end

        // occupancy
        if (back_here[q] || front_here[q]) begin
          list_valid_q[q] <= 1'b1;
        end else if (pop_here[q] && last_entry[q]) begin
          list_valid_q[q] <= 1'b0;
        end
      end

      // links
      if (push_valid && !emptied[push_queue]) begin
        if (push_front) begin
          list_next_q[push_slot] <= pop_here[push_queue]
              ? list_next_q[list_head_q[push_queue]] : list_head_q[push_queue];
        end else begin
          list_next_q[list_tail_q[push_queue]] <= push_slot;
        end
      end
    end
  end

  // list membership, stop marks and jobs sent since admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_list_q   <= '0;
      cancelled_q <= '0;
      sent_q      <= '0;
    end else begin
      if (retry_sched_stop_valid && on_list_q[retry_sched_stop_slot]
          && !(pop_valid && pop_slot == retry_sched_stop_slot)) begin
        cancelled_q[retry_sched_stop_slot] <= 1'b1;
      end
      if (pop_valid) begin
        on_list_q[pop_slot]   <= 1'b0;
        cancelled_q[pop_slot] <= 1'b0;
      end
      if (push_valid) begin
        on_list_q[push_slot] <= 1'b1;
      end
      if (retry_sched_release_valid) begin
        sent_q[retry_sched_release_slot] <= 1'b0;
      end
      if (dispatch_fire) begin
        sent_q[pop_slot] <= 1'b1;
      end
    end
  end

  assign fp_listed = list_valid_q;

  // ===========================================================================
  // Job contexts
  // ===========================================================================

  logic [CTX_W-1:0] ctx_rdata;

  lsh_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk  (clk),
      .ren  (dispatch_fire),
      .raddr(pop_slot),
      .rdata(ctx_rdata),
      .wen  (push_valid),
      .waddr(push_slot),
      .wdata(push_ctx)
  );

  // ===========================================================================
  // Drop and pick
  // ===========================================================================

  logic         [NUM_QUEUES-1:0] dispatch_request;
  logic         [NUM_QUEUES-1:0] drop_request;
  logic         [   QUEUE_W-1:0] drop_queue;
  logic                          drop_go;
  logic                          engine_free;
  logic                          pick_enable;
  logic                          grant_valid;
  logic         [   QUEUE_W-1:0] grant_queue;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker
  logic         [NUM_QUEUES-1:0] queue_eligible;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          fetch_valid_q;
  logic                          dispatch_valid_q;
  logic                          handshake;
  logic                          handshake_recent_q;
  lsh_job_ctx_t                  dispatch_ctx_q;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      dispatch_request[q] = list_valid_q[q] && !cancelled_q[list_head_q[q]];
      drop_request[q]     = list_valid_q[q] && cancelled_q[list_head_q[q]];
    end
  end

  always_comb begin
    drop_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (drop_request[q]) begin
        drop_queue = QUEUE_W'(q);
      end
    end
  end

  assign drop_go = |drop_request && !drop_blocked;

  // The engine's ready is qualified as for a min-sum engine, because it
  // falls only in the cycle after a handshake.
  assign engine_free = bf_sched_dispatch_ready && !dispatch_valid_q && !handshake_recent_q
      && !fetch_valid_q;

  lsh_sched_fp_wdrr u_wdrr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_all_tbl_wr_valid (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr       (regs_all_tbl_wr),
      .regs_all_active_bank  (regs_all_active_bank),
      .queue_credit          (queue_credit),
      .queue_credit_max      (queue_credit_max),
      .queue_backlog         (dispatch_request),
      .queue_listed          (list_valid_q),
      .pick_enable           (pick_enable),
      .grant_valid           (grant_valid),
      .grant_queue           (grant_queue),
      .eligible              (queue_eligible),
      .fetch_valid           (fetch_valid_q),
      .fetch_ctx             (ctx_rdata),
      .bf_sched_start_valid  (bf_sched_start_valid),
      .bf_sched_end_valid    (bf_sched_end_valid),
      .bf_sched_end_cycles   (bf_sched_end_cycles),
      .bf_sched_end_jid      (bf_sched_end_jid),
      .held_count            (fp_held_count)
  );

  assign pick_enable   = !drop_go && engine_free;
  assign dispatch_fire = pick_enable && grant_valid;
  assign pop_valid     = drop_go || dispatch_fire;
  assign pop_queue     = drop_go ? drop_queue : grant_queue;

  assign drop_valid    = drop_go;
  assign drop_slot     = pop_slot;

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  assign handshake     = dispatch_valid_q && bf_sched_dispatch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q      <= 1'b0;
      dispatch_valid_q   <= 1'b0;
      handshake_recent_q <= 1'b0;
      dispatch_ctx_q     <= '0;
    end else begin
      fetch_valid_q      <= dispatch_fire;
      handshake_recent_q <= handshake;
      if (fetch_valid_q) begin
        dispatch_valid_q <= 1'b1;
        dispatch_ctx_q   <= ctx_rdata;
      end else if (handshake) begin
        dispatch_valid_q <= 1'b0;
      end
    end
  end

  assign sched_bf_dispatch_valid = dispatch_valid_q;
  assign sched_bf_dispatch       = dispatch_ctx_q;

  // ===========================================================================
  // Stops on the way to the engine
  // ===========================================================================

  // A job that has left its list is not yet in lsh_bf until the handshake.
  // A stop in that window is kept with the dispatch and goes out with it,
  // and one in the handshake cycle goes out at once.
  logic [SLOT_W-1:0] fetch_slot_q;
  logic              fetch_stopped_q;
  logic              dispatch_stopped_q;
  logic              stop_at_pop;
  logic              stop_at_fetch;
  logic              stop_at_dispatch;

  assign stop_at_pop = retry_sched_stop_valid && dispatch_fire && retry_sched_stop_slot == pop_slot;
  assign stop_at_fetch = retry_sched_stop_valid && fetch_valid_q
      && retry_sched_stop_slot == fetch_slot_q;
  assign stop_at_dispatch = retry_sched_stop_valid && dispatch_valid_q
      && retry_sched_stop_slot == dispatch_ctx_q.jid.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q       <= '0;
      fetch_stopped_q    <= 1'b0;
      dispatch_stopped_q <= 1'b0;
    end else begin
      if (dispatch_fire) begin
        fetch_slot_q <= pop_slot;
      end
      fetch_stopped_q <= stop_at_pop;
      if (fetch_valid_q) begin
        dispatch_stopped_q <= fetch_stopped_q || stop_at_fetch;
      end else if (handshake) begin
        dispatch_stopped_q <= 1'b0;
      end else if (stop_at_dispatch) begin
        dispatch_stopped_q <= 1'b1;
      end
    end
  end

  assign sched_bf_dispatch_stop = dispatch_valid_q && (dispatch_stopped_q || stop_at_dispatch);

endmodule

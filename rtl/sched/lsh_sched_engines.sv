// =============================================================================
// lsh_sched_engines.sv : min-sum engine pick, hand-over and revoke
// =============================================================================

module lsh_sched_engines
  import lsh_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // Reduced-build size override
    parameter  int NUM_ENGINES  = lsh_pkg::NUM_ENGINES,
    /* verilator lint_on VARHIDDEN */
    parameter  int ITER_CYCLES  = 896,
    parameter  int FILL_CYCLES  = 128,
    localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1,
    localparam int CREDIT_W     = 8 + 16
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input logic               regs_all_active_bank,
    input logic               regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t        regs_all_tbl_wr,
    input lsh_qcfg_t          regs_sched_qcfg      [NUM_QUEUES],
    input logic        [15:0] regs_sched_quantum,

    // Ready lists
    input  logic         [NUM_QUEUES-1:0] queue_backlog,
    input  logic         [NUM_QUEUES-1:0] queue_listed,
    input  logic                          drop_any,
    input  logic         [    SLOT_W-1:0] pop_slot,
    input  lsh_job_ctx_t                  ctx_rdata,
    output logic                          dispatch_fire,
    output logic         [   QUEUE_W-1:0] dispatch_grant_queue,
    output logic                          revoke_wait,
    output logic                          revoke_restore_valid,
    output logic         [   QUEUE_W-1:0] revoke_restore_queue,
    output logic         [    SLOT_W-1:0] revoke_restore_slot,
    output logic                          revoke_restore_cancel,
    output logic         [  CREDIT_W-1:0] queue_credit         [NUM_QUEUES],
    output logic         [  CREDIT_W-1:0] queue_credit_max,

    // Stops from the retry sequencer
    input logic              retry_sched_stop_valid,
    input logic [SLOT_W-1:0] retry_sched_stop_slot,

    // Engines
    output logic                       sched_engine_dispatch_valid  [NUM_ENGINES],
    input  logic                       engine_sched_dispatch_ready  [NUM_ENGINES],
    output lsh_job_ctx_t               sched_engine_dispatch        [NUM_ENGINES],
    output logic                       sched_engine_revoke_valid    [NUM_ENGINES],
    input  logic                       engine_sched_revoke_ack_valid[NUM_ENGINES],
    input  logic                       engine_sched_revoke_ack_hit  [NUM_ENGINES],
    input  logic                       engine_sched_start_valid     [NUM_ENGINES],
    input  logic                       engine_sched_end_valid       [NUM_ENGINES],
    input  logic         [CYCLE_W-1:0] engine_sched_end_cycles      [NUM_ENGINES],

    // Engine state for the scheduler checker
    output logic               revoke_hit_valid   [NUM_ENGINES],
    output logic               revoke_for_stop,
    output logic [QUEUE_W-1:0] engine_active_queue[NUM_ENGINES],
    output logic [QUEUE_W-1:0] engine_loaded_queue[NUM_ENGINES],
    output logic               engine_loaded_cross[NUM_ENGINES]
);

  // ===========================================================================
  // Arbiter and revoke check
  // ===========================================================================

  logic                            dispatch_grant_valid;
  logic         [ NUM_ENGINES-1:0] engine_free;
  logic                            engine_any;
  logic         [ENGINE_IDX_W-1:0] engine_pick;
  logic                            fetch_valid_q;
  logic         [ENGINE_IDX_W-1:0] fetch_engine_q;
  logic         [ NUM_ENGINES-1:0] dispatch_valid_q;
  logic         [ NUM_ENGINES-1:0] handshake_recent_q;
  lsh_job_ctx_t                    dispatch_ctx_q          [NUM_ENGINES];
  logic                            pick_enable;
  logic                            force_valid;
  logic         [     QUEUE_W-1:0] force_queue;
  logic         [  NUM_QUEUES-1:0] queue_eligible;
  logic         [  NUM_QUEUES-1:0] queue_refunded_eligible;
  logic                            fetch_stop_q;
  logic         [      SLOT_W-1:0] fetch_slot_q;
  logic                            fetch_stop;
  logic                            dispatch_stop_q         [NUM_ENGINES];
  logic                            stop_revoke_q           [NUM_ENGINES];
  logic                            engine_active_valid     [NUM_ENGINES];
  logic                            engine_loaded_valid     [NUM_ENGINES];
  logic         [      SLOT_W-1:0] engine_loaded_slot      [NUM_ENGINES];
  logic                            engine_start_valid      [NUM_ENGINES];
  logic         [     QUEUE_W-1:0] engine_start_queue      [NUM_ENGINES];

  // Free engines
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_free[e] = engine_sched_dispatch_ready[e] && !dispatch_valid_q[e]
          && !handshake_recent_q[e]
          && !(fetch_valid_q && fetch_engine_q == ENGINE_IDX_W'(e));
    end
  end

  assign engine_any = |engine_free;

  lsh_sched_wdrr #(
      .NUM_ENGINES(NUM_ENGINES),
      .ITER_CYCLES(ITER_CYCLES),
      .FILL_CYCLES(FILL_CYCLES)
  ) u_wdrr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_all_tbl_wr_valid   (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr         (regs_all_tbl_wr),
      .regs_all_active_bank    (regs_all_active_bank),
      .regs_sched_qcfg         (regs_sched_qcfg),
      .regs_sched_quantum      (regs_sched_quantum),
      .queue_backlog           (queue_backlog),
      .queue_listed            (queue_listed),
      .pick_enable             (pick_enable),
      .engine_free             (engine_free),
      .pick_engine             (engine_pick),
      .force_valid             (force_valid),
      .force_queue             (force_queue),
      .grant_valid             (dispatch_grant_valid),
      .grant_queue             (dispatch_grant_queue),
      .eligible                (queue_eligible),
      .refunded_eligible       (queue_refunded_eligible),
      .queue_credit            (queue_credit),
      .queue_credit_max        (queue_credit_max),
      .fetch_valid             (fetch_valid_q),
      .fetch_engine            (fetch_engine_q),
      .fetch_ctx               (ctx_rdata),
      .engine_sched_start_valid(engine_sched_start_valid),
      .engine_sched_end_valid  (engine_sched_end_valid),
      .engine_sched_end_cycles (engine_sched_end_cycles),
      .revoke_hit_valid        (revoke_hit_valid),
      .active_valid            (engine_active_valid),
      .active_queue            (engine_active_queue),
      .loaded_valid            (engine_loaded_valid),
      .loaded_queue            (engine_loaded_queue),
      .loaded_slot             (engine_loaded_slot),
      .loaded_cross            (engine_loaded_cross),
      .start_valid             (engine_start_valid),
      .start_queue             (engine_start_queue)
  );

  lsh_sched_revoke #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_revoke (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .eligible                     (queue_eligible),
      .refunded_eligible            (queue_refunded_eligible),
      .active_valid                 (engine_active_valid),
      .active_queue                 (engine_active_queue),
      .loaded_valid                 (engine_loaded_valid),
      .loaded_queue                 (engine_loaded_queue),
      .loaded_slot                  (engine_loaded_slot),
      .loaded_cross                 (engine_loaded_cross),
      .start_valid                  (engine_start_valid),
      .start_queue                  (engine_start_queue),
      .dispatch_fire                (dispatch_fire),
      .stop_revoke_request          (stop_revoke_q),
      .engine_sched_end_valid       (engine_sched_end_valid),
      .engine_sched_end_cycles      (engine_sched_end_cycles),
      .sched_engine_revoke_valid    (sched_engine_revoke_valid),
      .engine_sched_revoke_ack_valid(engine_sched_revoke_ack_valid),
      .engine_sched_revoke_ack_hit  (engine_sched_revoke_ack_hit),
      .retry_sched_stop_valid       (retry_sched_stop_valid),
      .retry_sched_stop_slot        (retry_sched_stop_slot),
      .revoke_wait                  (revoke_wait),
      .revoke_for_stop              (revoke_for_stop),
      .revoke_hit_valid             (revoke_hit_valid),
      .revoke_restore_valid         (revoke_restore_valid),
      .revoke_restore_queue         (revoke_restore_queue),
      .revoke_restore_slot          (revoke_restore_slot),
      .revoke_restore_cancel        (revoke_restore_cancel),
      .force_valid                  (force_valid),
      .force_queue                  (force_queue)
  );

  // Pick, after the drops
  assign pick_enable   = !drop_any && engine_any && !revoke_wait;
  assign dispatch_fire = pick_enable && dispatch_grant_valid;

  // ===========================================================================
  // Hand-over to the engines
  // ===========================================================================

  // Context fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q  <= 1'b0;
      fetch_engine_q <= '0;
    end else begin
      fetch_valid_q <= dispatch_fire;
      if (dispatch_fire) begin
        fetch_engine_q <= engine_pick;
      end
    end
  end

  // Stops on the way to an engine
  // A stop that names a job from its pop up to its handshake reaches neither
  // the lists nor the engine. It is kept with the job, which is revoked once
  // the engine holds it and then leaves the list again as a drop.
  assign fetch_stop = fetch_stop_q
      || (retry_sched_stop_valid && retry_sched_stop_slot == fetch_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_stop_q <= 1'b0;
      fetch_slot_q <= '0;
    end else begin
      fetch_stop_q <= dispatch_fire && retry_sched_stop_valid && retry_sched_stop_slot == pop_slot;
      if (dispatch_fire) begin
        fetch_slot_q <= pop_slot;
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic handshake;
    logic fetch_here;
    logic offer_stop;

    assign handshake = dispatch_valid_q[e] && engine_sched_dispatch_ready[e];
    assign fetch_here = fetch_valid_q && fetch_engine_q == ENGINE_IDX_W'(e);
    assign offer_stop = dispatch_stop_q[e] || (retry_sched_stop_valid
        && retry_sched_stop_slot == dispatch_ctx_q[e].jid.slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dispatch_stop_q[e] <= 1'b0;
        stop_revoke_q[e]   <= 1'b0;
      end else begin
        if (fetch_here) begin
          dispatch_stop_q[e] <= fetch_stop;
        end else if (dispatch_valid_q[e]) begin
          dispatch_stop_q[e] <= offer_stop;
        end

        // The engine takes a stop again from the cycle after the handshake.
        if (handshake && offer_stop) begin
          stop_revoke_q[e] <= 1'b1;
        end else if (sched_engine_revoke_valid[e] || !engine_loaded_valid[e]) begin
          stop_revoke_q[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dispatch_valid_q[e]   <= 1'b0;
        handshake_recent_q[e] <= 1'b0;
        dispatch_ctx_q[e]     <= '0;
      end else begin
        handshake_recent_q[e] <= handshake;
        if (fetch_valid_q && fetch_engine_q == ENGINE_IDX_W'(e)) begin
          dispatch_valid_q[e] <= 1'b1;
          dispatch_ctx_q[e]   <= ctx_rdata;
        end else if (handshake) begin
          dispatch_valid_q[e] <= 1'b0;
        end
      end
    end

    assign sched_engine_dispatch_valid[e] = dispatch_valid_q[e];
    assign sched_engine_dispatch[e]       = dispatch_ctx_q[e];
  end

endmodule

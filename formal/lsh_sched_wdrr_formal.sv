// =============================================================================
// lsh_sched_wdrr_formal.sv : proof harness of the deficit bounds
// =============================================================================

module lsh_sched_wdrr_formal
  import lsh_pkg::*;
#(
    parameter  int ENGINES      = 2,
    parameter  int ITER_CYCLES  = 896,
    parameter  int FILL_CYCLES  = 128,
    localparam int ENGINE_IDX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                             regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                      regs_all_tbl_wr,
    input logic                             regs_all_active_bank,
    input lsh_qcfg_t   [    NUM_QUEUES-1:0] regs_sched_qcfg_in,
    input logic        [              15:0] regs_sched_quantum,

    // Scheduler side
    input logic         [  NUM_QUEUES-1:0] queue_backlog,
    input logic         [  NUM_QUEUES-1:0] queue_listed,
    input logic                            pick_enable,
    input logic         [     ENGINES-1:0] engine_free,
    input logic                            force_valid,
    input logic         [     QUEUE_W-1:0] force_queue,
    input lsh_job_ctx_t                    fetch_ctx,

    // Engines
    input logic [ENGINES-1:0]              engine_start_in,
    input logic [ENGINES-1:0]              engine_end_in,
    input logic [ENGINES-1:0][CYCLE_W-1:0] engine_end_cycles_in,
    input logic [ENGINES-1:0]              revoke_hit_in
);

  localparam int DEFICIT_W = 26;
  localparam int CappedDecodeMax = int'(MAX_ITER) * ITER_CYCLES + FILL_CYCLES;

  // ===========================================================================
  // Unit
  // ===========================================================================

  lsh_qcfg_t                         regs_sched_qcfg         [NUM_QUEUES];
  logic                              engine_sched_start_valid[   ENGINES];
  logic                              engine_sched_end_valid  [   ENGINES];
  logic           [     CYCLE_W-1:0] engine_sched_end_cycles [   ENGINES];
  logic                              revoke_hit_valid        [   ENGINES];
  logic                              grant_valid;
  logic           [     QUEUE_W-1:0] grant_queue;
  logic           [  NUM_QUEUES-1:0] eligible;
  logic           [  NUM_QUEUES-1:0] refunded_eligible;
  logic           [ENGINE_IDX_W-1:0] pick_engine;
  logic                              fetch_valid_q;
  logic           [ENGINE_IDX_W-1:0] fetch_engine_q;
  logic           [     QUEUE_W-1:0] fetch_queue_q;
  logic                              active_valid            [   ENGINES];
  logic           [     QUEUE_W-1:0] active_queue            [   ENGINES];
  logic                              loaded_valid            [   ENGINES];
  logic           [     QUEUE_W-1:0] loaded_queue            [   ENGINES];
  logic           [      SLOT_W-1:0] loaded_slot             [   ENGINES];
  logic                              loaded_cross            [   ENGINES];
  logic                              start_valid             [   ENGINES];
  logic           [     QUEUE_W-1:0] start_queue             [   ENGINES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_in
    assign regs_sched_qcfg[q] = regs_sched_qcfg_in[q];
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_in
    assign engine_sched_start_valid[e] = engine_start_in[e];
    assign engine_sched_end_valid[e]   = engine_end_in[e];
    assign engine_sched_end_cycles[e]  = engine_end_cycles_in[e];
    assign revoke_hit_valid[e]         = revoke_hit_in[e];
  end

  lsh_sched_wdrr #(
      .NUM_ENGINES(ENGINES),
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
      .pick_engine             (pick_engine),
      .force_valid             (force_valid),
      .force_queue             (force_queue),
      .grant_valid             (grant_valid),
      .grant_queue             (grant_queue),
      .eligible                (eligible),
      .refunded_eligible       (refunded_eligible),
      .fetch_valid             (fetch_valid_q),
      .fetch_engine            (fetch_engine_q),
      .fetch_ctx               (fetch_ctx),
      .engine_sched_start_valid(engine_sched_start_valid),
      .engine_sched_end_valid  (engine_sched_end_valid),
      .engine_sched_end_cycles (engine_sched_end_cycles),
      .revoke_hit_valid        (revoke_hit_valid),
      .active_valid            (active_valid),
      .active_queue            (active_queue),
      .loaded_valid            (loaded_valid),
      .loaded_queue            (loaded_queue),
      .loaded_slot             (loaded_slot),
      .loaded_cross            (loaded_cross),
      .start_valid             (start_valid),
      .start_queue             (start_queue)
  );

  // ===========================================================================
  // Scheduler rules
  // ===========================================================================

  // the context of a granted queue is read in the next cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q  <= 1'b0;
      fetch_engine_q <= '0;
      fetch_queue_q  <= '0;
    end else begin
      fetch_valid_q <= grant_valid && pick_enable;
      if (grant_valid && pick_enable) begin
        fetch_engine_q <= pick_engine;
        fetch_queue_q  <= grant_queue;
      end
    end
  end

  logic [ENGINES-1:0] end_active;
  logic [ENGINES-1:0] end_loaded;

  // the engine end as the unit splits it
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      end_active[e] = engine_end_in[e] && u_wdrr.active_valid_q[e]
          && (engine_end_cycles_in[e] != '0 || !u_wdrr.loaded_valid_q[e]);
      end_loaded[e] = engine_end_in[e] && !end_active[e] && u_wdrr.loaded_valid_q[e];
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume ((queue_backlog & ~queue_listed) == '0);
    if (fetch_valid_q) begin
      assume (fetch_ctx.queue == fetch_queue_q);
    end

    // A job is loaded only into a bank that is free or freed in the same
    // cycle, starts only after the decode before it has ended, and is never
    // started and dropped together. A revoke answers only a loaded job.
    for (int e = 0; e < ENGINES; e++) begin
      if (u_wdrr.charge_valid_q && u_wdrr.fetch_engine_q == ENGINE_IDX_W'(e)) begin
        assume (!u_wdrr.loaded_valid_q[e] || engine_start_in[e] || end_loaded[e]
                || revoke_hit_in[e]);
      end
      if (engine_start_in[e] && u_wdrr.loaded_valid_q[e]) begin
        assume (!u_wdrr.active_valid_q[e] || end_active[e]);
        assume (!end_loaded[e]);
      end
      if (revoke_hit_in[e]) begin
        assume (u_wdrr.loaded_valid_q[e] && !engine_end_in[e] && !engine_start_in[e]);
      end
      if (engine_end_in[e]) begin
        assume (u_wdrr.active_valid_q[e] || u_wdrr.loaded_valid_q[e]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // charges a queue has on the engines or in the refund stage, each
  // refunded at most once
  int held_charge[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_charge[q] = 0;
      for (int e = 0; e < ENGINES; e++) begin
        if (u_wdrr.loaded_valid_q[e] && u_wdrr.loaded_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + int'(u_wdrr.loaded_charge_q[e]);
        end
        if (u_wdrr.active_valid_q[e] && u_wdrr.active_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + int'(u_wdrr.active_charge_q[e]);
        end
        if (u_wdrr.refund_valid_q[e] && u_wdrr.refund_queue_q[e] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + int'(u_wdrr.refund_q[e]);
        end
      end
    end
  end

  // refund owed by each end or revoke, and the queues it finds empty
  logic [   ENGINES-1:0] refund_due;
  logic [   CYCLE_W-1:0] refund_amount[ENGINES];
  logic [   QUEUE_W-1:0] refund_owner [ENGINES];
  logic [NUM_QUEUES-1:0] queue_empty;
  logic [NUM_QUEUES-1:0] ended_empty;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_empty[q] = !queue_listed[q] && !u_wdrr.charge_pending[q];
    end
    ended_empty = '0;
    for (int e = 0; e < ENGINES; e++) begin
      refund_due[e] = end_active[e] || end_loaded[e] || revoke_hit_in[e];
      if (revoke_hit_in[e]) begin
        refund_owner[e]  = u_wdrr.loaded_queue_q[e];
        refund_amount[e] = u_wdrr.loaded_charge_q[e];
      end else if (end_active[e]) begin
        refund_owner[e]  = u_wdrr.active_queue_q[e];
        refund_amount[e] = (u_wdrr.active_charge_q[e] > engine_end_cycles_in[e])
            ? u_wdrr.active_charge_q[e] - engine_end_cycles_in[e] : '0;
      end else begin
        refund_owner[e]  = u_wdrr.loaded_queue_q[e];
        refund_amount[e] = (u_wdrr.loaded_charge_q[e] > engine_end_cycles_in[e])
            ? u_wdrr.loaded_charge_q[e] - engine_end_cycles_in[e] : '0;
      end
      if (refund_due[e] && queue_empty[refund_owner[e]]) begin
        ended_empty[refund_owner[e]] = 1'b1;
      end
    end
  end

  // deficit before a top-up, with the refunds landing, and the top-ups of
  // queues with no job ready
  int                    before_topup    [NUM_QUEUES];
  int                    before_topup_q  [NUM_QUEUES];
  int                    repaid_q        [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] unready_topup_q;
  logic [NUM_QUEUES-1:0] unready_debt_q;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      before_topup[q] = int'(u_wdrr.deficit_q[q]);
      for (int e = 0; e < ENGINES; e++) begin
        if (u_wdrr.refund_valid_q[e] && u_wdrr.refund_queue_q[e] == QUEUE_W'(q)) begin
          before_topup[q] = before_topup[q] + int'(u_wdrr.refund_q[e]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unready_topup_q <= '0;
      unready_debt_q  <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        before_topup_q[q] <= 0;
        repaid_q[q]       <= 0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        unready_topup_q[q] <= u_wdrr.replenish && !queue_backlog[q];
        unready_debt_q[q]  <= u_wdrr.replenish && !queue_backlog[q] && before_topup[q] < 0;
        before_topup_q[q]  <= before_topup[q];
        if (before_topup[q] + int'(u_wdrr.topup_credit_q[q]) < 0) begin
          repaid_q[q] <= before_topup[q] + int'(u_wdrr.topup_credit_q[q]);
        end else begin
          repaid_q[q] <= 0;
        end
      end
    end
  end

  logic [   ENGINES-1:0] refund_due_q;
  logic [   CYCLE_W-1:0] refund_amount_q[ENGINES];
  logic [   QUEUE_W-1:0] refund_owner_q [ENGINES];
  logic [NUM_QUEUES-1:0] queue_empty_q;
  logic [NUM_QUEUES-1:0] ended_empty_q;
  logic [NUM_QUEUES-1:0] ended_empty_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_due_q   <= '0;
      queue_empty_q  <= '0;
      ended_empty_q  <= '0;
      ended_empty_qq <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        refund_amount_q[e] <= '0;
        refund_owner_q[e]  <= '0;
      end
    end else begin
      refund_due_q   <= refund_due;
      queue_empty_q  <= queue_empty;
      ended_empty_q  <= ended_empty;
      ended_empty_qq <= ended_empty_q;
      for (int e = 0; e < ENGINES; e++) begin
        refund_amount_q[e] <= refund_amount[e];
        refund_owner_q[e]  <= refund_owner[e];
      end
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        // never more than one capped decode in debt
        assert (int'(u_wdrr.deficit_q[q]) >= -CappedDecodeMax);

        // A top-up leaves a queue in debt below one capped decode, and a
        // barred queue, which holds at most its own engine's two charges,
        // at two. A refund returns at most its own charge, so the deficit
        // plus the charges still on the engines never exceeds one capped
        // decode per engine bank plus one.
        assert (int'(u_wdrr.deficit_q[q]) + held_charge[q]
                <= int'(2 * ENGINES + 1) * CappedDecodeMax);
      end

      // every charge is at most one capped decode
      assert (int'(u_wdrr.charge_max_q) <= CappedDecodeMax);
      assert (int'(u_wdrr.charge_q) <= CappedDecodeMax);
      for (int e = 0; e < ENGINES; e++) begin
        assert (int'(u_wdrr.loaded_charge_q[e]) <= CappedDecodeMax);
        assert (int'(u_wdrr.active_charge_q[e]) <= CappedDecodeMax);
      end

      // each refund lands in the cycle after its end or revoke
      for (int e = 0; e < ENGINES; e++) begin
        assert (u_wdrr.refund_valid_q[e] == refund_due_q[e]);
        if (refund_due_q[e]) begin
          assert (u_wdrr.refund_queue_q[e] == refund_owner_q[e]);
          assert (u_wdrr.refund_q[e] == refund_amount_q[e]);
        end
        assert (int'(u_wdrr.refund_q[e]) <= CappedDecodeMax);
      end

      // A queue with a refund landing is neither topped up nor passed over
      // by a pick in that cycle, where the refund may make it eligible.
      for (int e = 0; e < ENGINES; e++) begin
        if (u_wdrr.refund_valid_q[e]) begin
          if (u_wdrr.replenish) begin
            assert (!queue_backlog[u_wdrr.refund_queue_q[e]]);
          end
          if (grant_valid && queue_backlog[u_wdrr.refund_queue_q[e]]
              && !u_wdrr.charge_pending[u_wdrr.refund_queue_q[e]]) begin
            assert (!u_wdrr.deficit_q[u_wdrr.refund_queue_q[e]][DEFICIT_W-1]);
          end
        end
      end

      // A top-up adds at most one capped decode, and a queue that may enter
      // a free bank is in debt at a top-up.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (int'(u_wdrr.topup_credit_q[q]) <= CappedDecodeMax);
        if (u_wdrr.replenish && queue_backlog[q] && u_wdrr.topup_counted[q]) begin
          assert (u_wdrr.deficit_q[q][DEFICIT_W-1]);
        end
      end

      // A top-up pays back the debt of a queue with no job ready by its own
      // credit, up to zero, and never gives such a queue credit.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (unready_topup_q[q]) begin
          assert (int'(u_wdrr.deficit_q[q]) <= before_topup_q[q] || u_wdrr.deficit_q[q] <= 0);
        end
        if (unready_debt_q[q]) begin
          assert (int'(u_wdrr.deficit_q[q]) == repaid_q[q]);
        end
      end

      // an empty queue keeps no credit, also from a refund that finds it
      // empty at its end and lands a cycle later
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_empty_q[q] || ended_empty_qq[q]) begin
          assert (u_wdrr.deficit_q[q] <= 0);
        end
      end

      // a queue is charged only from a deficit of zero or more
      if (u_wdrr.charge_valid_q) begin
        assert (!u_wdrr.deficit_q[u_wdrr.charge_queue_q][DEFICIT_W-1]);
      end
      if (fetch_valid_q) begin
        assert (!u_wdrr.deficit_q[fetch_queue_q][DEFICIT_W-1]);
        assert (u_wdrr.picked_q[fetch_queue_q]);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (u_wdrr.picked_q[q]) begin
          assert (!u_wdrr.deficit_q[q][DEFICIT_W-1]);
        end
      end
    end
  end

endmodule

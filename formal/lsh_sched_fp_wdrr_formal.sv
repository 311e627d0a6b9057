// =============================================================================
// lsh_sched_fp_wdrr_formal.sv : proof harness of the first-pass deficits
// =============================================================================

module lsh_sched_fp_wdrr_formal
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                               regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t                        regs_all_tbl_wr,
    input logic                               regs_all_active_bank,
    input logic        [NUM_QUEUES-1:0][23:0] queue_credit_in,
    input logic                        [23:0] queue_credit_max,

    // Scheduler side
    input logic         [NUM_QUEUES-1:0] queue_backlog,
    input logic         [NUM_QUEUES-1:0] queue_listed,
    input logic                          pick_enable,
    input lsh_job_ctx_t                  fetch_ctx,

    // First-pass engine
    input logic               bf_sched_start_valid,
    input logic               bf_sched_end_valid,
    input logic [CYCLE_W-1:0] bf_sched_end_cycles,
    input lsh_jid_t           bf_sched_end_jid
);

  localparam int DEFICIT_W = 26;
  localparam int FpCappedMax = int'(fp_capped_decode(ITER_W'(MAX_ITER)));

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [          23:0] queue_credit  [NUM_QUEUES];
  logic                  grant_valid;
  logic [   QUEUE_W-1:0] grant_queue;
  logic [NUM_QUEUES-1:0] eligible;
  logic                  fetch_valid_q;
  logic [   QUEUE_W-1:0] fetch_queue_q;
  logic [           1:0] held_count;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_in
    assign queue_credit[q] = queue_credit_in[q];
  end

  lsh_sched_fp_wdrr u_wdrr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_all_tbl_wr_valid (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr       (regs_all_tbl_wr),
      .regs_all_active_bank  (regs_all_active_bank),
      .queue_credit          (queue_credit),
      .queue_credit_max      (queue_credit_max),
      .queue_backlog         (queue_backlog),
      .queue_listed          (queue_listed),
      .pick_enable           (pick_enable),
      .grant_valid           (grant_valid),
      .grant_queue           (grant_queue),
      .eligible              (eligible),
      .fetch_valid           (fetch_valid_q),
      .fetch_ctx             (fetch_ctx),
      .bf_sched_start_valid  (bf_sched_start_valid),
      .bf_sched_end_valid    (bf_sched_end_valid),
      .bf_sched_end_cycles   (bf_sched_end_cycles),
      .bf_sched_end_jid      (bf_sched_end_jid),
      .held_count            (held_count)
  );

  // ===========================================================================
  // Scheduler and engine rules
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // the context of a granted queue is read in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_queue_q <= '0;
    end else begin
      fetch_valid_q <= grant_valid && pick_enable;
      if (grant_valid && pick_enable) begin
        fetch_queue_q <= grant_queue;
      end
    end
  end

  // A pick needs a free bank with no dispatch in flight. The engine starts
  // a loaded job, ends a held job, and never runs past its charge.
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
    if (pick_enable) begin
      assume (!fetch_valid_q && !u_wdrr.charge_valid_q
              && int'(held_count) - int'(bf_sched_end_valid) < 2);
    end
    if (bf_sched_start_valid) begin
      assume ((u_wdrr.held_valid_q[0] && !u_wdrr.held_started_q[0])
              || (u_wdrr.held_valid_q[1] && !u_wdrr.held_started_q[1]));
      assume (!(u_wdrr.held_valid_q[0] && u_wdrr.held_started_q[0])
              || (bf_sched_end_valid && bf_sched_end_cycles != '0));
    end
    if (bf_sched_end_valid) begin
      assume (u_wdrr.end_any);
      assume (bf_sched_end_cycles <= u_wdrr.end_charge);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // charges a queue has on the engine or in the refund stage
  int held_charge[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_charge[q] = 0;
      for (int i = 0; i < 2; i++) begin
        if (u_wdrr.held_valid_q[i] && u_wdrr.held_queue_q[i] == QUEUE_W'(q)) begin
          held_charge[q] = held_charge[q] + int'(u_wdrr.held_charge_q[i]);
        end
      end
      if (u_wdrr.refund_valid_q && u_wdrr.refund_queue_q == QUEUE_W'(q)) begin
        held_charge[q] = held_charge[q] + int'(u_wdrr.refund_q);
      end
    end
  end

  // deficit after the landing refund and charge, and its top-up when the
  // queue has no job ready
  int landed        [NUM_QUEUES];
  int away_topped_up[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      landed[q] = int'(u_wdrr.deficit_q[q]);
      if (u_wdrr.refund_valid_q && u_wdrr.refund_queue_q == QUEUE_W'(q)) begin
        landed[q] = landed[q] + int'(u_wdrr.refund_q);
      end
      if (u_wdrr.charge_valid_q && u_wdrr.charge_queue_q == QUEUE_W'(q)) begin
        landed[q] = landed[q] - int'(u_wdrr.charge_q);
      end
      away_topped_up[q] = landed[q] + int'(u_wdrr.topup_q[q]);
      if (away_topped_up[q] > 0) begin
        away_topped_up[q] = 0;
      end
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        // never more than one capped first pass in debt
        assert (int'(u_wdrr.deficit_q[q]) >= -FpCappedMax);

        // a top-up stops at one capped first pass, and refunds give back
        // at most the charges of the two held jobs
        assert (int'(u_wdrr.deficit_q[q]) + held_charge[q] <= 3 * FpCappedMax);
      end

      // every charge is at most one capped first pass
      assert (int'(u_wdrr.charge_max_q) <= FpCappedMax);
      assert (int'(u_wdrr.charge_q) <= FpCappedMax);
      assert (int'(u_wdrr.refund_q) <= FpCappedMax);
      for (int i = 0; i < 2; i++) begin
        assert (int'(u_wdrr.held_charge_q[i]) <= FpCappedMax);
      end

      // at most two held jobs, kept in order
      if (u_wdrr.charge_valid_q) begin
        assert (!(u_wdrr.held_valid_q[0] && u_wdrr.held_valid_q[1]) || u_wdrr.end_any);
      end
      assert (!u_wdrr.held_valid_q[1] || u_wdrr.held_valid_q[0]);

      // a queue is charged only from a deficit above zero
      if (u_wdrr.charge_valid_q) begin
        assert (int'(u_wdrr.deficit_q[u_wdrr.charge_queue_q]) > 0);
      end
      if (fetch_valid_q) begin
        assert (int'(u_wdrr.deficit_q[fetch_queue_q]) > 0);
        assert (u_wdrr.picked_q[fetch_queue_q]);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (u_wdrr.picked_q[q]) begin
          assert (int'(u_wdrr.deficit_q[q]) > 0);
        end
      end

      // a top-up only with a free bank, and only to queues without credit
      if (u_wdrr.replenish) begin
        assert (pick_enable);
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (queue_backlog[q]) begin
            assert (int'(u_wdrr.deficit_q[q]) <= 0);
          end
        end
      end

      // every queue gains at least one cycle and at most one capped first pass
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (u_wdrr.topup_q[q] != '0);
        assert (int'(u_wdrr.topup_q[q]) <= FpCappedMax);
      end

      // a top-up raises a queue with no job ready out of debt up to zero,
      // and only a top-up or a refund raises a deficit
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (u_wdrr.replenish && !queue_backlog[q]) begin
          if (landed[q] < 0) begin
            assert (int'(u_wdrr.deficit_next[q]) == away_topped_up[q]);
          end else begin
            assert (int'(u_wdrr.deficit_next[q]) <= landed[q]);
          end
        end
        if (int'(u_wdrr.deficit_next[q]) > int'(u_wdrr.deficit_q[q])) begin
          assert (u_wdrr.replenish
                  || (u_wdrr.refund_valid_q && u_wdrr.refund_queue_q == QUEUE_W'(q)));
        end
      end

      // a charge at the longest cap spends all the credit a top-up gives
      if (u_wdrr.charge_valid_q && u_wdrr.charge_q == u_wdrr.charge_max_q
          && int'(u_wdrr.deficit_q[u_wdrr.charge_queue_q]) <= int'(u_wdrr.charge_max_q)
          && !(u_wdrr.refund_valid_q && u_wdrr.refund_queue_q == u_wdrr.charge_queue_q)) begin
        assert (int'(u_wdrr.deficit_next[u_wdrr.charge_queue_q]) <= 0);
      end
    end
  end

endmodule

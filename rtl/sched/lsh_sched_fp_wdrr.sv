// =============================================================================
// lsh_sched_fp_wdrr.sv : first-pass deficit round robin
// =============================================================================

module lsh_sched_fp_wdrr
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

    // Queue backlog
    input logic [NUM_QUEUES-1:0] queue_backlog,
    input logic [NUM_QUEUES-1:0] queue_listed,

    // Pick
    input  logic                  pick_enable,
    output logic                  grant_valid,
    output logic [   QUEUE_W-1:0] grant_queue,
    output logic [NUM_QUEUES-1:0] eligible,

    // Charge and refund
    input logic                       fetch_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The charge needs only the queue, job, bank and profile.
    input lsh_job_ctx_t               fetch_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       bf_sched_start_valid,
    input logic                       bf_sched_end_valid,
    input logic         [CYCLE_W-1:0] bf_sched_end_cycles,
    input lsh_jid_t                   bf_sched_end_jid,

    // Jobs held by the first-pass engine
    output logic [HELD_W-1:0] held_count
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_BANKS = 2;
  localparam int CHARGE_W = CYCLE_W;
  localparam int DEFICIT_W = CREDIT_W + 2;
  localparam int FP_CAP_W = 6;
  localparam int FP_WORD_W = $clog2(FP_PROFILE_WORDS);
  localparam int HELD_MAX = 2;
  localparam int TOPUP_SHIFT_W = $clog2(CREDIT_W);

  // ===========================================================================
  // Capped first-pass charge of every profile
  // ===========================================================================

  logic [ FP_CAP_W-1:0] profile_cap_q     [NUM_BANKS][NUM_PROFILES];
  logic [ CHARGE_W-1:0] charge_max_q;
  logic                 cap_write;
  logic [PROFILE_W-1:0] cap_write_profile;

  assign cap_write = regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_FP_PROFILE
      && regs_all_tbl_wr.index[FP_WORD_W-1:0] == '0;
  assign cap_write_profile = regs_all_tbl_wr.index[FP_WORD_W+:PROFILE_W];

  // Caps start at the largest value so that a charge is never too small.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < NUM_PROFILES; p++) begin
          profile_cap_q[b][p] <= FP_CAP_W'(MAX_ITER);
        end
      end
    end else if (cap_write) begin
      profile_cap_q[regs_all_tbl_wr.bank][cap_write_profile] <= regs_all_tbl_wr.data[FP_CAP_W-1:0];
    end
  end

  // The engine runs a cap of zero as one iteration and limits larger caps.
  function automatic logic [CHARGE_W-1:0] capped_first_pass(input logic [FP_CAP_W-1:0] cap);
    logic [ITER_W-1:0] iterations;
    iterations = ITER_W'(cap);
    if (cap == '0) begin
      iterations = ITER_W'(1);
    end else if (cap > FP_CAP_W'(MAX_ITER)) begin
      iterations = ITER_W'(MAX_ITER);
    end
    return fp_capped_decode(iterations);
  endfunction

  // Longest active profile
  logic [FP_CAP_W-1:0] cap_max;

  always_comb begin
    cap_max = '0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (profile_cap_q[regs_all_active_bank][p] > cap_max) begin
        cap_max = profile_cap_q[regs_all_active_bank][p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_max_q <= capped_first_pass(FP_CAP_W'(MAX_ITER));
    end else begin
      charge_max_q <= capped_first_pass(cap_max);
    end
  end

  // ===========================================================================
  // Top-up per queue
  // ===========================================================================

  // Every credit is shifted down by the same amount, the least that brings
  // the largest to C_Fmax or below, so the top-ups keep the ratio of the
  // weights. The three stages lag a change of QCFG, QUANTUM or a cap.
  logic [TOPUP_SHIFT_W-1:0] shift_q;
  logic [     CHARGE_W-1:0] topup_q       [NUM_QUEUES];
  logic [TOPUP_SHIFT_W-1:0] shift;
  logic [     CREDIT_W-1:0] credit_shifted[NUM_QUEUES];

  // The largest credit comes registered from the min-sum arbiter, which
  // forms it from the largest weight, because a compare of 32 credits of
  // 24 bits does not fit one cycle.
  always_comb begin
    shift = TOPUP_SHIFT_W'(CREDIT_W - 1);
    for (int k = CREDIT_W - 1; k >= 0; k--) begin
      if ((CREDIT_W + CHARGE_W)'(queue_credit_max) <= ((CREDIT_W + CHARGE_W)'(charge_max_q) << k)) begin
        shift = TOPUP_SHIFT_W'(k);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      credit_shifted[q] = queue_credit[q] >> shift_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        topup_q[q] <= CHARGE_W'(1);
      end
    end else begin
      shift_q <= shift;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (credit_shifted[q] == '0) begin
          topup_q[q] <= CHARGE_W'(1);
        end else if (credit_shifted[q] > CREDIT_W'(charge_max_q)) begin
          topup_q[q] <= charge_max_q;
        end else begin
          topup_q[q] <= CHARGE_W'(credit_shifted[q]);
        end
      end
    end
  end

  // ===========================================================================
  // Charge
  // ===========================================================================

  logic                  charge_valid_q;
  logic [   QUEUE_W-1:0] charge_queue_q;
  lsh_jid_t              charge_jid_q;
  logic [  CHARGE_W-1:0] charge_q;
  logic [NUM_QUEUES-1:0] charge_pending;
  logic [NUM_QUEUES-1:0] picked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= 1'b0;
      charge_queue_q <= '0;
      charge_jid_q   <= '0;
      charge_q       <= '0;
    end else begin
      charge_valid_q <= fetch_valid;
      if (fetch_valid) begin
        charge_queue_q <= fetch_ctx.queue;
        charge_jid_q   <= fetch_ctx.jid;
        charge_q       <= capped_first_pass(profile_cap_q[fetch_ctx.bank][fetch_ctx.profile]);
      end
    end
  end

  // A queue sits out the picks until its charge has landed, so one credit
  // can never start two decodes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= '0;
    end else begin
      picked_q <= '0;
      if (grant_valid && pick_enable) begin
        picked_q[grant_queue] <= 1'b1;
      end
    end
  end

  always_comb begin
    charge_pending = picked_q;
    if (fetch_valid) begin
      charge_pending[fetch_ctx.queue] = 1'b1;
    end
    if (charge_valid_q) begin
      charge_pending[charge_queue_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Jobs held by the engine, oldest dispatch first
  // ===========================================================================

  // The end pulse names its job, which may leave before an older one. The
  // started flags are kept for the checker.
  logic                held_valid_q   [HELD_MAX];
  logic                held_started_q [HELD_MAX];
  logic [ QUEUE_W-1:0] held_queue_q   [HELD_MAX];
  lsh_jid_t            held_jid_q     [HELD_MAX];
  logic [CHARGE_W-1:0] held_charge_q  [HELD_MAX];

  logic [HELD_MAX-1:0] start_mark;
  logic [HELD_MAX-1:0] end_mark;
  logic [HELD_MAX-1:0] started_now;
  logic                end_any;
  logic [ QUEUE_W-1:0] end_queue;
  logic [CHARGE_W-1:0] end_charge;

  always_comb begin
    start_mark = '0;
    if (bf_sched_start_valid) begin
      if (held_valid_q[0] && !held_started_q[0]) begin
        start_mark[0] = 1'b1;
      end else if (held_valid_q[1] && !held_started_q[1]) begin
        start_mark[1] = 1'b1;
      end
    end
    for (int i = 0; i < HELD_MAX; i++) begin
      started_now[i] = held_started_q[i] || start_mark[i];
    end
  end

  always_comb begin
    end_mark[0] = bf_sched_end_valid && held_valid_q[0] && held_jid_q[0] == bf_sched_end_jid;
    end_mark[1] = bf_sched_end_valid && held_valid_q[1] && held_jid_q[1] == bf_sched_end_jid
        && !end_mark[0];
    end_any     = end_mark != '0;
    end_queue   = end_mark[1] ? held_queue_q[1] : held_queue_q[0];
    end_charge  = end_mark[1] ? held_charge_q[1] : held_charge_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HELD_MAX; i++) begin
        held_valid_q[i]   <= 1'b0;
        held_started_q[i] <= 1'b0;
        held_queue_q[i]   <= '0;
        held_jid_q[i]     <= '0;
        held_charge_q[i]  <= '0;
      end
    end else begin
      // ended entry leaves, the younger one moves down
      if (end_mark[0]) begin
        held_valid_q[0]   <= held_valid_q[1];
        held_started_q[0] <= started_now[1];
        held_queue_q[0]   <= held_queue_q[1];
        held_jid_q[0]     <= held_jid_q[1];
        held_charge_q[0]  <= held_charge_q[1];
        held_valid_q[1]   <= 1'b0;
        held_started_q[1] <= 1'b0;
      end else begin
        held_started_q[0] <= started_now[0];
        if (end_mark[1]) begin
          held_valid_q[1]   <= 1'b0;
          held_started_q[1] <= 1'b0;
        end else begin
          held_started_q[1] <= started_now[1];
        end
      end

      // new dispatch behind the held jobs
      if (charge_valid_q) begin
        if (!held_valid_q[0] || (end_mark[0] && !held_valid_q[1])) begin
          held_valid_q[0]   <= 1'b1;
          held_started_q[0] <= 1'b0;
          held_queue_q[0]   <= charge_queue_q;
          held_jid_q[0]     <= charge_jid_q;
          held_charge_q[0]  <= charge_q;
        end else begin
          held_valid_q[1]   <= 1'b1;
          held_started_q[1] <= 1'b0;
          held_queue_q[1]   <= charge_queue_q;
          held_jid_q[1]     <= charge_jid_q;
          held_charge_q[1]  <= charge_q;
        end
      end
    end
  end

  assign held_count = HELD_W'(held_valid_q[0]) + HELD_W'(held_valid_q[1]);

  // ===========================================================================
  // Refund
  // ===========================================================================

  // The end cycles come late from the engine, so the refund is registered
  // here and reaches the deficit one cycle after the end.
  logic                refund_valid_q;
  logic [ QUEUE_W-1:0] refund_queue_q;
  logic [CHARGE_W-1:0] refund_q;
  logic                refund_due;

  // A first pass that runs to its cap ends up to FP_DRAIN cycles short of
  // its charge. That remainder is kept, or it would make its queue eligible
  // again without a top-up.
  assign refund_due = (CHARGE_W + 1)'(bf_sched_end_cycles) + (CHARGE_W + 1)'(FP_DRAIN)
      < (CHARGE_W + 1)'(end_charge);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_valid_q <= 1'b0;
      refund_queue_q <= '0;
      refund_q       <= '0;
    end else begin
      refund_valid_q <= end_any;
      if (end_any) begin
        refund_queue_q <= end_queue;
        refund_q       <= refund_due ? end_charge - bf_sched_end_cycles : '0;
      end
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================

  logic signed [ DEFICIT_W-1:0] deficit_q      [NUM_QUEUES];
  logic                         replenish;
  logic        [NUM_QUEUES-1:0] refund_pending;
  logic        [NUM_QUEUES-1:0] refund_waiting;
  logic        [NUM_QUEUES-1:0] queue_empty_q;

  // A queue needs credit above zero, so a capped first pass of the longest
  // profile, charged from a full top-up, leaves its queue waiting for the
  // next top-up.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = queue_backlog[q] && deficit_q[q] > 0 && !charge_pending[q];
    end
  end

  // Queues with a refund landing
  always_comb begin
    refund_pending = '0;
    if (refund_valid_q) begin
      refund_pending[refund_queue_q] = 1'b1;
    end
  end

  // A backlogged queue without credit may turn eligible when its refund
  // lands. The top-up and the pick wait for that cycle.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refund_waiting[q] = refund_pending[q] && queue_backlog[q] && deficit_q[q] <= 0
          && !charge_pending[q];
    end
  end

  // Top-up when none may go and a bank is free. A queue topped up while both
  // banks are full would keep its credit for the next free bank and take it
  // ahead of a queue that became ready in debt. Top-ups go on while no queue
  // has a job ready, so that debts are paid back while the engine idles.
  assign replenish = !(|eligible) && !(|charge_pending) && !(|refund_waiting) && pick_enable;

  // Empty queues, kept for the refunds that land one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_empty_q <= '0;
    end else begin
      queue_empty_q <= ~queue_listed & ~charge_pending;
    end
  end

  logic signed [DEFICIT_W-1:0] deficit_next[NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] topped_up   [NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] deficit_max;

  assign deficit_max = $signed(DEFICIT_W'(charge_max_q));

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      deficit_next[q] = deficit_q[q];
      if (refund_valid_q && refund_queue_q == QUEUE_W'(q)) begin
        deficit_next[q] = deficit_next[q] + DEFICIT_W'(refund_q);
      end
      if (charge_valid_q && charge_queue_q == QUEUE_W'(q)) begin
        deficit_next[q] = deficit_next[q] - DEFICIT_W'(charge_q);
      end

      // A top-up finds every backlogged queue at zero or below. The limit
      // acts only in the cycles after a cap change, before the shift follows.
      // A queue with no job ready is raised only out of debt, so it cannot
      // save credit while it is away.
      topped_up[q] = deficit_next[q] + DEFICIT_W'(topup_q[q]);
      if (replenish && queue_backlog[q]) begin
        deficit_next[q] = (topped_up[q] > deficit_max) ? deficit_max : topped_up[q];
      end else if (replenish && deficit_next[q] < 0) begin
        deficit_next[q] = (topped_up[q] > 0) ? '0 : topped_up[q];
      end

      // An empty queue keeps only a debt, as in the min-sum arbiter.
      if (((!queue_listed[q] && !charge_pending[q]) || (refund_pending[q] && queue_empty_q[q]))
          && deficit_next[q] > 0) begin
        deficit_next[q] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        deficit_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        deficit_q[q] <= deficit_next[q];
      end
    end
  end

  // ===========================================================================
  // Pick among eligible queues
  // ===========================================================================

  logic pick_hold;
  logic rr_grant_valid;

  // Pick held for a landing refund
  assign pick_hold = |refund_waiting;

  lsh_sched_rr #(
      .N(NUM_QUEUES)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (pick_enable && !pick_hold),
      .grant_valid(rr_grant_valid),
      .grant_index(grant_queue)
  );

  assign grant_valid = rr_grant_valid && !pick_hold;

endmodule

// =============================================================================
// lsh_sched_wdrr.sv : deficit round robin charged in engine cycles
// =============================================================================

module lsh_sched_wdrr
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

    // Settings
    input logic               regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t        regs_all_tbl_wr,
    input logic               regs_all_active_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    // Caps and reservations belong to admission.
    input lsh_qcfg_t          regs_sched_qcfg      [NUM_QUEUES],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [15:0] regs_sched_quantum,

    // Queue backlog
    input logic [NUM_QUEUES-1:0] queue_backlog,
    input logic [NUM_QUEUES-1:0] queue_listed,

    // Pick, narrowed to one queue after a revoke
    input  logic                    pick_enable,
    input  logic [ NUM_ENGINES-1:0] engine_free,
    output logic [ENGINE_IDX_W-1:0] pick_engine,
    input  logic                    force_valid,
    input  logic [     QUEUE_W-1:0] force_queue,
    output logic                    grant_valid,
    output logic [     QUEUE_W-1:0] grant_queue,
    output logic [  NUM_QUEUES-1:0] eligible,
    output logic [  NUM_QUEUES-1:0] refunded_eligible,
    output logic [    CREDIT_W-1:0] queue_credit     [NUM_QUEUES],
    output logic [    CREDIT_W-1:0] queue_credit_max,

    // Charge and refund
    input logic                            fetch_valid,
    input logic         [ENGINE_IDX_W-1:0] fetch_engine,
    /* verilator lint_off UNUSEDSIGNAL */
    // The charge needs only the queue, bank and profile.
    input lsh_job_ctx_t                    fetch_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            engine_sched_start_valid[NUM_ENGINES],
    input logic                            engine_sched_end_valid  [NUM_ENGINES],
    input logic         [     CYCLE_W-1:0] engine_sched_end_cycles [NUM_ENGINES],
    input logic                            revoke_hit_valid        [NUM_ENGINES],

    // Jobs held by each engine
    output logic               active_valid[NUM_ENGINES],
    output logic [QUEUE_W-1:0] active_queue[NUM_ENGINES],
    output logic               loaded_valid[NUM_ENGINES],
    output logic [QUEUE_W-1:0] loaded_queue[NUM_ENGINES],
    output logic [ SLOT_W-1:0] loaded_slot [NUM_ENGINES],
    output logic               loaded_cross[NUM_ENGINES],
    output logic               start_valid [NUM_ENGINES],
    output logic [QUEUE_W-1:0] start_queue [NUM_ENGINES]
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NUM_BANKS = 2;
  localparam int CHARGE_W = CYCLE_W;
  localparam int DEFICIT_W = CREDIT_W + 2;
  localparam int PROFILE_WORDS_W = 2;
  localparam int QUANTUM_W = 16;
  localparam int TOPUP_SHIFT_W = $clog2(QUANTUM_W);
  localparam int WEIGHT_W = CREDIT_W - QUANTUM_W;

  // ===========================================================================
  // Capped-decode charge of every profile
  // ===========================================================================

  logic [   ITER_W-1:0] profile_cap_q     [NUM_BANKS][NUM_PROFILES];
  logic [ CHARGE_W-1:0] charge_max_q;
  logic                 cap_write;
  logic [PROFILE_W-1:0] cap_write_profile;

  assign cap_write = regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_PROFILE
      && regs_all_tbl_wr.index[PROFILE_WORDS_W-1:0] == '0;
  assign cap_write_profile = regs_all_tbl_wr.index[PROFILE_WORDS_W+:PROFILE_W];

  // Caps start at the largest value so that a charge is never too small.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < NUM_PROFILES; p++) begin
          profile_cap_q[b][p] <= ITER_W'(MAX_ITER);
        end
      end
    end else if (cap_write) begin
      profile_cap_q[regs_all_tbl_wr.bank][cap_write_profile] <= regs_all_tbl_wr.data[ITER_W-1:0];
    end
  end

  // The engine runs a cap of zero as one iteration and limits larger caps.
  function automatic logic [CHARGE_W-1:0] capped_decode(input logic [ITER_W-1:0] cap);
    logic [ITER_W-1:0] iterations;
    iterations = cap;
    if (cap == '0) begin
      iterations = ITER_W'(1);
    end else if (cap > ITER_W'(MAX_ITER)) begin
      iterations = ITER_W'(MAX_ITER);
    end
    return CHARGE_W'(iterations) * CHARGE_W'(ITER_CYCLES) + CHARGE_W'(FILL_CYCLES);
  endfunction

  // Longest active profile
  logic [ITER_W-1:0] cap_max;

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
      charge_max_q <= capped_decode(ITER_W'(MAX_ITER));
    end else begin
      charge_max_q <= capped_decode(cap_max);
    end
  end

  // ===========================================================================
  // Charge and refund
  // ===========================================================================

  logic                  charge_valid_q;
  logic [   QUEUE_W-1:0] charge_queue_q;
  logic [  CHARGE_W-1:0] charge_q;
  logic [NUM_QUEUES-1:0] charge_pending;
  logic [NUM_QUEUES-1:0] picked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= 1'b0;
      charge_queue_q <= '0;
      charge_q       <= '0;
    end else begin
      charge_valid_q <= fetch_valid;
      if (fetch_valid) begin
        charge_queue_q <= fetch_ctx.queue;
        charge_q       <= capped_decode(profile_cap_q[fetch_ctx.bank][fetch_ctx.profile]);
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

  logic [ENGINE_IDX_W-1:0] fetch_engine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_engine_q <= '0;
    end else if (fetch_valid) begin
      fetch_engine_q <= fetch_engine;
    end
  end

  // ===========================================================================
  // Jobs held by each engine
  // ===========================================================================

  logic                  active_valid_q [NUM_ENGINES];
  logic [   QUEUE_W-1:0] active_queue_q [NUM_ENGINES];
  logic [  CHARGE_W-1:0] active_charge_q[NUM_ENGINES];
  logic                  loaded_valid_q [NUM_ENGINES];
  logic [   QUEUE_W-1:0] loaded_queue_q [NUM_ENGINES];
  logic [    SLOT_W-1:0] loaded_slot_q  [NUM_ENGINES];
  logic [  CHARGE_W-1:0] loaded_charge_q[NUM_ENGINES];
  logic [  WEIGHT_W-1:0] active_weight_q[NUM_ENGINES];
  logic [  WEIGHT_W-1:0] loaded_weight_q[NUM_ENGINES];
  logic                  loaded_cross_q [NUM_ENGINES];
  logic [  WEIGHT_W-1:0] weight_q       [ NUM_QUEUES];
  logic [    SLOT_W-1:0] charge_slot_q;
  logic                  refund_valid_q [NUM_ENGINES];
  logic [   QUEUE_W-1:0] refund_queue_q [NUM_ENGINES];
  logic [  CHARGE_W-1:0] refund_q       [NUM_ENGINES];
  logic [NUM_QUEUES-1:0] decoding_other [NUM_ENGINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_slot_q <= '0;
    end else if (fetch_valid) begin
      charge_slot_q <= fetch_ctx.jid.slot;
    end
  end

  // Queues decoding on the other engines
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      decoding_other[e] = '0;
      for (int other = 0; other < NUM_ENGINES; other++) begin
        if (other != e && active_valid_q[other]) begin
          decoding_other[e][active_queue_q[other]] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic                push;
    logic                start;
    logic                end_active;
    logic                end_loaded;
    logic [CHARGE_W-1:0] end_charge;
    logic [CHARGE_W-1:0] refund_end;
    logic                refund_valid;
    logic                behind_valid;
    logic [ QUEUE_W-1:0] behind_queue;
    logic                push_cross;

    assign push = charge_valid_q && fetch_engine_q == ENGINE_IDX_W'(e);
    assign start = engine_sched_start_valid[e] && loaded_valid_q[e];

    // An end with zero cycles belongs to a loaded job that never decoded.
    assign end_active = engine_sched_end_valid[e] && active_valid_q[e]
        && (engine_sched_end_cycles[e] != '0 || !loaded_valid_q[e]);
    assign end_loaded = engine_sched_end_valid[e] && !end_active && loaded_valid_q[e];
    assign end_charge = end_active ? active_charge_q[e] : loaded_charge_q[e];
    assign refund_end = (engine_sched_end_cycles[e] < end_charge)
        ? end_charge - engine_sched_end_cycles[e] : '0;

    // Job pushed behind another queue's decode while its own queue decodes
    // on another engine, which only a larger weight allows
    assign behind_valid = start || (active_valid_q[e] && !end_active);
    assign behind_queue = start ? loaded_queue_q[e] : active_queue_q[e];
    assign push_cross = behind_valid && behind_queue != charge_queue_q
        && decoding_other[e][charge_queue_q];

    // The end cycles come late from the engine, so the refund is registered
    // here and reaches the deficit one cycle after the end or revoke.
    assign refund_valid = end_active || end_loaded || revoke_hit_valid[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refund_valid_q[e] <= 1'b0;
        refund_queue_q[e] <= '0;
        refund_q[e]       <= '0;
      end else begin
        refund_valid_q[e] <= refund_valid;
        if (refund_valid) begin
          refund_queue_q[e] <= end_active ? active_queue_q[e] : loaded_queue_q[e];
          refund_q[e]       <= revoke_hit_valid[e] ? loaded_charge_q[e] : refund_end;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_valid_q[e]  <= 1'b0;
        active_queue_q[e]  <= '0;
        active_charge_q[e] <= '0;
        loaded_valid_q[e]  <= 1'b0;
        loaded_queue_q[e]  <= '0;
        loaded_slot_q[e]   <= '0;
        loaded_charge_q[e] <= '0;
        active_weight_q[e] <= '0;
        loaded_weight_q[e] <= '0;
        loaded_cross_q[e]  <= 1'b0;
      end else begin
        // decoding job
        if (start) begin
          active_valid_q[e]  <= 1'b1;
          active_queue_q[e]  <= loaded_queue_q[e];
          active_charge_q[e] <= loaded_charge_q[e];
          active_weight_q[e] <= loaded_weight_q[e];
        end else if (end_active) begin
          active_valid_q[e] <= 1'b0;
        end

        // loaded job
        if (push) begin
          loaded_valid_q[e]  <= 1'b1;
          loaded_queue_q[e]  <= charge_queue_q;
          loaded_slot_q[e]   <= charge_slot_q;
          loaded_charge_q[e] <= charge_q;
          loaded_weight_q[e] <= weight_q[charge_queue_q];
          loaded_cross_q[e]  <= push_cross;
        end else if (start || end_loaded || revoke_hit_valid[e]) begin
          loaded_valid_q[e] <= 1'b0;
        end
      end
    end

    assign active_valid[e] = active_valid_q[e];
    assign active_queue[e] = active_queue_q[e];
    assign loaded_valid[e] = loaded_valid_q[e];
    assign loaded_queue[e] = loaded_queue_q[e];
    assign loaded_slot[e]  = loaded_slot_q[e];
    assign loaded_cross[e] = loaded_cross_q[e];
    assign start_valid[e]  = start;
    assign start_queue[e]  = loaded_queue_q[e];
  end

  // ===========================================================================
  // Engine pick and queues holding an engine
  // ===========================================================================

  logic [ NUM_QUEUES-1:0] decoding_any;
  logic [ NUM_QUEUES-1:0] bank_open     [NUM_ENGINES];
  logic [ NUM_QUEUES-1:0] placeable;
  logic [NUM_ENGINES-1:0] engine_fits;
  logic                   engine_any;
  logic [ NUM_QUEUES-1:0] topup_counted;

  always_comb begin
    decoding_any = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (active_valid_q[e]) begin
        decoding_any[active_queue_q[e]] = 1'b1;
      end
    end
  end

  // A queue that is decoding on one engine is loaded behind another queue's
  // decode on the other only if its weight is the larger. At equal weights
  // each backlogged queue keeps its own engine, which frees a bank sooner
  // than the other queue's capped decode can end. A job loaded across is
  // marked so that the revoke check can give its bank to a queue that holds
  // no job on an engine.
  always_comb begin
    placeable = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        bank_open[e][q] = !active_valid_q[e] || active_queue_q[e] == QUEUE_W'(q)
            || !decoding_any[q] || weight_q[q] > active_weight_q[e];
      end
      engine_fits[e] = engine_free[e] && ((eligible & bank_open[e]) != '0);
      if (engine_free[e]) begin
        placeable = placeable | bank_open[e];
      end
    end
  end

  // The pick goes to the lowest free engine that an eligible queue may
  // enter, otherwise to the lowest free engine.
  always_comb begin
    pick_engine = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (engine_free[e]) begin
        pick_engine = ENGINE_IDX_W'(e);
      end
    end
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (engine_fits[e]) begin
        pick_engine = ENGINE_IDX_W'(e);
      end
    end
  end

  assign engine_any = |engine_free;

  // An eligible queue barred from every idle bank does not hold back the
  // top-up of the queues that may enter one, so that bank is not left empty
  // while they wait. With no idle bank, or none open to a backlogged queue,
  // every eligible queue counts.
  always_comb begin
    topup_counted = '1;
    if (engine_any && (queue_backlog & placeable) != '0) begin
      topup_counted = placeable;
    end
  end

  // ===========================================================================
  // Top-up credit
  // ===========================================================================

  logic [     WEIGHT_W-1:0] weight_max;
  logic [     WEIGHT_W-1:0] weight_max_q;
  logic [    QUANTUM_W-1:0] quantum_q;
  logic [     CREDIT_W-1:0] credit_max_q;
  logic [    QUANTUM_W-1:0] shift_fits;
  logic [    QUANTUM_W-1:0] shift_fits_q;
  logic [TOPUP_SHIFT_W-1:0] shift;
  logic [TOPUP_SHIFT_W-1:0] shift_q;
  logic [     CREDIT_W-1:0] credit_q      [NUM_QUEUES];
  logic [     CREDIT_W-1:0] topup_credit_q[NUM_QUEUES];

  // Largest weight, as a tree of compares so that 32 queues take five levels
  logic [     WEIGHT_W-1:0] weight_tree   [NUM_QUEUES];

  always_comb begin
    weight_tree = weight_q;
    for (int span = 1; span < NUM_QUEUES; span = span * 2) begin
      for (int q = 0; q + span < NUM_QUEUES; q = q + 2 * span) begin
        if (weight_tree[q+span] > weight_tree[q]) begin
          weight_tree[q] = weight_tree[q+span];
        end
      end
    end
    weight_max = weight_tree[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        weight_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        weight_q[q] <= regs_sched_qcfg[q].weight;
      end
    end
  end

  // Shifts whose credit of the largest weight fits under one capped decode
  always_comb begin
    for (int s = 0; s < QUANTUM_W; s++) begin
      shift_fits[s] = (credit_max_q >> s) <= CREDIT_W'(charge_max_q);
    end
  end

  always_comb begin
    shift = TOPUP_SHIFT_W'(QUANTUM_W - 1);
    for (int s = QUANTUM_W - 1; s >= 0; s--) begin
      if (shift_fits_q[s]) begin
        shift = TOPUP_SHIFT_W'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_max_q <= '0;
      quantum_q    <= '0;
      credit_max_q <= '0;
      shift_fits_q <= '0;
      shift_q      <= '0;
    end else begin
      weight_max_q <= weight_max;
      quantum_q    <= regs_sched_quantum;
      credit_max_q <= CREDIT_W'(weight_max_q) * CREDIT_W'(quantum_q);
      shift_fits_q <= shift_fits;
      shift_q      <= shift;
    end
  end

  // Credit per queue. The limit at one capped decode acts only for the few
  // cycles after a write to QCFG, QUANTUM or a profile, while the shift is
  // formed again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        credit_q[q]       <= '0;
        topup_credit_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        credit_q[q] <= CREDIT_W'(regs_sched_qcfg[q].weight) * CREDIT_W'(regs_sched_quantum);
        if ((credit_q[q] >> shift_q) > CREDIT_W'(charge_max_q)) begin
          topup_credit_q[q] <= CREDIT_W'(charge_max_q);
        end else begin
          topup_credit_q[q] <= credit_q[q] >> shift_q;
        end
      end
    end
  end

  // The first-pass arbiter tops up by weight x QUANTUM.
  assign queue_credit = credit_q;
  assign queue_credit_max = credit_max_q;

  // ===========================================================================
  // Deficits
  // ===========================================================================

  logic signed [ DEFICIT_W-1:0] deficit_q      [NUM_QUEUES];
  logic                         replenish;
  logic        [NUM_QUEUES-1:0] refund_pending;
  logic        [NUM_QUEUES-1:0] refund_waiting;
  logic        [NUM_QUEUES-1:0] queue_empty_q;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = queue_backlog[q] && !deficit_q[q][DEFICIT_W-1] && !charge_pending[q];
    end
  end

  // Queues with a refund landing
  always_comb begin
    refund_pending = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (refund_valid_q[e]) begin
        refund_pending[refund_queue_q[e]] = 1'b1;
      end
    end
  end

  // A backlogged queue in debt may turn eligible when its refund lands. The
  // top-up and the pick wait for that cycle, so that they see the queue as
  // they would have in the cycle after the end.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refund_waiting[q] = refund_pending[q] && queue_backlog[q] && deficit_q[q][DEFICIT_W-1]
          && !charge_pending[q];
    end
  end

  // Top-up when none may go, also with no job ready anywhere so that debts
  // are paid back while the engines idle. A queue barred from the idle bank
  // may be eligible with a refund landing, and its top-up then waits for it
  // too.
  assign replenish = !(|(eligible & topup_counted)) && !(|charge_pending)
      && !(|(refund_pending & queue_backlog));

  // Empty queues, kept for the refunds that land one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_empty_q <= '0;
    end else begin
      queue_empty_q <= ~queue_listed & ~charge_pending;
    end
  end

  logic signed [DEFICIT_W-1:0] deficit_refunded[NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] deficit_next    [NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] topped_up       [NUM_QUEUES];
  logic signed [DEFICIT_W-1:0] deficit_limit;

  assign deficit_limit = $signed(DEFICIT_W'(charge_max_q) << 1);

  // Deficits with the refunds in the register stage
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      deficit_refunded[q] = deficit_q[q];
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (refund_valid_q[e] && refund_queue_q[e] == QUEUE_W'(q)) begin
          deficit_refunded[q] = deficit_refunded[q] + DEFICIT_W'(refund_q[e]);
        end
      end
    end
  end

  // The revoke check decides a cycle ahead of the end, so it counts a refund
  // that lands in that cycle.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      refunded_eligible[q] = queue_backlog[q] && !deficit_refunded[q][DEFICIT_W-1]
          && !charge_pending[q];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      deficit_next[q] = deficit_refunded[q];
      if (charge_valid_q && charge_queue_q == QUEUE_W'(q)) begin
        deficit_next[q] = deficit_next[q] - DEFICIT_W'(charge_q);
      end

      // A queue that may enter an idle bank is in debt here, so only a queue
      // barred from every idle bank can reach the limit of two capped
      // decodes. Such a queue decodes on an engine of its own and spends its
      // credit there.
      topped_up[q] = deficit_next[q] + DEFICIT_W'(topup_credit_q[q]);
      if (replenish && queue_backlog[q]) begin
        if (topped_up[q] <= deficit_limit) begin
          deficit_next[q] = topped_up[q];
        end else if (deficit_next[q] < deficit_limit) begin
          deficit_next[q] = deficit_limit;
        end
      end

      // A queue with no job ready pays back its debt at the rate of its
      // weight, as if it had stayed backlogged, but gains no credit. A queue
      // that drains between its jobs is then charged its decodes in full.
      if (replenish && !queue_backlog[q] && deficit_next[q] < 0) begin
        deficit_next[q] = (topped_up[q] < 0) ? topped_up[q] : '0;
      end

      // An empty queue keeps only a debt. A refund lands one cycle after its
      // end, so a queue that was empty at the end loses it even when a job
      // has been listed since.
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

  logic [NUM_QUEUES-1:0] pick_request;
  logic                  pick_hold;
  logic                  rr_grant_valid;

  always_comb begin
    pick_request = eligible & bank_open[pick_engine];
    if (force_valid && eligible[force_queue]) begin
      pick_request = '0;
      pick_request[force_queue] = 1'b1;
    end
  end

  // Pick held for a landing refund
  assign pick_hold = |refund_waiting;

  lsh_sched_rr #(
      .N(NUM_QUEUES)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .advance    (pick_enable && !pick_hold),
      .grant_valid(rr_grant_valid),
      .grant_index(grant_queue)
  );

  assign grant_valid = rr_grant_valid && !pick_hold;

endmodule

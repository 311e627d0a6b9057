// =============================================================================
// lsh_intake.sv : descriptor checks, queues and completion ring
// =============================================================================

module lsh_intake
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor stream
    input  logic [DESC_W-1:0] s_axis_desc_tdata,
    input  logic              s_axis_desc_tvalid,
    output logic              s_axis_desc_tready,

    // Registers
    input  logic                        regs_all_enable,
    input  logic       [NUM_QUEUES-1:0] regs_intake_queue_enable,
    input  logic       [    ADDR_W-1:0] regs_intake_ring_base,
    input  logic       [           3:0] regs_intake_ring_size,
    input  logic       [          15:0] regs_intake_ring_cons,
    input  logic                        regs_intake_ring_clear,
    input  logic       [          31:0] regs_intake_coalesce,
    output logic       [          15:0] intake_regs_ring_prod,
    output logic                        intake_regs_irq_completion,
    output logic                        intake_regs_busy,
    output logic                        intake_regs_event_valid,
    output lsh_event_t                  intake_regs_event,

    // Scheduler
    output logic      [NUM_QUEUES-1:0] intake_sched_nonempty,
    input  logic                       sched_intake_peek_valid,
    input  logic      [   QUEUE_W-1:0] sched_intake_peek_queue,
    output logic                       intake_sched_peek_ready,
    output logic                       intake_sched_head_valid,
    output lsh_desc_t                  intake_sched_head,
    input  logic                       sched_intake_pop,

    // Output
    output logic                     intake_output_reject_valid,
    input  logic                     intake_output_reject_ready,
    output lsh_reject_t              intake_output_reject,
    output logic        [ADDR_W-1:0] intake_output_ring_addr,
    output logic                     intake_output_ring_phase,
    output logic                     intake_output_ring_space,
    input  logic                     output_intake_ring_advance
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================

  localparam int QRAM_DEPTH = NUM_QUEUES * QUEUE_DEPTH;
  localparam int QRAM_ADDR_W = QUEUE_W + QDEPTH_W;
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int DEST_ALIGN_W = 5;

  // one-hot peek states
  localparam int PEEK_STATE_W = 3;
  localparam logic [PEEK_STATE_W-1:0] PEEK_IDLE = 3'b001;
  localparam logic [PEEK_STATE_W-1:0] PEEK_READ = 3'b010;
  localparam logic [PEEK_STATE_W-1:0] PEEK_DELIVER = 3'b100;

  // ===========================================================================
  // Queue pointers
  // ===========================================================================

  logic [NUM_QUEUES-1:0]               queue_push;
  logic [NUM_QUEUES-1:0]               queue_pop;
  logic [NUM_QUEUES-1:0][QDEPTH_W-1:0] queue_wr_ptr;
  logic [NUM_QUEUES-1:0][QDEPTH_W-1:0] queue_rd_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic [NUM_QUEUES-1:0][QCOUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0]               queue_empty;
  logic [NUM_QUEUES-1:0]               queue_full;
  logic [NUM_QUEUES-1:0]               queue_repaired;
  logic [NUM_QUEUES-1:0]               queue_fatal;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    lsh_dup_ptrs #(
        .DEPTH(QUEUE_DEPTH)
    ) u_ptrs (
        .clk         (clk),
        .rst_n       (rst_n),
        .push        (queue_push[q]),
        .pop         (queue_pop[q]),
        .wr_ptr      (queue_wr_ptr[q]),
        .rd_ptr      (queue_rd_ptr[q]),
        .count       (queue_count[q]),
        .empty       (queue_empty[q]),
        .full        (queue_full[q]),
        .ptr_repaired(queue_repaired[q]),
        .ptr_fatal   (queue_fatal[q])
    );
  end

  assign intake_sched_nonempty = ~queue_empty;

  // ===========================================================================
  // Peek control
  // ===========================================================================

  logic [PEEK_STATE_W-1:0] peek_state_q;
  logic [PEEK_STATE_W-1:0] peek_state_next;
  logic                    peek_illegal;
  logic                    peek_open_q;
  logic [     QUEUE_W-1:0] peek_queue_q;
  logic [     QUEUE_W-1:0] head_queue_q;
  logic                    peek_take;
  logic                    peek_read;
  logic                    peek_deliver;
  logic                    pop_take;
  logic                    pop_bypass;
  logic [    QDEPTH_W-1:0] peek_rd_ptr;

  lsh_fsm_check #(
      .WIDTH(PEEK_STATE_W)
  ) u_peek_check (
      .state  (peek_state_q),
      .illegal(peek_illegal)
  );

  assign intake_sched_peek_ready = rst_n && !peek_illegal && (peek_state_q == PEEK_IDLE);
  assign peek_take = sched_intake_peek_valid && intake_sched_peek_ready;
  assign peek_read = !peek_illegal && (peek_state_q == PEEK_READ);
  assign peek_deliver = !peek_illegal && (peek_state_q == PEEK_DELIVER);

  // The pop names the queue of the last head delivered. A pop that meets the
  // read of the same queue moves the read address past the popped entry.
  assign pop_take = sched_intake_pop && !queue_empty[head_queue_q];
  assign pop_bypass = pop_take && (head_queue_q == peek_queue_q);
  assign peek_rd_ptr = queue_rd_ptr[peek_queue_q] + QDEPTH_W'(pop_bypass);

  // A dead state restarts in idle, or replays the read of a peek that was
  // taken and not yet answered.
  always_comb begin
    peek_state_next = peek_state_q;
    if (peek_illegal) begin
      peek_state_next = peek_open_q ? PEEK_READ : PEEK_IDLE;
    end else begin
      unique case (peek_state_q)
        PEEK_IDLE:    if (peek_take) peek_state_next = PEEK_READ;
        PEEK_READ:    peek_state_next = PEEK_DELIVER;
        PEEK_DELIVER: peek_state_next = PEEK_IDLE;
        default:      peek_state_next = PEEK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_state_q <= PEEK_IDLE;
      peek_open_q  <= 1'b0;
      peek_queue_q <= '0;
      head_queue_q <= '0;
    end else begin
      peek_state_q <= peek_state_next;
      if (peek_take || peek_deliver) begin
        peek_open_q <= peek_take;
      end
      if (peek_take) begin
        peek_queue_q <= sched_intake_peek_queue;
      end
      if (peek_deliver) begin
        head_queue_q <= peek_queue_q;
      end
    end
  end

  assign intake_sched_head_valid = peek_deliver;

  // ===========================================================================
  // Descriptor stage
  // ===========================================================================

  lsh_desc_t                 desc_in;
  logic                      desc_in_bad;
  logic                      desc_valid_q1;
  lsh_desc_t                 desc_q1;
  logic                      desc_bad_q1;
  logic        [QUEUE_W-1:0] desc_queue;
  lsh_status_e               desc_status;
  logic                      desc_reject;
  logic                      desc_leave;
  logic                      desc_write;
  logic                      desc_take;
  logic                      reject_valid_q;
  lsh_reject_t               reject_q;

  assign desc_in = lsh_desc_t'(s_axis_desc_tdata);
  assign desc_in_bad = !(desc_in.opcode inside {DESC_OP_RECOVER, DESC_OP_FIRST_PASS}) ||
      (!desc_in.rebuild && (desc_in.stripe_map != '0)) ||
      (desc_in.reserved_hi != '0) || (desc_in.dest_addr[DEST_ALIGN_W-1:0] != '0);

  // admission checks in order
  assign desc_queue = desc_q1.queue;
  always_comb begin
    desc_status = ST_OK;
    if (desc_bad_q1) begin
      desc_status = ST_BAD_DESCRIPTOR;
    end else if (!regs_intake_queue_enable[desc_queue]) begin
      desc_status = ST_QUEUE_DISABLED;
    end else if (queue_full[desc_queue]) begin
      desc_status = ST_QUEUE_FULL;
    end
  end

  assign desc_reject = (desc_status != ST_OK);

  // The queue write yields the RAM port to a peek read.
  assign desc_leave = desc_valid_q1 && (desc_reject ? !reject_valid_q : !peek_read);
  assign desc_write = desc_leave && !desc_reject;

  assign s_axis_desc_tready = rst_n && regs_all_enable && !reject_valid_q &&
      (!desc_valid_q1 || desc_leave);
  assign desc_take = s_axis_desc_tvalid && s_axis_desc_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q1 <= 1'b0;
    end else if (desc_take || desc_leave) begin
      desc_valid_q1 <= desc_take;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      desc_q1     <= desc_in;
      desc_bad_q1 <= desc_in_bad;
    end
  end

  // ===========================================================================
  // Reject
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_valid_q <= 1'b0;
    end else if ((desc_leave && desc_reject) || intake_output_reject_ready) begin
      reject_valid_q <= desc_leave && desc_reject;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_leave && desc_reject) begin
      reject_q.tag    <= desc_q1.tag;
      reject_q.queue  <= desc_q1.queue;
      reject_q.status <= desc_status;
    end
  end

  assign intake_output_reject_valid = reject_valid_q;
  assign intake_output_reject = reject_q;
  assign intake_regs_busy = desc_valid_q1 || reject_valid_q;

  // ===========================================================================
  // Queue RAM
  // ===========================================================================

  logic                   qram_en;
  logic [QRAM_ADDR_W-1:0] qram_addr;
  logic [     DESC_W-1:0] qram_rdata;

  assign qram_en = peek_read || desc_write;
  assign qram_addr = peek_read ? {peek_queue_q, peek_rd_ptr} :
      {desc_queue, queue_wr_ptr[desc_queue]};

  lsh_ram_1rw #(
      .DEPTH(QRAM_DEPTH),
      .WIDTH(DESC_W)
  ) u_qram (
      .clk  (clk),
      .en   (qram_en),
      .we   (!peek_read),
      .addr (qram_addr),
      .wdata(DESC_W'(desc_q1)),
      .rdata(qram_rdata)
  );

  assign intake_sched_head = lsh_desc_t'(qram_rdata);

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_push[q] = desc_write && (desc_queue == QUEUE_W'(q));
      queue_pop[q]  = pop_take && (head_queue_q == QUEUE_W'(q));
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // One event per cycle leaves, the most severe first. Pointer events name
  // the queue in the slot field.
  logic                    event_valid_q;
  logic       [SLOT_W-1:0] event_slot_q;
  lsh_event_e              event_code_q;
  logic                    event_valid;
  logic       [SLOT_W-1:0] event_slot;
  lsh_event_e              event_code;

  always_comb begin
    event_valid = 1'b0;
    event_slot  = '0;
    event_code  = EV_NONE;
    if (peek_illegal) begin
      event_valid = 1'b1;
      event_slot  = peek_open_q ? SLOT_W'(peek_queue_q) : '0;
      event_code  = EV_FSM_ILLEGAL;
    end
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (queue_repaired[q]) begin
        event_valid = 1'b1;
        event_slot  = SLOT_W'(q);
        event_code  = EV_PTR_REPAIRED;
      end
    end
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (queue_fatal[q]) begin
        event_valid = 1'b1;
        event_slot  = SLOT_W'(q);
        event_code  = EV_PTR_FATAL;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      event_slot_q <= event_slot;
      event_code_q <= event_code;
    end
  end

  assign intake_regs_event_valid = event_valid_q;
  assign intake_regs_event = '{unit: UNIT_INTAKE, slot: event_slot_q, code: event_code_q};

  // ===========================================================================
  // Completion ring
  // ===========================================================================

  lsh_intake_ring u_ring (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_intake_ring_base     (regs_intake_ring_base),
      .regs_intake_ring_size     (regs_intake_ring_size),
      .regs_intake_ring_cons     (regs_intake_ring_cons),
      .regs_intake_ring_clear    (regs_intake_ring_clear),
      .regs_intake_coalesce      (regs_intake_coalesce),
      .output_intake_ring_advance(output_intake_ring_advance),
      .intake_regs_ring_prod     (intake_regs_ring_prod),
      .intake_regs_irq_completion(intake_regs_irq_completion),
      .intake_output_ring_addr   (intake_output_ring_addr),
      .intake_output_ring_phase  (intake_output_ring_phase),
      .intake_output_ring_space  (intake_output_ring_space)
  );

endmodule

// =============================================================================
// lsh_regs.sv : AXI4-Lite register block and table windows
// =============================================================================

module lsh_regs
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes come from WSTRB, and protection is not checked.
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reads are of whole words, and protection is not checked.
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // Broadcast
    output logic        regs_all_tbl_wr_valid,
    output lsh_tbl_wr_t regs_all_tbl_wr,
    output logic        regs_all_enable,
    output logic        regs_all_disabled,
    output logic        regs_all_active_bank,

    // Scheduler
    output logic      [NUM_QUEUES-1:0] regs_sched_queue_enable,
    output lsh_qcfg_t                  regs_sched_qcfg        [NUM_QUEUES],
    output logic      [          15:0] regs_sched_quantum,
    output logic      [NUM_QUEUES-1:0] regs_sched_abort_set,
    input  logic      [NUM_QUEUES-1:0] sched_regs_abort_done,
    input  logic      [SLOT_CNT_W-1:0] sched_regs_slots_used,

    // Retry sequencer
    output logic [          31:0] regs_retry_watchdog,
    output logic [          31:0] regs_retry_rebuild_watchdog,
    output logic                  regs_retry_commit,
    input  logic [SLOT_CNT_W-1:0] retry_regs_bank_use        [2],

    // Intake
    output logic [NUM_QUEUES-1:0] regs_intake_queue_enable,
    output logic [    ADDR_W-1:0] regs_intake_ring_base,
    output logic [           3:0] regs_intake_ring_size,
    output logic [          15:0] regs_intake_ring_cons,
    output logic                  regs_intake_ring_clear,
    output logic [          31:0] regs_intake_coalesce,
    input  logic [          15:0] intake_regs_ring_prod,
    input  logic                  intake_regs_irq_completion,
    input  logic                  intake_regs_busy,

    // Output
    input logic       output_regs_busy,
    input logic       output_regs_count_valid,
    input lsh_count_t output_regs_count,

    // First-pass engine, held at zero until the top level connects it
    input logic bf_regs_fp_unusable = 1'b0,

    // Events
    input logic       intake_regs_event_valid,
    input lsh_event_t intake_regs_event,
    input logic       sched_regs_event_valid,
    input lsh_event_t sched_regs_event,
    input logic       retry_regs_event_valid,
    input lsh_event_t retry_regs_event,
    input logic       assembler_regs_event_valid,
    input lsh_event_t assembler_regs_event,
    input logic       cwbuf_regs_event_valid,
    input lsh_event_t cwbuf_regs_event,
    input logic       engine_regs_event_valid   [NUM_ENGINES],
    input lsh_event_t engine_regs_event         [NUM_ENGINES],
    input logic       output_regs_event_valid,
    input lsh_event_t output_regs_event,
    input logic       bf_regs_event_valid = 1'b0,
    input lsh_event_t bf_regs_event = '0,

    output logic irq
);

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int CSR_W = 5;
  localparam int IRQ_W = 4;

  // Control and status words
  localparam logic [CSR_W-1:0] CSR_ID = 5'd0;
  localparam logic [CSR_W-1:0] CSR_VERSION = 5'd1;
  localparam logic [CSR_W-1:0] CSR_CTRL = 5'd2;
  localparam logic [CSR_W-1:0] CSR_STATUS = 5'd3;
  localparam logic [CSR_W-1:0] CSR_COMMIT = 5'd4;
  localparam logic [CSR_W-1:0] CSR_BANK_USE = 5'd5;
  localparam logic [CSR_W-1:0] CSR_WATCHDOG = 5'd6;
  localparam logic [CSR_W-1:0] CSR_QUANTUM = 5'd7;
  localparam logic [CSR_W-1:0] CSR_QUEUE_ENABLE = 5'd8;
  localparam logic [CSR_W-1:0] CSR_QUEUE_ABORT = 5'd9;
  localparam logic [CSR_W-1:0] CSR_ABORT_DONE = 5'd10;
  localparam logic [CSR_W-1:0] CSR_REBUILD_WDOG = 5'd11;
  localparam logic [CSR_W-1:0] CSR_IRQ_STATUS = 5'd12;
  localparam logic [CSR_W-1:0] CSR_IRQ_ENABLE = 5'd13;
  localparam logic [CSR_W-1:0] CSR_IRQ_COALESCE = 5'd14;
  localparam logic [CSR_W-1:0] CSR_RING_BASE_LO = 5'd16;
  localparam logic [CSR_W-1:0] CSR_RING_BASE_HI = 5'd17;
  localparam logic [CSR_W-1:0] CSR_RING_SIZE = 5'd18;
  localparam logic [CSR_W-1:0] CSR_RING_PROD = 5'd19;
  localparam logic [CSR_W-1:0] CSR_RING_CONS = 5'd20;
  localparam logic [CSR_W-1:0] CSR_ERRLOG = 5'd24;
  localparam logic [CSR_W-1:0] CSR_ERR_COUNT = 5'd25;

  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd4;
  localparam logic [7:0] VERSION_PATCH = 8'd0;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam logic [15:0] QUANTUM_RESET = 16'd64;
  localparam logic [31:0] COALESCE_RESET = 32'h0000_0001;
  localparam logic [31:0] REBUILD_WDOG_RESET = 32'hFFFF_FFFF;
  localparam int QCFG_MAX = NUM_SLOTS;

  // A weight or QUANTUM of zero would leave a queue in debt without credit.
  localparam logic [7:0] WEIGHT_MIN = 8'd1;
  localparam logic [15:0] QUANTUM_MIN = 16'd1;
  localparam logic [15:0] QUANTUM_MAX = 16'hFFFF;

  // IRQ_STATUS bits
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_ABORT_DONE = 2;
  localparam int IRQ_FATAL = 3;

  typedef enum logic [6:0] {
    REGION_NONE     = 7'b0000000,
    REGION_CSR      = 7'b0000001,
    REGION_QCFG     = 7'b0000010,
    REGION_QCOUNT   = 7'b0000100,
    REGION_QSTALL   = 7'b0001000,
    REGION_QFPFAIL  = 7'b0010000,
    REGION_QREBUILT = 7'b0100000,
    REGION_QRBFAIL  = 7'b1000000
  } region_e;

  function automatic logic csr_mapped(input logic [CSR_W-1:0] index);
    unique case (index)
      CSR_ID, CSR_VERSION, CSR_CTRL, CSR_STATUS, CSR_COMMIT, CSR_BANK_USE, CSR_WATCHDOG,
      CSR_QUANTUM, CSR_QUEUE_ENABLE, CSR_QUEUE_ABORT, CSR_ABORT_DONE, CSR_REBUILD_WDOG,
      CSR_IRQ_STATUS, CSR_IRQ_ENABLE, CSR_IRQ_COALESCE, CSR_RING_BASE_LO, CSR_RING_BASE_HI,
      CSR_RING_SIZE, CSR_RING_PROD, CSR_RING_CONS, CSR_ERRLOG, CSR_ERR_COUNT:
      csr_mapped = 1'b1;
      default: csr_mapped = 1'b0;
    endcase
  endfunction

  // Byte bases: CSR 0x000, QCFG 0x100, QCOUNT 0x200, QSTALL 0x400, QFPFAIL
  // 0x480, QREBUILT 0x500, QRBFAIL 0x580. The table windows are decoded in
  // lsh_regs_window.
  function automatic region_e decode_region(input logic [WORD_W-1:0] word);
    region_e region;
    region = REGION_NONE;
    if (word[WORD_W-1:5] == '0) begin
      if (csr_mapped(word[CSR_W-1:0])) region = REGION_CSR;
    end else if (word[WORD_W-1:5] == 9'h002) begin
      region = REGION_QCFG;
    end else if (word[WORD_W-1:7] == 7'h01) begin
      region = REGION_QCOUNT;
    end else if (word[WORD_W-1:5] == 9'h008) begin
      region = REGION_QSTALL;
    end else if (word[WORD_W-1:5] == 9'h009) begin
      region = REGION_QFPFAIL;
    end else if (word[WORD_W-1:5] == 9'h00A) begin
      region = REGION_QREBUILT;
    end else if (word[WORD_W-1:5] == 9'h00B) begin
      region = REGION_QRBFAIL;
    end
    return region;
  endfunction

  // ===========================================================================
  // AXI4-Lite channels
  // ===========================================================================

  logic                   wr_go;
  logic [     WORD_W-1:0] wr_word;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic [AXIL_STRB_W-1:0] wr_strb;
  logic                   wr_error;
  logic                   wr_commit;
  logic                   rd_go;
  logic [     WORD_W-1:0] rd_word;
  logic [AXIL_DATA_W-1:0] rd_data;
  logic                   rd_error;
  logic                   axil_fsm_illegal;

  lsh_regs_axil u_axil (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .write_go        (wr_go),
      .write_word      (wr_word),
      .write_data      (wr_data),
      .write_strb      (wr_strb),
      .write_error     (wr_error),
      .read_go         (rd_go),
      .read_word       (rd_word),
      .read_data       (rd_data),
      .read_error      (rd_error),
      .axil_fsm_illegal(axil_fsm_illegal)
  );

  assign wr_commit = wr_go && !wr_error;

  // ===========================================================================
  // Register state
  // ===========================================================================

  logic                         ctrl_enable_q;
  logic                         active_bank_q;
  logic                         fatal_q;
  logic                         disabled_q;
  logic       [           31:0] watchdog_q;
  logic       [           31:0] rebuild_watchdog_q;
  logic       [           15:0] quantum_q;
  logic       [ NUM_QUEUES-1:0] queue_enable_q;
  logic       [ NUM_QUEUES-1:0] queue_abort_q;
  logic       [ NUM_QUEUES-1:0] abort_done_q;
  logic       [      IRQ_W-1:0] irq_status_q;
  logic       [      IRQ_W-1:0] irq_enable_q;
  logic       [           31:0] coalesce_q;
  logic       [     ADDR_W-6:0] ring_base_q;
  logic       [            3:0] ring_size_q;
  logic       [           15:0] ring_cons_q;
  lsh_qcfg_t                    qcfg_q             [NUM_QUEUES];
  logic                         log_pop;
  logic                         window_write_hit;
  logic                         window_write_error;
  logic                         window_read_hit;
  logic                         window_fsm_illegal;
  logic                         log_head_valid;
  lsh_event_t                   log_head;
  logic       [           15:0] log_err_count;
  logic                         log_event_seen;
  logic                         log_fatal_seen;

  // ===========================================================================
  // Write decode and checks
  // ===========================================================================

  region_e                      wr_region;
  logic       [      CSR_W-1:0] wr_csr;
  logic       [AXIL_DATA_W-1:0] wr_mask;
  logic                         wr_full_strb;
  logic                         wr_bank_busy;
  logic       [    QUEUE_W-1:0] wr_queue;
  logic       [AXIL_DATA_W-1:0] wr_merged;
  logic       [AXIL_DATA_W-1:0] wr_old;
  lsh_qcfg_t                    wr_qcfg;

  assign wr_region = decode_region(wr_word);
  assign wr_csr = wr_word[CSR_W-1:0];
  assign wr_queue = wr_word[QUEUE_W-1:0];
  assign wr_full_strb = &wr_strb;
  assign wr_bank_busy = (retry_regs_bank_use[!active_bank_q] != '0);

  always_comb begin
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb[b]}};
    end
  end

  // Old value for WSTRB merging
  always_comb begin
    wr_old = '0;
    if (wr_region == REGION_QCFG) begin
      wr_old = 32'({
        qcfg_q[wr_queue].cap, 2'b00, qcfg_q[wr_queue].reservation, qcfg_q[wr_queue].weight
      });
    end else begin
      unique case (wr_csr)
        CSR_CTRL:         wr_old = 32'(ctrl_enable_q);
        CSR_WATCHDOG:     wr_old = watchdog_q;
        CSR_REBUILD_WDOG: wr_old = rebuild_watchdog_q;
        CSR_QUANTUM:      wr_old = 32'(quantum_q);
        CSR_QUEUE_ENABLE: wr_old = 32'(queue_enable_q);
        CSR_IRQ_ENABLE:   wr_old = 32'(irq_enable_q);
        CSR_IRQ_COALESCE: wr_old = coalesce_q;
        CSR_RING_BASE_LO: wr_old = {ring_base_q[26:0], 5'b0};
        CSR_RING_BASE_HI: wr_old = 32'(ring_base_q[ADDR_W-6:27]);
        CSR_RING_SIZE:    wr_old = 32'(ring_size_q);
        CSR_RING_CONS:    wr_old = 32'(ring_cons_q);
        default:          wr_old = '0;
      endcase
    end
  end

  assign wr_merged = (wr_old & ~wr_mask) | (wr_data & wr_mask);

  assign wr_qcfg.weight = wr_merged[7:0];
  assign wr_qcfg.reservation = SLOT_CNT_W'(wr_merged[13:8]);
  assign wr_qcfg.cap = SLOT_CNT_W'(wr_merged[21:16]);

  always_comb begin
    wr_error = 1'b0;
    unique case (wr_region)
      REGION_NONE: wr_error = !window_write_hit || window_write_error;
      REGION_QCOUNT, REGION_QSTALL, REGION_QFPFAIL, REGION_QREBUILT, REGION_QRBFAIL:
      wr_error = 1'b1;
      REGION_QCFG: begin
        wr_error = (wr_qcfg.cap > SLOT_CNT_W'(QCFG_MAX)) ||
            (wr_qcfg.reservation > SLOT_CNT_W'(QCFG_MAX)) || (wr_qcfg.weight < WEIGHT_MIN);
      end
      REGION_CSR: begin
        unique case (wr_csr)
          CSR_CTRL: wr_error = wr_merged[0] && (ring_size_q == '0);
          CSR_COMMIT, CSR_WATCHDOG, CSR_QUEUE_ENABLE, CSR_QUEUE_ABORT, CSR_ABORT_DONE,
          CSR_IRQ_STATUS, CSR_IRQ_ENABLE, CSR_IRQ_COALESCE:
          wr_error = 1'b0;
          // The upper compare is constant while QUANTUM_MAX is the top of the
          // field, and is waived.
          /* verilator lint_off CMPCONST */
          CSR_QUANTUM: begin
            wr_error = (wr_merged[15:0] < QUANTUM_MIN) || (wr_merged[15:0] > QUANTUM_MAX);
          end
          /* verilator lint_on CMPCONST */
          CSR_RING_BASE_LO, CSR_RING_BASE_HI: wr_error = !disabled_q;
          CSR_RING_SIZE: begin
            wr_error = !disabled_q || (wr_merged[3:0] == '0);
          end
          CSR_RING_CONS: wr_error = (17'(wr_merged[15:0]) >= (17'd1 << ring_size_q));
          CSR_REBUILD_WDOG: wr_error = (wr_merged == '0);
          default: wr_error = 1'b1;
        endcase
      end
      default: wr_error = 1'b1;
    endcase
  end

  // ===========================================================================
  // Write strobes
  // ===========================================================================

  logic wr_csr_commit;
  logic wr_qcfg_commit;
  logic wr_ring_clear;
  logic bank_flip;

  assign wr_csr_commit = wr_commit && (wr_region == REGION_CSR);
  assign wr_qcfg_commit = wr_commit && (wr_region == REGION_QCFG);
  assign wr_ring_clear  = wr_csr_commit &&
      ((wr_csr == CSR_RING_BASE_LO) || (wr_csr == CSR_RING_BASE_HI) || (wr_csr == CSR_RING_SIZE));
  assign bank_flip = wr_csr_commit && (wr_csr == CSR_COMMIT) && wr_strb[0] && wr_data[0];

  logic [NUM_QUEUES-1:0] abort_write_bits;
  logic [NUM_QUEUES-1:0] abort_new_bits;
  logic [NUM_QUEUES-1:0] abort_done_clear_bits;
  logic [     IRQ_W-1:0] irq_clear_bits;

  assign abort_write_bits = (wr_csr_commit && (wr_csr == CSR_QUEUE_ABORT)) ?
      NUM_QUEUES'(wr_data & wr_mask) : '0;
  assign abort_new_bits = abort_write_bits & ~queue_abort_q;
  assign abort_done_clear_bits = (wr_csr_commit && (wr_csr == CSR_ABORT_DONE)) ?
      NUM_QUEUES'(wr_data & wr_mask) : '0;
  assign irq_clear_bits = (wr_csr_commit && (wr_csr == CSR_IRQ_STATUS)) ?
      wr_data[IRQ_W-1:0] & wr_mask[IRQ_W-1:0] : '0;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q      <= 1'b0;
      watchdog_q         <= '0;
      rebuild_watchdog_q <= REBUILD_WDOG_RESET;
      quantum_q          <= QUANTUM_RESET;
      irq_enable_q       <= '0;
      coalesce_q         <= COALESCE_RESET;
      ring_base_q        <= '0;
      ring_size_q        <= '0;
    end else if (wr_csr_commit) begin
      if (wr_csr == CSR_CTRL) ctrl_enable_q <= wr_merged[0];
      if (wr_csr == CSR_WATCHDOG) watchdog_q <= wr_merged;
      if (wr_csr == CSR_REBUILD_WDOG) rebuild_watchdog_q <= wr_merged;
      if (wr_csr == CSR_QUANTUM) quantum_q <= wr_merged[15:0];
      if (wr_csr == CSR_IRQ_ENABLE) irq_enable_q <= wr_merged[IRQ_W-1:0];
      if (wr_csr == CSR_IRQ_COALESCE) coalesce_q <= wr_merged;
      if (wr_csr == CSR_RING_BASE_LO) ring_base_q[26:0] <= wr_merged[31:5];
      if (wr_csr == CSR_RING_BASE_HI) ring_base_q[ADDR_W-6:27] <= wr_merged[ADDR_W-33:0];
      if (wr_csr == CSR_RING_SIZE) ring_size_q <= wr_merged[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cons_q <= '0;
    end else if (wr_ring_clear || (wr_csr_commit && (wr_csr == CSR_RING_CONS))) begin
      ring_cons_q <= wr_ring_clear ? '0 : wr_merged[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
    end else if (bank_flip) begin
      active_bank_q <= !active_bank_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (log_fatal_seen) begin
      fatal_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q <= 1'b1;
    end else begin
      disabled_q <= !ctrl_enable_q && (sched_regs_slots_used == '0) && !intake_regs_busy &&
          !output_regs_busy;
    end
  end

  // ===========================================================================
  // Queue registers
  // ===========================================================================

  // An abort clears the enable bit of its queue, and the bit cannot be set
  // again while the abort runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_enable_q <= '0;
    end else if ((wr_csr_commit && (wr_csr == CSR_QUEUE_ENABLE)) || (abort_write_bits != '0)) begin
      queue_enable_q <= (wr_csr == CSR_QUEUE_ENABLE) ? (NUM_QUEUES'(wr_merged) & ~queue_abort_q) :
          (queue_enable_q & ~abort_write_bits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_abort_q <= '0;
      abort_done_q  <= '0;
    end else begin
      if ((abort_write_bits != '0) || (sched_regs_abort_done != '0)) begin
        queue_abort_q <= (queue_abort_q & ~sched_regs_abort_done) | abort_write_bits;
      end
      if ((abort_done_clear_bits != '0) || (sched_regs_abort_done != '0)) begin
        abort_done_q <= (abort_done_q & ~abort_done_clear_bits) | sched_regs_abort_done;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_qcfg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qcfg_q[q].weight      <= 8'd1;
        qcfg_q[q].reservation <= '0;
        qcfg_q[q].cap         <= SLOT_CNT_W'(NUM_SLOTS);
      end else if (wr_qcfg_commit && (wr_queue == QUEUE_W'(q))) begin
        qcfg_q[q] <= wr_qcfg;
      end
    end
  end

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================

  logic [IRQ_W-1:0] irq_set_bits;
  logic             irq_q;

  // A cause that is set in the cycle software clears it stays set, so no
  // event is lost.
  always_comb begin
    irq_set_bits                 = '0;
    irq_set_bits[IRQ_COMPLETION] = intake_regs_irq_completion;
    irq_set_bits[IRQ_ERROR]      = log_event_seen;
    irq_set_bits[IRQ_ABORT_DONE] = (sched_regs_abort_done != '0);
    irq_set_bits[IRQ_FATAL]      = log_fatal_seen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set_bits != '0) || (irq_clear_bits != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear_bits) | irq_set_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ===========================================================================
  // Table windows
  // ===========================================================================

  lsh_regs_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write_word           (wr_word),
      .write_data           (wr_data),
      .write_full_strb      (wr_full_strb),
      .write_commit         (wr_commit),
      .active_bank          (active_bank_q),
      .inactive_bank_busy   (wr_bank_busy),
      .disabled             (disabled_q),
      .write_hit            (window_write_hit),
      .write_error          (window_write_error),
      .read_word            (rd_word),
      .read_hit             (window_read_hit),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .window_fsm_illegal   (window_fsm_illegal)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  typedef enum logic [1:0] {
    COMMIT_IDLE = 2'b01,
    COMMIT_SEND = 2'b10
  } commit_state_e;

  commit_state_e commit_state_q;
  logic          commit_illegal;
  logic          commit_pending_q;
  logic          commit_send;

  lsh_fsm_check #(
      .WIDTH($bits(commit_state_e))
  ) u_commit_check (
      .state  (commit_state_q),
      .illegal(commit_illegal)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      unique case (commit_state_q)
        COMMIT_IDLE: if (bank_flip) commit_state_q <= COMMIT_SEND;
        COMMIT_SEND: if (!bank_flip) commit_state_q <= COMMIT_IDLE;
        default:     commit_state_q <= bank_flip ? COMMIT_SEND : COMMIT_IDLE;
      endcase
    end
  end

  // Checkpoint of a flip whose pulse to the retry sequencer is due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else begin
      commit_pending_q <= bank_flip;
    end
  end

  // In an illegal state the checkpoint sends the pulse, so every flip clears
  // the history cache once.
  assign commit_send = commit_illegal ? commit_pending_q : (commit_state_q == COMMIT_SEND);

  // ===========================================================================
  // Pulses
  // ===========================================================================

  logic                  ring_clear_q;
  logic [NUM_QUEUES-1:0] abort_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_clear_q <= 1'b0;
      abort_set_q  <= '0;
    end else begin
      ring_clear_q <= wr_ring_clear;
      abort_set_q  <= abort_new_bits;
    end
  end

  // ===========================================================================
  // Outputs to the units
  // ===========================================================================

  assign regs_all_enable             = ctrl_enable_q && !fatal_q;
  assign regs_all_disabled           = disabled_q;
  assign regs_all_active_bank        = active_bank_q;
  assign regs_sched_queue_enable     = queue_enable_q & ~queue_abort_q;
  assign regs_intake_queue_enable    = queue_enable_q & ~queue_abort_q;
  assign regs_sched_qcfg             = qcfg_q;
  assign regs_sched_quantum          = quantum_q;
  assign regs_sched_abort_set        = abort_set_q;
  assign regs_retry_watchdog         = watchdog_q;
  assign regs_retry_rebuild_watchdog = rebuild_watchdog_q;
  assign regs_retry_commit           = commit_send;
  assign regs_intake_ring_base       = {ring_base_q, 5'b0};
  assign regs_intake_ring_size       = ring_size_q;
  assign regs_intake_ring_cons       = ring_cons_q;
  assign regs_intake_ring_clear      = ring_clear_q;
  assign regs_intake_coalesce        = coalesce_q;

  // ===========================================================================
  // Event log
  // ===========================================================================

  localparam int NUM_SOURCES = 8 + NUM_ENGINES;
  localparam int SOURCE_ENGINE = 6;
  localparam int SOURCE_OUTPUT = SOURCE_ENGINE + NUM_ENGINES;
  localparam int SOURCE_FIRST = SOURCE_OUTPUT + 1;

  logic regs_fsm_illegal;

  // The register block holds no job, so its events name slot 0.
  assign regs_fsm_illegal = axil_fsm_illegal || window_fsm_illegal || commit_illegal;

  logic       [NUM_SOURCES-1:0] source_event_valid;
  lsh_event_t                   source_event       [NUM_SOURCES];

  // Sources are listed in unit order, which is the order events of one cycle
  // enter the log. The log takes the unit of each event from its source.
  always_comb begin
    source_event_valid[0] = regs_fsm_illegal;
    source_event[0].unit  = UNIT_REGS;
    source_event[0].slot  = '0;
    source_event[0].code  = EV_FSM_ILLEGAL;
    source_event_valid[1] = intake_regs_event_valid;
    source_event[1]       = intake_regs_event;
    source_event_valid[2] = sched_regs_event_valid;
    source_event[2]       = sched_regs_event;
    source_event_valid[3] = retry_regs_event_valid;
    source_event[3]       = retry_regs_event;
    source_event_valid[4] = assembler_regs_event_valid;
    source_event[4]       = assembler_regs_event;
    source_event_valid[5] = cwbuf_regs_event_valid;
    source_event[5]       = cwbuf_regs_event;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      source_event_valid[SOURCE_ENGINE+e] = engine_regs_event_valid[e];
      source_event[SOURCE_ENGINE+e]       = engine_regs_event[e];
    end
    source_event_valid[SOURCE_OUTPUT] = output_regs_event_valid;
    source_event[SOURCE_OUTPUT]       = output_regs_event;
    source_event_valid[SOURCE_FIRST]  = bf_regs_event_valid;
    source_event[SOURCE_FIRST]        = bf_regs_event;
  end

  lsh_regs_errlog #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_errlog (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unit_regs_event_valid(source_event_valid),
      .unit_regs_event      (source_event),
      .log_pop              (log_pop),
      .log_head_valid       (log_head_valid),
      .log_head             (log_head),
      .log_err_count        (log_err_count),
      .log_event_seen       (log_event_seen),
      .log_fatal_seen       (log_fatal_seen)
  );

  // ===========================================================================
  // Per-queue counters
  // ===========================================================================

  logic [31:0] counter_read_data;
  logic [31:0] stall_read_data;
  logic [31:0] fp_failed_read_data;
  logic [31:0] rebuilt_read_data;
  logic [31:0] rebuild_failed_read_data;

  lsh_regs_counters u_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .output_regs_count_valid (output_regs_count_valid),
      .output_regs_count       (output_regs_count),
      .read_queue              (rd_word[QUEUE_W+1:2]),
      .read_word               (rd_word[1:0]),
      .read_data               (counter_read_data),
      .array_read_queue        (rd_word[QUEUE_W-1:0]),
      .stall_read_data         (stall_read_data),
      .fp_failed_read_data     (fp_failed_read_data),
      .rebuilt_read_data       (rebuilt_read_data),
      .rebuild_failed_read_data(rebuild_failed_read_data)
  );

  // ===========================================================================
  // Read decode
  // ===========================================================================

  region_e               rd_region;
  logic      [CSR_W-1:0] rd_csr;
  lsh_qcfg_t             rd_qcfg;

  assign rd_region = decode_region(rd_word);
  assign rd_csr    = rd_word[CSR_W-1:0];
  assign rd_qcfg   = qcfg_q[rd_word[QUEUE_W-1:0]];
  assign rd_error  = (rd_region == REGION_NONE) && !window_read_hit;
  assign log_pop   = rd_go && (rd_region == REGION_CSR) && (rd_csr == CSR_ERRLOG);

  always_comb begin
    rd_data = '0;
    unique case (rd_region)
      REGION_QCFG:     rd_data = 32'({rd_qcfg.cap, 2'b00, rd_qcfg.reservation, rd_qcfg.weight});
      REGION_QCOUNT:   rd_data = counter_read_data;
      REGION_QSTALL:   rd_data = stall_read_data;
      REGION_QFPFAIL:  rd_data = fp_failed_read_data;
      REGION_QREBUILT: rd_data = rebuilt_read_data;
      REGION_QRBFAIL:  rd_data = rebuild_failed_read_data;
      REGION_CSR: begin
        unique case (rd_csr)
          CSR_ID:           rd_data = LSH_ID_VALUE;
          CSR_VERSION:      rd_data = VERSION_VALUE;
          CSR_CTRL:         rd_data = 32'(ctrl_enable_q);
          CSR_STATUS: begin
            rd_data = 32'({
              sched_regs_slots_used, 4'b0, bf_regs_fp_unusable, fatal_q, active_bank_q, disabled_q
            });
          end
          CSR_BANK_USE: begin
            rd_data = {10'b0, 6'(retry_regs_bank_use[1]), 10'b0, 6'(retry_regs_bank_use[0])};
          end
          CSR_WATCHDOG:     rd_data = watchdog_q;
          CSR_REBUILD_WDOG: rd_data = rebuild_watchdog_q;
          CSR_QUANTUM:      rd_data = 32'(quantum_q);
          CSR_QUEUE_ENABLE: rd_data = 32'(queue_enable_q);
          CSR_QUEUE_ABORT:  rd_data = 32'(queue_abort_q);
          CSR_ABORT_DONE:   rd_data = 32'(abort_done_q);
          CSR_IRQ_STATUS:   rd_data = 32'(irq_status_q);
          CSR_IRQ_ENABLE:   rd_data = 32'(irq_enable_q);
          CSR_IRQ_COALESCE: rd_data = coalesce_q;
          CSR_RING_BASE_LO: rd_data = {ring_base_q[26:0], 5'b0};
          CSR_RING_BASE_HI: rd_data = 32'(ring_base_q[ADDR_W-6:27]);
          CSR_RING_SIZE:    rd_data = 32'(ring_size_q);
          CSR_RING_PROD:    rd_data = 32'(intake_regs_ring_prod);
          CSR_RING_CONS:    rd_data = 32'(ring_cons_q);
          CSR_ERRLOG: begin
            if (log_head_valid) begin
              rd_data = {1'b1, 11'b0, log_head.unit, 3'b0, 5'(log_head.slot), 4'b0, log_head.code};
            end
          end
          CSR_ERR_COUNT:    rd_data = 32'(log_err_count);
          default:          rd_data = '0;
        endcase
      end
      default:         rd_data = '0;
    endcase
  end

endmodule

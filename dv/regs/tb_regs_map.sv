// =============================================================================
// tb_regs_map.sv : directed test of the register map
// =============================================================================

`timescale 1ns / 1ps

module tb_regs_map;
  import lsh_pkg::*;

  // ===========================================================================
  // Expected map
  // ===========================================================================

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_COMMIT = 16'h0010;
  localparam logic [15:0] A_BANK_USE = 16'h0014;
  localparam logic [15:0] A_WATCHDOG = 16'h0018;
  localparam logic [15:0] A_QUANTUM = 16'h001C;
  localparam logic [15:0] A_QUEUE_ENABLE = 16'h0020;
  localparam logic [15:0] A_QUEUE_ABORT = 16'h0024;
  localparam logic [15:0] A_ABORT_DONE = 16'h0028;
  localparam logic [15:0] A_REBUILD_WDOG = 16'h002C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] A_IRQ_COALESCE = 16'h0038;
  localparam logic [15:0] A_RING_BASE_LO = 16'h0040;
  localparam logic [15:0] A_RING_BASE_HI = 16'h0044;
  localparam logic [15:0] A_RING_SIZE = 16'h0048;
  localparam logic [15:0] A_RING_PROD = 16'h004C;
  localparam logic [15:0] A_RING_CONS = 16'h0050;
  localparam logic [15:0] A_ERRLOG = 16'h0060;
  localparam logic [15:0] A_ERR_COUNT = 16'h0064;
  localparam logic [15:0] A_QCFG = 16'h0100;
  localparam logic [15:0] A_QCOUNT = 16'h0200;
  localparam logic [15:0] A_QSTALL = 16'h0400;
  localparam logic [15:0] A_QFPFAIL = 16'h0480;
  localparam logic [15:0] A_QREBUILT = 16'h0500;
  localparam logic [15:0] A_QRBFAIL = 16'h0580;
  localparam logic [15:0] A_LLR = 16'h1000;
  localparam logic [15:0] A_PROFILE = 16'h1400;
  localparam logic [15:0] A_FP_PROFILE = 16'h1500;
  localparam logic [15:0] A_RETRY = 16'h1800;
  localparam logic [15:0] A_RETRY_LEN = 16'h1900;
  localparam logic [15:0] A_NEIGHBOR = 16'h1A00;
  localparam logic [15:0] A_STRIPE = 16'h1B00;
  localparam logic [15:0] A_SCHED = 16'h2000;
  localparam logic [15:0] A_CODE_PAIR = 16'h4000;
  localparam logic [15:0] A_CODE_LAYER = 16'h4800;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int WATCHDOG_CYCLES = 200000;

  // VERSION fields: MAJOR 1, MINOR 4, PATCH 0
  localparam logic [31:0] VERSION_EXPECTED = {16'd1, 8'd4, 8'd0};

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic        [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic        [            2:0] s_axil_awprot = '0;
  logic                          s_axil_awvalid = 1'b0;
  logic                          s_axil_awready;
  logic        [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic        [            3:0] s_axil_wstrb = '0;
  logic                          s_axil_wvalid = 1'b0;
  logic                          s_axil_wready;
  logic        [            1:0] s_axil_bresp;
  logic                          s_axil_bvalid;
  logic                          s_axil_bready = 1'b0;
  logic        [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic        [            2:0] s_axil_arprot = '0;
  logic                          s_axil_arvalid = 1'b0;
  logic                          s_axil_arready;
  logic        [AXIL_DATA_W-1:0] s_axil_rdata;
  logic        [            1:0] s_axil_rresp;
  logic                          s_axil_rvalid;
  logic                          s_axil_rready = 1'b0;

  logic                          regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                   regs_all_tbl_wr;
  logic                          regs_all_enable;
  logic                          regs_all_disabled;
  logic                          regs_all_active_bank;
  logic        [ NUM_QUEUES-1:0] regs_sched_queue_enable;
  lsh_qcfg_t                     regs_sched_qcfg                   [ NUM_QUEUES];
  logic        [           15:0] regs_sched_quantum;
  logic        [ NUM_QUEUES-1:0] regs_sched_abort_set;
  logic        [ NUM_QUEUES-1:0] sched_regs_abort_done = '0;
  logic        [ SLOT_CNT_W-1:0] sched_regs_slots_used = '0;
  logic        [           31:0] regs_retry_watchdog;
  logic        [           31:0] regs_retry_rebuild_watchdog;
  logic                          regs_retry_commit;
  logic        [ SLOT_CNT_W-1:0] retry_regs_bank_use               [          2];
  logic        [ NUM_QUEUES-1:0] regs_intake_queue_enable;
  logic        [     ADDR_W-1:0] regs_intake_ring_base;
  logic        [            3:0] regs_intake_ring_size;
  logic        [           15:0] regs_intake_ring_cons;
  logic                          regs_intake_ring_clear;
  logic        [           31:0] regs_intake_coalesce;
  logic        [           15:0] intake_regs_ring_prod = '0;
  logic                          intake_regs_irq_completion = 1'b0;
  logic                          intake_regs_busy = 1'b0;
  logic                          output_regs_busy = 1'b0;
  logic                          output_regs_count_valid = 1'b0;
  lsh_count_t                    output_regs_count = '0;
  logic                          intake_regs_event_valid = 1'b0;
  lsh_event_t                    intake_regs_event = '0;
  logic                          sched_regs_event_valid = 1'b0;
  lsh_event_t                    sched_regs_event = '0;
  logic                          retry_regs_event_valid = 1'b0;
  lsh_event_t                    retry_regs_event = '0;
  logic                          assembler_regs_event_valid = 1'b0;
  lsh_event_t                    assembler_regs_event = '0;
  logic                          cwbuf_regs_event_valid = 1'b0;
  lsh_event_t                    cwbuf_regs_event = '0;
  logic                          engine_regs_event_valid           [NUM_ENGINES];
  lsh_event_t                    engine_regs_event                 [NUM_ENGINES];
  logic                          output_regs_event_valid = 1'b0;
  lsh_event_t                    output_regs_event = '0;
  logic                          bf_regs_fp_unusable = 1'b0;
  logic                          bf_regs_event_valid = 1'b0;
  lsh_event_t                    bf_regs_event = '0;
  logic                          irq;

  lsh_regs u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .regs_all_tbl_wr_valid      (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr            (regs_all_tbl_wr),
      .regs_all_enable            (regs_all_enable),
      .regs_all_disabled          (regs_all_disabled),
      .regs_all_active_bank       (regs_all_active_bank),
      .regs_sched_queue_enable    (regs_sched_queue_enable),
      .regs_sched_qcfg            (regs_sched_qcfg),
      .regs_sched_quantum         (regs_sched_quantum),
      .regs_sched_abort_set       (regs_sched_abort_set),
      .sched_regs_abort_done      (sched_regs_abort_done),
      .sched_regs_slots_used      (sched_regs_slots_used),
      .regs_retry_watchdog        (regs_retry_watchdog),
      .regs_retry_rebuild_watchdog(regs_retry_rebuild_watchdog),
      .regs_retry_commit          (regs_retry_commit),
      .retry_regs_bank_use        (retry_regs_bank_use),
      .regs_intake_queue_enable   (regs_intake_queue_enable),
      .regs_intake_ring_base      (regs_intake_ring_base),
      .regs_intake_ring_size      (regs_intake_ring_size),
      .regs_intake_ring_cons      (regs_intake_ring_cons),
      .regs_intake_ring_clear     (regs_intake_ring_clear),
      .regs_intake_coalesce       (regs_intake_coalesce),
      .intake_regs_ring_prod      (intake_regs_ring_prod),
      .intake_regs_irq_completion (intake_regs_irq_completion),
      .intake_regs_busy           (intake_regs_busy),
      .output_regs_busy           (output_regs_busy),
      .output_regs_count_valid    (output_regs_count_valid),
      .output_regs_count          (output_regs_count),
      .bf_regs_fp_unusable        (bf_regs_fp_unusable),
      .intake_regs_event_valid    (intake_regs_event_valid),
      .intake_regs_event          (intake_regs_event),
      .sched_regs_event_valid     (sched_regs_event_valid),
      .sched_regs_event           (sched_regs_event),
      .retry_regs_event_valid     (retry_regs_event_valid),
      .retry_regs_event           (retry_regs_event),
      .assembler_regs_event_valid (assembler_regs_event_valid),
      .assembler_regs_event       (assembler_regs_event),
      .cwbuf_regs_event_valid     (cwbuf_regs_event_valid),
      .cwbuf_regs_event           (cwbuf_regs_event),
      .engine_regs_event_valid    (engine_regs_event_valid),
      .engine_regs_event          (engine_regs_event),
      .output_regs_event_valid    (output_regs_event_valid),
      .output_regs_event          (output_regs_event),
      .bf_regs_event_valid        (bf_regs_event_valid),
      .bf_regs_event              (bf_regs_event),
      .irq                        (irq)
  );

  always #1 clk = !clk;

  // ===========================================================================
  // Watchdog and failure
  // ===========================================================================

  int cycle;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test hung at cycle %0d", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    $fatal(1, "FAILED: %s", message);
  endtask

  // ===========================================================================
  // Table bus monitor
  // ===========================================================================

  int                           tbl_count;
  lsh_tbl_wr_t                  tbl_last;
  int                           clear_count;
  int                           commit_count;
  logic        [NUM_QUEUES-1:0] abort_set_seen;

  always begin
    @(negedge clk);
    #0.5;
    if (rst_n) begin
      if (regs_all_tbl_wr_valid) begin
        tbl_count++;
        tbl_last = regs_all_tbl_wr;
      end
      if (regs_intake_ring_clear) clear_count++;
      if (regs_retry_commit) commit_count++;
      abort_set_seen = abort_set_seen | regs_sched_abort_set;
    end
  end

  // ===========================================================================
  // AXI4-Lite host
  // ===========================================================================

  // Inputs change at the falling edge and outputs are sampled half a phase
  // later, so no sample races the flops at the rising edge.
  task automatic sample_point();
    @(negedge clk);
    #0.5;
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    #0.5;
    while (s_axil_awvalid || s_axil_wvalid) begin
      bit aw_done;
      bit w_done;
      aw_done = s_axil_awready;
      w_done  = s_axil_wready;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      #0.5;
    end
    while (!s_axil_bvalid) sample_point();
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    #0.5;
    while (!s_axil_arready) sample_point();
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    #0.5;
    while (!s_axil_rvalid) sample_point();
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] expected);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "write 0x%04h = 0x%08h strb %b: resp %b, expected %b", addr, data, strb, resp, expected
           ));
    end
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if ((data !== expected) || (resp !== expected_resp)) begin
      fail($sformatf(
           "read 0x%04h: 0x%08h resp %b, expected 0x%08h resp %b",
           addr,
           data,
           resp,
           expected,
           expected_resp
           ));
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    write_expect(addr, data, 4'hF, OKAY);
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expected);
    read_expect(addr, expected, OKAY);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Table write check
  // ===========================================================================

  task automatic table_expect(input logic [15:0] addr, input logic [31:0] data,
                              input lsh_table_e table_id, input int index, input logic [31:0] field,
                              input logic bank);
    int count_before;
    count_before = tbl_count;
    wr(addr, data);
    wait_cycles(2);
    if (tbl_count != count_before + 1) fail($sformatf("window 0x%04h: no table write", addr));
    if ((tbl_last.table_id != table_id) || (tbl_last.index != 10'(index)) ||
        (tbl_last.data != field) || (tbl_last.bank != bank)) begin
      fail($sformatf(
           "window 0x%04h: table %0d index %0d data 0x%08h bank %0d",
           addr,
           tbl_last.table_id,
           tbl_last.index,
           tbl_last.data,
           tbl_last.bank
           ));
    end
  endtask

  task automatic table_refused(input logic [15:0] addr, input logic [31:0] data,
                               input logic [3:0] strb);
    int count_before;
    count_before = tbl_count;
    write_expect(addr, data, strb, SLVERR);
    wait_cycles(2);
    if (tbl_count != count_before)
      fail($sformatf("window 0x%04h: refused write reached the bus", addr));
  endtask

  // ===========================================================================
  // Neighbor fields
  // ===========================================================================

  function automatic logic [31:0] retry_word(input int offset, input int code, input int step,
                                             input int llr_class, input int nbr, input int nptype,
                                             input int tsel, input int llr_table);
    return (32'(llr_table) & 32'hF) << 20 | (32'(tsel) & 32'h1) << 19 |
        (32'(nptype) & 32'h3) << 17 | (32'(nbr) & 32'h1) << 16 |
        (32'(llr_class) & 32'h3) << 14 | (32'(step) & 32'hF) << 10 | (32'(code) & 32'h3) << 8 |
        (32'(offset) & 32'hFF);
  endfunction

  // NEIGHBOR fields of a window word: [24] nbit, [23:16] offset, [12:0] delta
  function automatic logic [31:0] neighbor_entry(input logic [31:0] word);
    return {7'b0, word[24], word[23:16], 3'b0, word[12:0]};
  endfunction

  task automatic neighbor_fields(input logic bank);
    logic [31:0] word;

    // every RETRY field reaches the bus, bits above 23 are dropped
    word = retry_word(8'hC3, 3, 9, 2, 0, 2, 1, 11);
    table_expect(A_RETRY + 16'(4 * (16 * 1 + 4)), word | 32'hFF00_0000, TBL_RETRY, 20, word, bank);
    for (int code = 0; code < 4; code++) begin
      word = retry_word(8'h7F - code, code, 15, 1, 1, 3 - code, code & 1, 15 - code);
      if (code <= 1) begin
        table_expect(A_RETRY + 16'(4 * (16 * 2 + code)), word, TBL_RETRY, 32 + code, word, bank);
      end else begin
        table_refused(A_RETRY + 16'(4 * (16 * 2 + code)), word, 4'hF);
      end
    end

    // the rule applies to the written entry, not to the strobe code alone
    table_expect(A_RETRY, retry_word(0, 3, 1, 0, 0, 0, 0, 0), TBL_RETRY, 0, retry_word(
                 0, 3, 1, 0, 0, 0, 0, 0), bank);
    table_refused(A_RETRY, retry_word(0, 2, 1, 0, 1, 0, 0, 0), 4'hF);
    table_refused(A_RETRY, retry_word(0, 1, 1, 0, 1, 0, 0, 0), 4'b0111);

    // NEIGHBOR entries from their window fields, unused bits ignored
    word = {7'h7F, 1'b1, 8'h9C, 3'b111, 13'h1FFD};
    table_expect(A_NEIGHBOR + 16'(4 * (4 * 2 + 3)), word, TBL_NEIGHBOR, 11, neighbor_entry(word),
                 bank);
    word = {7'h00, 1'b0, 8'h05, 3'b000, 13'h0FFF};
    table_expect(A_NEIGHBOR + 16'(4 * 15), word, TBL_NEIGHBOR, 15, neighbor_entry(word), bank);
    word = {7'h00, 1'b1, 8'h80, 3'b000, 13'h1000};
    table_expect(A_NEIGHBOR, word, TBL_NEIGHBOR, 0, neighbor_entry(word), bank);
    table_refused(A_NEIGHBOR + 16'h4, 32'h0100_0001, 4'b1110);
    read_expect(A_NEIGHBOR + 16'h4, 32'h0, OKAY);
    read_expect(A_NEIGHBOR + 16'h3C, 32'h0, OKAY);
  endtask

  // ===========================================================================
  // Stripe window
  // ===========================================================================

  // Entry e of map m is table index 16m + e, and bits 9:0 keep their window
  // layout on the bus: [3:0] channel, [7:4] die, [8] parity, [9] valid.
  task automatic stripe_fields(input logic bank);
    for (int n = 0; n < 40; n++) begin
      int          map;
      int          entry;
      logic [31:0] word;
      map   = (n < 2) ? 3 * n : $urandom_range(0, NUM_STRIPE_MAPS - 1);
      entry = (n < 2) ? 15 * n : $urandom_range(0, STRIPE_ENTRIES - 1);
      word  = (n == 0) ? 32'hFFFF_FFFF : (n == 1) ? 32'h0 : $urandom();
      table_expect(A_STRIPE + 16'(4 * (16 * map + entry)), word, TBL_STRIPE, 16 * map + entry, {
                   22'b0, word[9:0]}, bank);
    end
    table_expect(A_STRIPE + 16'h00FC, {22'b0, 1'b1, 1'b0, 4'd9, 4'd14}, TBL_STRIPE, 63, {
                 22'b0, 1'b1, 1'b0, 4'd9, 4'd14}, bank);
    table_refused(A_STRIPE + 16'h0040, 32'h0000_0211, 4'b0011);
    table_refused(A_STRIPE, 32'h0000_0300, 4'b1110);
    read_expect(A_STRIPE, 32'h0, OKAY);
    read_expect(A_STRIPE + 16'h00FC, 32'h0, OKAY);
  endtask

  // ===========================================================================
  // Profile word 0 fields
  // ===========================================================================

  // Cap, stall window and stall margin reach the table bus at their register
  // positions, and only the cap is range checked.
  task automatic profile_fields();
    for (int n = 0; n < 24; n++) begin
      int          profile;
      int          cap;
      logic [ 3:0] window;
      logic [ 7:0] margin;
      logic [31:0] data;
      profile     = $urandom_range(0, NUM_PROFILES - 1);
      window      = (n == 0) ? 4'd15 : (n == 1) ? 4'd0 : 4'($urandom);
      margin      = (n == 0) ? 8'd255 : (n == 1) ? 8'd0 : 8'($urandom);
      cap         = (n < 2) ? 32 - n * 31 : $urandom_range(0, 63);
      data        = $urandom();
      data[5:0]   = 6'(cap);
      data[11:8]  = window;
      data[23:16] = margin;
      if (cap >= 1 && cap <= 32) begin
        table_expect(A_PROFILE + 16'(16 * profile), data, TBL_PROFILE, 4 * profile, {
                     8'b0, margin, 4'b0, window, 2'b0, 6'(cap)}, 1'b1);
      end else begin
        table_refused(A_PROFILE + 16'(16 * profile), data, 4'hF);
      end
    end
    table_refused(A_PROFILE + 16'(16 * 3), 32'h00FF_0F00, 4'hF);
    table_refused(A_PROFILE + 16'(16 * 3), 32'h00FF_0F21, 4'b0111);
  endtask

  // ===========================================================================
  // Counter updates
  // ===========================================================================

  // A record adds to QSTALL and QFPFAIL in the cycle it adds to DONE. The counters are
  // sampled between clock edges.
  bit          counter_watch;
  int          counter_updates;
  logic [31:0] stall_seen      [NUM_QUEUES];
  logic [31:0] fp_failed_seen  [NUM_QUEUES];
  logic [31:0] rebuilt_seen    [NUM_QUEUES];
  logic [31:0] rb_failed_seen  [NUM_QUEUES];
  logic [31:0] done_seen       [NUM_QUEUES];

  always @(negedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (rst_n && counter_watch) begin
        if ((u_dut.u_counters.stalls_q[q] !== stall_seen[q])
            && (u_dut.u_counters.done_q[q] === done_seen[q])) begin
          fail($sformatf("QSTALL[%0d] changed without DONE", q));
        end
        if ((u_dut.u_counters.fp_failed_q[q] !== fp_failed_seen[q])
            && (u_dut.u_counters.done_q[q] === done_seen[q])) begin
          fail($sformatf("QFPFAIL[%0d] changed without DONE", q));
        end
        if ((u_dut.u_counters.rebuilt_q[q] !== rebuilt_seen[q])
            && (u_dut.u_counters.done_q[q] === done_seen[q])) begin
          fail($sformatf("QREBUILT[%0d] changed without DONE", q));
        end
        if ((u_dut.u_counters.rebuild_failed_q[q] !== rb_failed_seen[q])
            && (u_dut.u_counters.done_q[q] === done_seen[q])) begin
          fail($sformatf("QRBFAIL[%0d] changed without DONE", q));
        end
        if (u_dut.u_counters.done_q[q] !== done_seen[q]) counter_updates++;
      end
      stall_seen[q] = u_dut.u_counters.stalls_q[q];
      fp_failed_seen[q] = u_dut.u_counters.fp_failed_q[q];
      rebuilt_seen[q] = u_dut.u_counters.rebuilt_q[q];
      rb_failed_seen[q] = u_dut.u_counters.rebuild_failed_q[q];
      done_seen[q] = u_dut.u_counters.done_q[q];
    end
  end

  // ===========================================================================
  // Event drive
  // ===========================================================================

  function automatic lsh_event_t make_event(input int slot, input lsh_event_e code);
    lsh_event_t ev;
    ev.unit = UNIT_REGS;
    ev.slot = SLOT_W'(slot);
    ev.code = code;
    return ev;
  endfunction

  // drives one event on each unit whose bit is set, all in one cycle
  task automatic drive_events(input logic [8:0] unit_mask, input int slot, input lsh_event_e code);
    @(negedge clk);
    intake_regs_event_valid    = unit_mask[0];
    intake_regs_event          = make_event(slot, code);
    sched_regs_event_valid     = unit_mask[1];
    sched_regs_event           = make_event(slot, code);
    retry_regs_event_valid     = unit_mask[2];
    retry_regs_event           = make_event(slot, code);
    assembler_regs_event_valid = unit_mask[3];
    assembler_regs_event       = make_event(slot, code);
    cwbuf_regs_event_valid     = unit_mask[4];
    cwbuf_regs_event           = make_event(slot, code);
    engine_regs_event_valid[0] = unit_mask[5];
    engine_regs_event[0]       = make_event(slot, code);
    engine_regs_event_valid[1] = unit_mask[6];
    engine_regs_event[1]       = make_event(slot, code);
    output_regs_event_valid    = unit_mask[7];
    output_regs_event          = make_event(slot, code);
    bf_regs_event_valid        = unit_mask[8];
    bf_regs_event              = make_event(slot, code);
    @(negedge clk);
    intake_regs_event_valid    = 1'b0;
    sched_regs_event_valid     = 1'b0;
    retry_regs_event_valid     = 1'b0;
    assembler_regs_event_valid = 1'b0;
    cwbuf_regs_event_valid     = 1'b0;
    engine_regs_event_valid[0] = 1'b0;
    engine_regs_event_valid[1] = 1'b0;
    output_regs_event_valid    = 1'b0;
    bf_regs_event_valid        = 1'b0;
  endtask

  function automatic logic [31:0] errlog_word(input int unit, input int slot, input int code);
    return {1'b1, 11'b0, 4'(unit), 3'b0, 5'(slot), 4'b0, 4'(code)};
  endfunction

  // ===========================================================================
  // Register model for split write channels
  // ===========================================================================

  localparam int MODEL_CSRS = 5;
  localparam int MODEL_REBUILD_WDOG = 4;
  localparam int MODEL_REGS = MODEL_CSRS + NUM_QUEUES;
  localparam int MAX_BATCH = 8;

  logic [31:0] model_value[MODEL_REGS];

  // index of a modelled read-write register, -1 for any other address
  function automatic int model_index(input logic [15:0] addr);
    logic [15:0] offset;
    offset = addr - A_QCFG;
    case (addr)
      A_WATCHDOG:     return 0;
      A_QUANTUM:      return 1;
      A_IRQ_COALESCE: return 2;
      A_IRQ_ENABLE:   return 3;
      A_REBUILD_WDOG: return MODEL_REBUILD_WDOG;
      default: begin
        if ((addr >= A_QCFG) && (addr < A_QCFG + 16'(4 * NUM_QUEUES)) && (addr[1:0] == 2'b00)) begin
          return MODEL_CSRS + int'(offset[15:2]);
        end
        return -1;
      end
    endcase
  endfunction

  function automatic logic [31:0] model_field_mask(input int index);
    case (index)
      0:       return 32'hFFFF_FFFF;
      1:       return 32'h0000_FFFF;
      2:       return 32'hFFFF_FFFF;
      3:       return 32'h0000_000F;
      4:       return 32'hFFFF_FFFF;
      default: return 32'h003F_3FFF;
    endcase
  endfunction

  function automatic logic [15:0] model_address(input int index);
    case (index)
      0:       return A_WATCHDOG;
      1:       return A_QUANTUM;
      2:       return A_IRQ_COALESCE;
      3:       return A_IRQ_ENABLE;
      4:       return A_REBUILD_WDOG;
      default: return A_QCFG + 16'(4 * (index - MODEL_CSRS));
    endcase
  endfunction

  task automatic model_reset();
    model_value[0] = 32'h0;
    model_value[1] = 32'd64;
    model_value[2] = 32'h1;
    model_value[3] = 32'h0;
    model_value[4] = 32'hFFFF_FFFF;
    for (int q = 0; q < NUM_QUEUES; q++) model_value[MODEL_CSRS+q] = 32'h0020_0001;
  endtask

  // applies one write to the model and returns the response it must get
  function automatic logic [1:0] model_write(input logic [15:0] addr, input logic [31:0] data,
                                             input logic [3:0] strb);
    int          index;
    logic [31:0] byte_mask;
    logic [31:0] merged;
    index = model_index(addr);
    if (index < 0) return SLVERR;
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    merged = ((model_value[index] & ~byte_mask) | (data & byte_mask)) & model_field_mask(index);
    if ((index >= MODEL_CSRS) && ((merged[21:16] > 6'd32) || (merged[13:8] > 6'd32))) return SLVERR;
    if ((index >= MODEL_CSRS) && (merged[7:0] == '0)) return SLVERR;
    if ((index == 1) && (merged[15:0] == '0)) return SLVERR;
    if ((index == MODEL_REBUILD_WDOG) && (merged == '0)) return SLVERR;
    model_value[index] = merged;
    return OKAY;
  endfunction

  // ===========================================================================
  // Split write channels
  // ===========================================================================

  typedef enum int {
    ORDER_TOGETHER,
    ORDER_AW_FIRST,
    ORDER_W_FIRST,
    ORDER_RANDOM
  } order_e;

  typedef enum int {
    BREADY_ALWAYS,
    BREADY_RANDOM,
    BREADY_STALL
  } bready_e;

  logic    [15:0] split_addr    [MAX_BATCH];
  logic    [31:0] split_data    [MAX_BATCH];
  logic    [ 3:0] split_strb    [MAX_BATCH];
  logic    [ 1:0] split_resp    [MAX_BATCH];
  int             split_aw_gap  [MAX_BATCH];
  int             split_w_gap   [MAX_BATCH];
  int             split_count;
  bready_e        split_bready;
  int             split_checked;

  // Every response must follow both handshakes of its own write. The counts
  // are taken at the sample point, so a handshake seen there is counted only
  // after the response check of the same point.
  int             aw_accepted;
  int             w_accepted;
  int             b_accepted;
  logic           b_waiting;

  always begin
    @(negedge clk);
    #0.5;
    if (!rst_n) begin
      aw_accepted = 0;
      w_accepted  = 0;
      b_accepted  = 0;
      b_waiting   = 1'b0;
    end else begin
      if (s_axil_bvalid && !b_waiting) begin
        if ((aw_accepted <= b_accepted) || (w_accepted <= b_accepted)) begin
          fail($sformatf(
               "write response %0d before its handshakes: %0d addresses, %0d data",
               b_accepted,
               aw_accepted,
               w_accepted
               ));
        end
      end
      b_waiting = s_axil_bvalid && !s_axil_bready;
      if (s_axil_awvalid && s_axil_awready) aw_accepted++;
      if (s_axil_wvalid && s_axil_wready) w_accepted++;
      if (s_axil_bvalid && s_axil_bready) b_accepted++;
    end
  end

  task automatic split_drive_aw();
    int   index;
    int   wait_left;
    logic taken;
    index     = 0;
    wait_left = split_aw_gap[0];
    taken     = 1'b0;
    while (index < split_count) begin
      @(negedge clk);
      if (taken) begin
        s_axil_awvalid = 1'b0;
        index++;
        if (index < split_count) wait_left = split_aw_gap[index];
      end
      if ((index < split_count) && !s_axil_awvalid) begin
        if (wait_left == 0) begin
          s_axil_awaddr  = split_addr[index];
          s_axil_awvalid = 1'b1;
        end else begin
          wait_left--;
        end
      end
      #0.5;
      taken = s_axil_awvalid && s_axil_awready;
    end
  endtask

  task automatic split_drive_w();
    int   index;
    int   wait_left;
    logic taken;
    index     = 0;
    wait_left = split_w_gap[0];
    taken     = 1'b0;
    while (index < split_count) begin
      @(negedge clk);
      if (taken) begin
        s_axil_wvalid = 1'b0;
        index++;
        if (index < split_count) wait_left = split_w_gap[index];
      end
      if ((index < split_count) && !s_axil_wvalid) begin
        if (wait_left == 0) begin
          s_axil_wdata  = split_data[index];
          s_axil_wstrb  = split_strb[index];
          s_axil_wvalid = 1'b1;
        end else begin
          wait_left--;
        end
      end
      #0.5;
      taken = s_axil_wvalid && s_axil_wready;
    end
  endtask

  task automatic split_take_b();
    int stalled;
    int stall_target;
    stalled       = 0;
    stall_target  = $urandom_range(3, 10);
    split_checked = 0;
    while (split_checked < split_count) begin
      @(negedge clk);
      case (split_bready)
        BREADY_ALWAYS: s_axil_bready = 1'b1;
        BREADY_RANDOM: s_axil_bready = 1'($urandom_range(0, 1));
        default:       s_axil_bready = stalled >= stall_target;
      endcase
      #0.5;
      if (s_axil_bvalid && !s_axil_bready) stalled++;
      if (s_axil_bvalid && s_axil_bready) begin
        if (s_axil_bresp !== split_resp[split_checked]) begin
          fail($sformatf(
               "split write %0d to 0x%04h: resp %b, expected %b",
               split_checked,
               split_addr[split_checked],
               s_axil_bresp,
               split_resp[split_checked]
               ));
        end
        split_checked++;
        stalled      = 0;
        stall_target = $urandom_range(3, 10);
      end
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // one batch of writes with its own channel order and response backpressure
  task automatic split_batch(input order_e order, input bready_e bready);
    split_count  = $urandom_range(1, MAX_BATCH);
    split_bready = bready;
    for (int i = 0; i < split_count; i++) begin
      int pick;
      pick = $urandom_range(0, 19);
      if (pick == 0) begin
        split_addr[i] = (i % 2 == 0) ? 16'h003C : A_ID;
      end else if (pick < 8) begin
        split_addr[i] = model_address($urandom_range(0, MODEL_CSRS - 1));
      end else begin
        split_addr[i] = model_address(MODEL_CSRS + $urandom_range(0, NUM_QUEUES - 1));
      end
      split_data[i] = $urandom();
      // REBUILD_WDOG is written with 0 in some bytes or all of them
      if ((split_addr[i] == A_REBUILD_WDOG) && ($urandom_range(0, 2) == 0)) begin
        split_data[i] = (pick % 2 == 0) ? 32'h0 : (split_data[i] & 32'hFF00_FF00);
      end
      if (model_index(split_addr[i]) >= MODEL_CSRS) begin
        // keep most QCFG values in range so that they land
        split_data[i][21:16] = 6'($urandom_range(0, 34));
        split_data[i][13:8]  = 6'($urandom_range(0, 34));
      end
      split_strb[i] = ($urandom_range(0, 2) == 0) ? 4'($urandom()) : 4'hF;
      split_resp[i] = model_write(split_addr[i], split_data[i], split_strb[i]);
      case (order)
        ORDER_TOGETHER: begin
          split_aw_gap[i] = 0;
          split_w_gap[i]  = 0;
        end
        ORDER_AW_FIRST: begin
          split_aw_gap[i] = 0;
          split_w_gap[i]  = $urandom_range(3, 8);
        end
        ORDER_W_FIRST: begin
          split_aw_gap[i] = $urandom_range(3, 8);
          split_w_gap[i]  = 0;
        end
        default: begin
          split_aw_gap[i] = $urandom_range(0, 6);
          split_w_gap[i]  = $urandom_range(0, 6);
        end
      endcase
    end

    fork
      split_drive_aw();
      split_drive_w();
      split_take_b();
    join

    // no response may follow the last one
    repeat (6) begin
      sample_point();
      if (s_axil_bvalid) fail("write response without a write");
    end
    if ((aw_accepted != b_accepted) || (w_accepted != b_accepted)) begin
      fail($sformatf(
           "handshake counts: %0d addresses, %0d data, %0d responses",
           aw_accepted,
           w_accepted,
           b_accepted
           ));
    end
  endtask

  task automatic model_check();
    for (int index = 0; index < MODEL_REGS; index++) begin
      rd(model_address(index), model_value[index]);
    end
    if (regs_retry_watchdog !== model_value[0]) fail("watchdog output after split writes");
    if (regs_sched_quantum !== model_value[1][15:0]) fail("quantum output after split writes");
    if (regs_intake_coalesce !== model_value[2]) fail("coalesce output after split writes");
    if (regs_retry_rebuild_watchdog !== model_value[MODEL_REBUILD_WDOG]) begin
      fail("rebuild watchdog output after split writes");
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (regs_sched_qcfg[q] !== {
            model_value[MODEL_CSRS+q][21:16],
            model_value[MODEL_CSRS+q][13:8],
            model_value[MODEL_CSRS+q][7:0]
          })
        fail($sformatf("qcfg %0d output after split writes", q));
    end
  endtask


  // ===========================================================================
  // First-pass profile window
  // ===========================================================================

  // A threshold word holds eight fields of three bits at a stride of four,
  // and the fourth bit of each is dropped.
  function automatic logic [31:0] theta_field_mask();
    return 32'h7777_7777;
  endfunction

  function automatic bit theta_in_range(input logic [31:0] data);
    for (int k = 0; k < 8; k++) if (data[4*k+:3] > 3'd5) return 1'b0;
    return 1'b1;
  endfunction

  task automatic fp_profile_fields(input logic bank);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      logic [31:0] data;
      data = 32'hFFFF_FFC0 | 32'(1 + p * 31 / 7);
      table_expect(A_FP_PROFILE + 16'(32 * p), data, TBL_FP_PROFILE, 8 * p, 32'(1 + p * 31 / 7),
                   bank);
    end
    table_expect(A_FP_PROFILE + 16'(32 * 5), 32'd32, TBL_FP_PROFILE, 40, 32'd32, bank);
    table_expect(A_FP_PROFILE + 16'(32 * 6), 32'd1, TBL_FP_PROFILE, 48, 32'd1, bank);
    table_refused(A_FP_PROFILE + 16'(32 * 6), 32'd0, 4'hF);
    table_refused(A_FP_PROFILE + 16'(32 * 6), 32'd33, 4'hF);
    table_refused(A_FP_PROFILE + 16'(32 * 6), 32'h0000_FFC0, 4'hF);
    table_refused(A_FP_PROFILE + 16'(32 * 6), 32'd8, 4'b0001);
    for (int n = 0; n < 64; n++) begin
      int          p;
      int          w;
      logic [31:0] data;
      p = $urandom_range(0, NUM_PROFILES - 1);
      w = $urandom_range(1, 4);
      data = 32'h0000_0000;
      for (int k = 0; k < 8; k++) begin
        data[4*k+:3] = 3'((n < 2) ? 5 * n : $urandom_range(0, 5));
        data[4*k+3]  = 1'($urandom_range(0, 1));
      end
      // every other trial puts a 6 or a 7 in one field
      if (n >= 8 && n % 2 == 0) data[4*$urandom_range(0, 7)+:3] = 3'($urandom_range(6, 7));
      if (theta_in_range(data)) begin
        table_expect(A_FP_PROFILE + 16'(32 * p + 4 * w), data, TBL_FP_PROFILE, 8 * p + w,
                     data & theta_field_mask(), bank);
      end else begin
        table_refused(A_FP_PROFILE + 16'(32 * p + 4 * w), data, 4'hF);
      end
    end
    table_refused(A_FP_PROFILE + 16'h4, 32'h0000_0555, 4'b1110);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int w = 0; w < 8; w++) begin
        if (w < 5) begin
          rd(A_FP_PROFILE + 16'(32 * p + 4 * w), 32'h0);
        end else begin
          read_expect(A_FP_PROFILE + 16'(32 * p + 4 * w), 32'h0, SLVERR);
          table_refused(A_FP_PROFILE + 16'(32 * p + 4 * w), 32'h1, 4'hF);
        end
      end
    end
  endtask

  // ===========================================================================
  // State upsets
  // ===========================================================================

  localparam logic [31:0] ERRLOG_REGS_ILLEGAL = {1'b1, 11'b0, 4'd0, 3'b0, 5'd0, 4'b0, 4'd1};

  int upsets_done;

  // An upset writes the state with its next higher bit also set, or zero for
  // the idle state, at a falling edge while the state is held.
  function automatic logic [7:0] illegal_of(input logic [7:0] state, input int width);
    logic [7:0] rotated;
    if (state == 8'd1) return '0;
    rotated = (state << 1) | (state >> (width - 1));
    return (state | rotated) & ((8'd1 << width) - 8'd1);
  endfunction

  typedef enum int {
    FSM_WRITE,
    FSM_READ,
    FSM_ACCESS,
    FSM_COMMIT
  } fsm_e;

  function automatic logic [7:0] fsm_state(input fsm_e fsm);
    case (fsm)
      FSM_WRITE:  return 8'(u_dut.u_axil.write_state_q);
      FSM_READ:   return 8'(u_dut.u_axil.read_state_q);
      FSM_ACCESS: return 8'(u_dut.u_window.access_state_q);
      default:    return 8'(u_dut.commit_state_q);
    endcase
  endfunction

  task automatic upset(input fsm_e fsm, input logic [7:0] wanted);
    logic [7:0] value;
    int         width;
    int         waited;
    width  = (fsm == FSM_WRITE) ? 5 : (fsm == FSM_READ) ? 3 : 2;
    waited = 0;
    @(negedge clk);
    while (fsm_state(
        fsm
    ) != wanted) begin
      @(negedge clk);
      if (++waited > 200) fail($sformatf("fsm %0d never held state %b", fsm, wanted));
    end
    value = illegal_of(wanted, width);
    case (fsm)
      FSM_WRITE:  for (int b = 0; b < 5; b++) u_dut.u_axil.write_state_q[b] = value[b];
      FSM_READ:   for (int b = 0; b < 3; b++) u_dut.u_axil.read_state_q[b] = value[b];
      FSM_ACCESS: for (int b = 0; b < 2; b++) u_dut.u_window.access_state_q[b] = value[b];
      default:    for (int b = 0; b < 2; b++) u_dut.commit_state_q[b] = value[b];
    endcase
    upsets_done++;
  endtask

  // The event of each upset is logged once, and the state is one-hot again.
  task automatic upset_logged(input int count_before);
    wait_cycles(3);
    if (u_dut.u_axil.write_illegal || u_dut.u_axil.read_illegal ||
        u_dut.u_window.access_illegal || u_dut.commit_illegal) begin
      fail("a state is still illegal after its recovery");
    end
    rd(A_ERR_COUNT, 32'(count_before + 1));
    rd(A_ERRLOG, ERRLOG_REGS_ILLEGAL);
    rd(A_ERRLOG, 32'h0);
  endtask

  // one write with its address, data and response at their own times
  task automatic write_staggered(input logic [15:0] addr, input logic [31:0] data,
                                 input int aw_delay, input int w_delay, input int b_delay,
                                 output logic [1:0] resp);
    int b_before;
    b_before = b_accepted;
    fork
      begin
        repeat (aw_delay + 1) @(negedge clk);
        s_axil_awaddr  = addr;
        s_axil_awvalid = 1'b1;
        #0.5;
        while (!s_axil_awready) sample_point();
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
      begin
        repeat (w_delay + 1) @(negedge clk);
        s_axil_wdata  = data;
        s_axil_wstrb  = 4'hF;
        s_axil_wvalid = 1'b1;
        #0.5;
        while (!s_axil_wready) sample_point();
        @(negedge clk);
        s_axil_wvalid = 1'b0;
      end
      begin
        #0.5;
        while (!s_axil_bvalid) sample_point();
        repeat (b_delay) sample_point();
        @(negedge clk);
        s_axil_bready = 1'b1;
        #0.5;
        resp = s_axil_bresp;
        @(negedge clk);
        s_axil_bready = 1'b0;
      end
    join
    repeat (6) begin
      sample_point();
      if (s_axil_bvalid) fail("a second write response after an upset");
    end
    if (b_accepted != b_before + 1)
      fail($sformatf("%0d write responses for one write", b_accepted - b_before));
  endtask

  task automatic read_delayed(input logic [15:0] addr, input int r_delay, output logic [31:0] data,
                              output logic [1:0] resp);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    #0.5;
    while (!s_axil_arready) sample_point();
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    #0.5;
    while (!s_axil_rvalid) sample_point();
    repeat (r_delay) sample_point();
    @(negedge clk);
    s_axil_rready = 1'b1;
    #0.5;
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
    repeat (6) begin
      sample_point();
      if (s_axil_rvalid) fail("a second read response after an upset");
    end
  endtask

  // A window write in hand of a write-FSM upset reaches the bus and answers
  // once.
  task automatic upset_window_write(input logic [4:0] wanted, input int aw_delay, input int w_delay,
                                    input int b_delay, input logic [31:0] data,
                                    input logic [1:0] expected);
    int          count_before;
    int          tbl_before;
    logic [ 1:0] resp;
    logic [31:0] count;
    logic [ 1:0] count_resp;
    axil_read(A_ERR_COUNT, count, count_resp);
    count_before = int'(count);
    tbl_before   = tbl_count;
    fork
      write_staggered(A_LLR + 16'h8, data, aw_delay, w_delay, b_delay, resp);
      upset(FSM_WRITE, 8'(wanted));
    join
    wait_cycles(2);
    if (resp !== expected)
      fail($sformatf("write upset in %b: resp %b, expected %b", wanted, resp, expected));
    if (tbl_count != tbl_before + ((expected == OKAY) ? 1 : 0)) begin
      fail($sformatf("write upset in %b: %0d table writes", wanted, tbl_count - tbl_before));
    end
    if ((expected == OKAY) && (tbl_last.data !== 32'(data[4:0]))) fail("table write data");
    upset_logged(count_before);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  logic [31:0] data;
  logic [1:0] resp;
  logic [31:0] qcount_model[NUM_QUEUES][4];
  logic [31:0] qstall_model[NUM_QUEUES];
  logic [31:0] qfpfail_model[NUM_QUEUES];
  logic [31:0] qrebuilt_model[NUM_QUEUES];
  logic [31:0] qrbfail_model[NUM_QUEUES];
  logic [15:0] unmapped[24] = '{
      16'h0058,
      16'h003C,
      16'h0054,
      16'h005C,
      16'h0068,
      16'h007C,
      16'h0180,
      16'h0600,
      16'h0FFC,
      16'h1200,
      16'h1480,
      16'h1514,
      16'h1518,
      16'h15FC,
      16'h1600,
      16'h1910,
      16'h1A40,
      16'h1C00,
      16'h3000,
      16'h4500,
      16'h4840,
      16'h5000,
      16'h8000,
      16'hFFFC
  };

  // ===========================================================================
  // Weight and QUANTUM ranges
  // ===========================================================================

  // A refused write leaves the register and its output as they were. WEIGHT
  // runs from 1 to 255 and QUANTUM from 1 to 65,535.
  task automatic qcfg_refused(input int queue, input logic [31:0] data, input logic [3:0] strb,
                              input logic [31:0] held);
    write_expect(A_QCFG + 16'(4 * queue), data, strb, SLVERR);
    rd(A_QCFG + 16'(4 * queue), held);
    if (regs_sched_qcfg[queue] !== {held[21:16], held[13:8], held[7:0]}) begin
      fail($sformatf("qcfg %0d output after a refused write", queue));
    end
  endtask

  task automatic quantum_refused(input logic [31:0] data, input logic [3:0] strb,
                                 input logic [15:0] held);
    write_expect(A_QUANTUM, data, strb, SLVERR);
    rd(A_QUANTUM, 32'(held));
    if (regs_sched_quantum !== held) fail("quantum output after a refused write");
  endtask

  task automatic sched_ranges();
    // reset values are in range
    rd(A_QUANTUM, 32'd64);
    for (int q = 0; q < NUM_QUEUES; q++) rd(A_QCFG + 16'(4 * q), 32'h0020_0001);

    // WEIGHT 0 alone, and with a legal cap and reservation
    qcfg_refused(5, 32'h0000_0000, 4'hF, 32'h0020_0001);
    qcfg_refused(5, 32'h0010_0800, 4'hF, 32'h0020_0001);
    qcfg_refused(5, 32'hFFC0_C000, 4'hF, 32'h0020_0001);
    qcfg_refused(5, 32'h0000_0000, 4'b0001, 32'h0020_0001);

    // WEIGHT edges
    write_expect(A_QCFG + 16'd20, 32'h0010_08FF, 4'hF, OKAY);
    rd(A_QCFG + 16'd20, 32'h0010_08FF);
    if (regs_sched_qcfg[5] !== {6'd16, 6'd8, 8'd255}) fail("qcfg output at weight 255");
    qcfg_refused(5, 32'h0000_0000, 4'b0001, 32'h0010_08FF);
    write_expect(A_QCFG + 16'd20, 32'h0000_0001, 4'b0001, OKAY);
    rd(A_QCFG + 16'd20, 32'h0010_0801);
    if (regs_sched_qcfg[5] !== {6'd16, 6'd8, 8'd1}) fail("qcfg output at weight 1");

    // a weight in range does not carry a cap or reservation out of range
    qcfg_refused(5, 32'h0021_0002, 4'hF, 32'h0010_0801);
    qcfg_refused(5, 32'h0000_2102, 4'hF, 32'h0010_0801);
    qcfg_refused(22, 32'h0020_2000, 4'hF, 32'h0020_0001);
    write_expect(A_QCFG + 16'd88, 32'h0020_2003, 4'hF, OKAY);
    rd(A_QCFG + 16'd88, 32'h0020_2003);

    // QUANTUM 0 by a whole write and by a low byte or high byte alone
    quantum_refused(32'h0000_0000, 4'hF, 16'd64);
    quantum_refused(32'hFFFF_0000, 4'hF, 16'd64);
    quantum_refused(32'h0000_0000, 4'b0001, 16'd64);
    write_expect(A_QUANTUM, 32'h0000_0100, 4'hF, OKAY);
    quantum_refused(32'h0000_0000, 4'b0010, 16'h0100);

    // QUANTUM edges
    write_expect(A_QUANTUM, 32'h0000_0001, 4'hF, OKAY);
    rd(A_QUANTUM, 32'h0000_0001);
    if (regs_sched_quantum !== 16'd1) fail("quantum output at 1");
    write_expect(A_QUANTUM, 32'h0000_FFFF, 4'hF, OKAY);
    rd(A_QUANTUM, 32'h0000_FFFF);
    if (regs_sched_quantum !== 16'hFFFF) fail("quantum output at 65,535");
    write_expect(A_QUANTUM, 32'h0000_0040, 4'hF, OKAY);
    rd(A_QUANTUM, 32'h0000_0040);
    $display("weight and quantum ranges: ok");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    tbl_count = 0;
    clear_count = 0;
    commit_count = 0;
    abort_set_seen = '0;
    counter_watch = 1'b0;
    counter_updates = 0;
    retry_regs_bank_use[0] = '0;
    retry_regs_bank_use[1] = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_regs_event_valid[e] = 1'b0;
      engine_regs_event[e] = '0;
    end

    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;

    // reset values
    rd(A_ID, 32'h4C53_4831);
    rd(A_VERSION, VERSION_EXPECTED);
    rd(A_CTRL, 32'h0);
    rd(A_STATUS, 32'h1);
    rd(A_BANK_USE, 32'h0);
    rd(A_WATCHDOG, 32'h0);
    rd(A_REBUILD_WDOG, 32'hFFFF_FFFF);
    if (regs_retry_rebuild_watchdog !== 32'hFFFF_FFFF) fail("rebuild watchdog output at reset");
    rd(A_QUANTUM, 32'd64);
    rd(A_QUEUE_ENABLE, 32'h0);
    rd(A_QUEUE_ABORT, 32'h0);
    rd(A_ABORT_DONE, 32'h0);
    rd(A_IRQ_STATUS, 32'h0);
    rd(A_IRQ_ENABLE, 32'h0);
    rd(A_IRQ_COALESCE, 32'h1);
    rd(A_RING_BASE_LO, 32'h0);
    rd(A_RING_BASE_HI, 32'h0);
    rd(A_RING_SIZE, 32'h0);
    rd(A_RING_PROD, 32'h0);
    rd(A_RING_CONS, 32'h0);
    rd(A_ERRLOG, 32'h0);
    rd(A_ERR_COUNT, 32'h0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rd(A_QCFG + 16'(4 * q), 32'h0020_0001);
      for (int w = 0; w < 4; w++) rd(A_QCOUNT + 16'(16 * q + 4 * w), 32'h0);
      rd(A_QSTALL + 16'(4 * q), 32'h0);
      rd(A_QFPFAIL + 16'(4 * q), 32'h0);
      rd(A_QREBUILT + 16'(4 * q), 32'h0);
      rd(A_QRBFAIL + 16'(4 * q), 32'h0);
    end
    $display("reset values: ok");

    if ($test$plusargs("ranges")) begin
      sched_ranges();
      if (errors == 0) $display("TEST PASSED");
      $finish;
    end

    // unmapped addresses
    foreach (unmapped[i]) begin
      read_expect(unmapped[i], 32'h0, SLVERR);
      write_expect(unmapped[i], 32'hFFFF_FFFF, 4'hF, SLVERR);
    end
    $display("unmapped addresses: ok");

    // read-only registers refuse writes
    write_expect(A_ID, 32'h0, 4'hF, SLVERR);
    write_expect(A_STATUS, 32'h0, 4'hF, SLVERR);
    write_expect(A_RING_PROD, 32'h5, 4'hF, SLVERR);
    write_expect(A_QCOUNT + 16'h10, 32'h5, 4'hF, SLVERR);
    write_expect(A_QSTALL, 32'h5, 4'hF, SLVERR);
    write_expect(A_QSTALL + 16'h7C, 32'h5, 4'b0001, SLVERR);
    write_expect(A_QFPFAIL, 32'h5, 4'hF, SLVERR);
    write_expect(A_QFPFAIL + 16'h7C, 32'h5, 4'b0001, SLVERR);
    write_expect(A_QREBUILT, 32'h5, 4'hF, SLVERR);
    write_expect(A_QREBUILT + 16'h7C, 32'h5, 4'b0001, SLVERR);
    write_expect(A_QRBFAIL, 32'h5, 4'hF, SLVERR);
    write_expect(A_QRBFAIL + 16'h7C, 32'h5, 4'b0001, SLVERR);
    rd(A_ID, 32'h4C53_4831);
    rd(A_STATUS, 32'h1);

    // windows read as zero
    rd(A_LLR, 32'h0);
    rd(A_SCHED + 16'h0FFC, 32'h0);
    rd(A_CODE_PAIR + 16'h04FC, 32'h0);
    rd(A_CODE_LAYER + 16'h003C, 32'h0);
    rd(A_STRIPE + 16'h0080, 32'h0);
    rd(A_COMMIT, 32'h0);

    // read-write registers with byte strobes
    wr(A_WATCHDOG, 32'hDEAD_BEEF);
    rd(A_WATCHDOG, 32'hDEAD_BEEF);
    write_expect(A_WATCHDOG, 32'h1122_3344, 4'b0101, OKAY);
    rd(A_WATCHDOG, 32'hDE22_BE44);
    if (regs_retry_watchdog !== 32'hDE22_BE44) fail("watchdog output");

    // REBUILD_WDOG refuses a value of 0 after WSTRB merging
    wr(A_REBUILD_WDOG, 32'h0000_00FF);
    rd(A_REBUILD_WDOG, 32'h0000_00FF);
    write_expect(A_REBUILD_WDOG, 32'h0, 4'hF, SLVERR);
    write_expect(A_REBUILD_WDOG, 32'h0, 4'b0001, SLVERR);
    rd(A_REBUILD_WDOG, 32'h0000_00FF);
    if (regs_retry_rebuild_watchdog !== 32'h0000_00FF) fail("rebuild watchdog changed by 0");
    write_expect(A_REBUILD_WDOG, 32'h1234_0000, 4'b1100, OKAY);
    write_expect(A_REBUILD_WDOG, 32'h0, 4'b0001, OKAY);
    rd(A_REBUILD_WDOG, 32'h1234_0000);
    write_expect(A_REBUILD_WDOG, 32'h0, 4'b0000, OKAY);
    rd(A_REBUILD_WDOG, 32'h1234_0000);
    wr(A_REBUILD_WDOG, 32'h0000_0001);
    rd(A_REBUILD_WDOG, 32'h0000_0001);
    if (regs_retry_rebuild_watchdog !== 32'h0000_0001) fail("rebuild watchdog output");
    wr(A_REBUILD_WDOG, 32'hFFFF_FFFF);
    rd(A_REBUILD_WDOG, 32'hFFFF_FFFF);
    wr(A_QUANTUM, 32'hFFFF_1234);
    rd(A_QUANTUM, 32'h0000_1234);
    if (regs_sched_quantum !== 16'h1234) fail("quantum output");
    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd(A_IRQ_ENABLE, 32'hF);
    wr(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_COALESCE, 32'h0001_0004);
    rd(A_IRQ_COALESCE, 32'h0001_0004);
    wr(A_QUEUE_ENABLE, 32'hA5A5_0F0F);
    rd(A_QUEUE_ENABLE, 32'hA5A5_0F0F);
    if (regs_sched_queue_enable !== 32'hA5A5_0F0F) fail("queue enable output");
    if (regs_intake_queue_enable !== 32'hA5A5_0F0F) fail("intake queue enable output");
    wr(A_QCFG + 16'd20, 32'h0020_1008);
    rd(A_QCFG + 16'd20, 32'h0020_1008);
    if (regs_sched_qcfg[5] !== {6'd32, 6'd16, 8'd8}) fail("qcfg output");
    write_expect(A_QCFG + 16'd20, 32'h0021_0000, 4'hF, SLVERR);
    write_expect(A_QCFG + 16'd20, 32'h0000_2100, 4'hF, SLVERR);
    write_expect(A_QCFG + 16'd20, 32'h0003_0000, 4'b0100, OKAY);
    rd(A_QCFG + 16'd20, 32'h0003_1008);
    $display("read-write registers: ok");

    // ring setup while disabled
    write_expect(A_CTRL, 32'h1, 4'hF, SLVERR);
    write_expect(A_RING_SIZE, 32'h0, 4'hF, SLVERR);
    wr(A_RING_CONS, 32'h0);
    write_expect(A_RING_CONS, 32'h1, 4'hF, SLVERR);
    begin
      int count_before;
      count_before = clear_count;
      wr(A_RING_BASE_LO, 32'h1234_567F);
      wr(A_RING_BASE_HI, 32'h0000_00AB);
      wr(A_RING_SIZE, 32'h4);
      wait_cycles(2);
      if (clear_count != count_before + 3) fail("ring clear pulses");
    end
    rd(A_RING_BASE_LO, 32'h1234_5660);
    rd(A_RING_BASE_HI, 32'hAB);
    rd(A_RING_SIZE, 32'h4);
    if (regs_intake_ring_base !== 40'hAB_1234_5660) fail("ring base output");
    wr(A_RING_CONS, 32'd15);
    write_expect(A_RING_CONS, 32'd16, 4'hF, SLVERR);
    rd(A_RING_CONS, 32'd15);
    wr(A_RING_SIZE, 32'h4);
    rd(A_RING_CONS, 32'd0);
    wr(A_RING_CONS, 32'd9);
    intake_regs_ring_prod = 16'd7;
    rd(A_RING_PROD, 32'd7);

    // tables while disabled
    table_expect(A_LLR + 16'(4 * (8 * 3 + 5)), 32'hFFFF_FFF5, TBL_LLR, 29, 32'h15, 1'b1);
    table_expect(A_PROFILE + 16'(16 * 7 + 0), 32'd32, TBL_PROFILE, 28, 32'd32, 1'b1);
    table_expect(A_PROFILE + 16'(16 * 2 + 8), 32'hFFFF_FFFF, TBL_PROFILE, 10, 32'h1FFF, 1'b1);
    table_refused(A_PROFILE + 16'(16 * 7 + 0), 32'd0, 4'hF);
    table_refused(A_PROFILE + 16'(16 * 7 + 0), 32'd33, 4'hF);
    profile_fields();
    table_expect(A_RETRY + 16'(4 * (16 * 3 + 15)), 32'h0000_ABCD, TBL_RETRY, 63, 32'hABCD, 1'b1);
    table_expect(A_RETRY_LEN + 16'd12, 32'd16, TBL_RETRY_LEN, 3, 32'd16, 1'b1);
    table_refused(A_RETRY_LEN, 32'd0, 4'hF);
    table_refused(A_RETRY_LEN, 32'd17, 4'hF);
    neighbor_fields(1'b1);
    stripe_fields(1'b1);
    table_expect(A_SCHED + 16'(4 * (128 * 7 + 4 * 31 + 3)), {25'b0, 5'd16, 2'd3}, TBL_SCHED, 1023, {
                 25'b0, 5'd16, 2'd3}, 1'b1);
    table_refused(A_SCHED, {25'b0, 5'd0, 2'd1}, 4'hF);
    table_refused(A_SCHED, {25'b0, 5'd17, 2'd1}, 4'hF);
    table_refused(A_LLR, 32'h1, 4'b0111);
    table_expect(A_CODE_PAIR + 16'(4 * 319), 32'hC9AB_C9EF, TBL_CODE_PAIR, 319, 32'hC9AB_C9EF,
                 1'b0);
    table_refused(A_CODE_PAIR, 32'h0000_CA00, 4'hF);
    table_refused(A_CODE_PAIR, 32'hCA00_0000, 4'hF);
    table_expect(A_CODE_PAIR + 16'h4, 32'h4A00_4A00, TBL_CODE_PAIR, 1, 32'h4A00_4A00, 1'b0);
    table_expect(A_CODE_LAYER + 16'(4 * 15), 32'd20, TBL_CODE_LAYER, 15, 32'd20, 1'b0);
    table_refused(A_CODE_LAYER, 32'd0, 4'hF);
    table_refused(A_CODE_LAYER, 32'd21, 4'hF);
    $display("tables: ok");

    // bank protection and commit
    retry_regs_bank_use[1] = 6'd3;
    rd(A_BANK_USE, 32'h0003_0000);
    table_refused(A_LLR, 32'h1, 4'hF);
    table_refused(A_NEIGHBOR + 16'h8, 32'h0000_0003, 4'hF);
    table_refused(A_RETRY + 16'h8, retry_word(0, 1, 1, 0, 1, 1, 0, 0), 4'hF);
    table_refused(A_STRIPE + 16'h0044, 32'h0000_0321, 4'hF);
    retry_regs_bank_use[0] = 6'd5;
    retry_regs_bank_use[1] = 6'd0;
    table_expect(A_LLR, 32'h1, TBL_LLR, 0, 32'h1, 1'b1);
    wr(A_COMMIT, 32'h1);
    if (regs_all_active_bank !== 1'b1) fail("commit did not flip the bank");
    rd(A_STATUS, 32'h3);
    table_refused(A_LLR, 32'h1, 4'hF);
    table_refused(A_NEIGHBOR + 16'h8, 32'h0000_0003, 4'hF);
    table_refused(A_STRIPE + 16'h00BC, 32'h0000_0200, 4'hF);
    retry_regs_bank_use[0] = 6'd0;
    table_expect(A_LLR, 32'h1, TBL_LLR, 0, 32'h1, 1'b0);
    neighbor_fields(1'b0);
    stripe_fields(1'b0);
    wr(A_COMMIT, 32'h0);
    rd(A_STATUS, 32'h3);
    wr(A_COMMIT, 32'h1);
    rd(A_STATUS, 32'h1);
    if (commit_count != 2) fail("commit pulses");
    $display("banks: ok");

    // enable
    wr(A_CTRL, 32'h1);
    rd(A_CTRL, 32'h1);
    wait_cycles(2);
    if (!regs_all_enable || regs_all_disabled) fail("enable");
    rd(A_STATUS, 32'h0);
    table_refused(A_CODE_PAIR, 32'h1, 4'hF);
    write_expect(A_RING_SIZE, 32'h5, 4'hF, SLVERR);
    write_expect(A_RING_BASE_LO, 32'h0, 4'hF, SLVERR);
    wr(A_RING_CONS, 32'd3);
    table_expect(A_LLR + 16'h4, 32'h2, TBL_LLR, 1, 32'h2, 1'b1);

    // disabled needs every unit idle
    sched_regs_slots_used = 6'd2;
    wr(A_CTRL, 32'h0);
    wait_cycles(2);
    rd(A_STATUS, 32'h0000_0200);
    sched_regs_slots_used = 6'd0;
    output_regs_busy = 1'b1;
    wait_cycles(2);
    rd(A_STATUS, 32'h0);
    output_regs_busy = 1'b0;
    intake_regs_busy = 1'b1;
    wait_cycles(2);
    rd(A_STATUS, 32'h0);
    intake_regs_busy = 1'b0;
    wait_cycles(2);
    rd(A_STATUS, 32'h1);
    $display("enable and disabled: ok");

    // per-queue counters
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int w = 0; w < 4; w++) qcount_model[q][w] = 0;
      qstall_model[q]   = 0;
      qfpfail_model[q]  = 0;
      qrebuilt_model[q] = 0;
      qrbfail_model[q]  = 0;
    end
    counter_watch = 1'b1;
    for (int n = 0; n < 300; n++) begin
      lsh_count_t  count;
      lsh_status_e status;
      int          status_code;
      count.queue = QUEUE_W'($urandom_range(0, 3) == 0 ? 7 : $urandom_range(0, NUM_QUEUES - 1));
      count.iterations = ITER_W'($urandom_range(0, 32));
      count.decodes = STAGE_CNT_W'($urandom_range(0, 16));
      // every stall count from none to all of the decodes
      count.stalls = (n % 4 == 0) ? count.decodes : STAGE_CNT_W'($urandom_range(0, count.decodes));
      // a quarter of the records end a rebuild
      status_code = ($urandom_range(0, 3) == 0) ? $urandom_range(12, 14) : $urandom_range(0, 15);
      status = lsh_status_e'(status_code);
      count.failed = !(status inside {ST_OK, ST_REBUILT});
      count.rebuilt = (status == ST_REBUILT);
      count.rb_failed = (status inside {ST_REBUILD_MEMBER, ST_REBUILD_CRC});
      qrebuilt_model[count.queue] += 32'(count.rebuilt);
      qrbfail_model[count.queue] += 32'(count.rb_failed);
      count.fp_failed = 1'($urandom_range(0, 1));
      qfpfail_model[count.queue] += 32'(count.fp_failed);
      qcount_model[count.queue][0] += 1;
      qcount_model[count.queue][1] += 32'(count.failed);
      qcount_model[count.queue][2] += 32'(count.iterations);
      qcount_model[count.queue][3] += (count.decodes != 0) ? 32'(count.decodes) - 1 : 0;
      qstall_model[count.queue] += 32'(count.stalls);
      @(negedge clk);
      output_regs_count_valid = 1'b1;
      output_regs_count = count;
      if ($urandom_range(0, 1) == 0) begin
        @(negedge clk);
        output_regs_count_valid = 1'b0;
      end
    end
    @(negedge clk);
    output_regs_count_valid = 1'b0;
    wait_cycles(3);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int w = 0; w < 4; w++) rd(A_QCOUNT + 16'(16 * q + 4 * w), qcount_model[q][w]);
      rd(A_QSTALL + 16'(4 * q), qstall_model[q]);
      rd(A_QFPFAIL + 16'(4 * q), qfpfail_model[q]);
      rd(A_QREBUILT + 16'(4 * q), qrebuilt_model[q]);
      rd(A_QRBFAIL + 16'(4 * q), qrbfail_model[q]);
    end
    counter_watch = 1'b0;
    if (counter_updates != 300) fail($sformatf("%0d counter updates for 300", counter_updates));
    if (qstall_model[7] == 0) fail("no stall counted on queue 7 before the reset check");
    if (qfpfail_model[7] == 0) fail("no first-pass failure counted on queue 7");
    if (qrebuilt_model[7] == 0) fail("no rebuilt job counted on queue 7");
    if (qrbfail_model[7] == 0) fail("no failed rebuild counted on queue 7");
    $display("counters: ok");

    // event log order, overflow and error count
    wr(A_IRQ_ENABLE, 32'h2);
    drive_events(8'b1010_0101, 3, EV_SENSE_STALE);
    wait_cycles(3);
    if (!irq) fail("error interrupt");
    rd(A_IRQ_STATUS, 32'h2);
    rd(A_ERR_COUNT, 32'd4);
    rd(A_ERRLOG, errlog_word(UNIT_INTAKE, 3, EV_SENSE_STALE));
    rd(A_ERRLOG, errlog_word(UNIT_RETRY, 3, EV_SENSE_STALE));
    rd(A_ERRLOG, errlog_word(UNIT_ENGINE0, 3, EV_SENSE_STALE));
    rd(A_ERRLOG, errlog_word(UNIT_OUTPUT, 3, EV_SENSE_STALE));
    rd(A_ERRLOG, 32'h0);
    wr(A_IRQ_STATUS, 32'h2);
    rd(A_IRQ_STATUS, 32'h0);
    wait_cycles(2);
    if (irq) fail("interrupt after clear");
    drive_events(8'hFF, 9, EV_WATCHDOG);
    drive_events(8'hFF, 10, EV_READ_LOST);
    drive_events(8'b0100_0000, 11, EV_BUF_PARITY);
    wait_cycles(3);
    rd(A_ERR_COUNT, 32'd21);
    for (int i = 0; i < 8; i++) rd(A_ERRLOG, errlog_word(UNIT_INTAKE + i, 9, EV_WATCHDOG));
    for (int i = 0; i < 8; i++) rd(A_ERRLOG, errlog_word(UNIT_INTAKE + i, 10, EV_READ_LOST));
    rd(A_ERRLOG, 32'h0);
    write_expect(A_ERRLOG, 32'h0, 4'hF, SLVERR);
    $display("event log: ok");

    // completion and abort causes
    wr(A_IRQ_STATUS, 32'hF);
    wr(A_IRQ_ENABLE, 32'h5);
    @(negedge clk);
    intake_regs_irq_completion = 1'b1;
    @(negedge clk);
    intake_regs_irq_completion = 1'b0;
    wait_cycles(2);
    if (!irq) fail("completion interrupt");
    rd(A_IRQ_STATUS, 32'h1);
    wr(A_IRQ_STATUS, 32'h1);
    wr(A_QUEUE_ENABLE, 32'hFFFF_FFFF);
    abort_set_seen = '0;
    wr(A_QUEUE_ABORT, 32'h0000_0110);
    wait_cycles(2);
    if (abort_set_seen !== 32'h0000_0110) fail("abort pulses");
    rd(A_QUEUE_ABORT, 32'h0000_0110);
    rd(A_QUEUE_ENABLE, 32'hFFFF_FEEF);
    wr(A_QUEUE_ENABLE, 32'hFFFF_FFFF);
    if (regs_sched_queue_enable !== 32'hFFFF_FEEF) fail("queue enabled while aborting");
    @(negedge clk);
    sched_regs_abort_done = 32'h0000_0010;
    @(negedge clk);
    sched_regs_abort_done = '0;
    wait_cycles(2);
    rd(A_QUEUE_ABORT, 32'h0000_0100);
    rd(A_ABORT_DONE, 32'h0000_0010);
    rd(A_IRQ_STATUS, 32'h4);
    wr(A_ABORT_DONE, 32'h0000_0010);
    rd(A_ABORT_DONE, 32'h0);
    $display("interrupts and abort: ok");

    // a read that meets a write of the same register sees the old value
    wr(A_WATCHDOG, 32'h0000_0001);
    @(negedge clk);
    s_axil_awaddr  = A_WATCHDOG;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = 32'h0000_0002;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_araddr  = A_WATCHDOG;
    s_axil_arvalid = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    #0.5;
    if (!(s_axil_awready && s_axil_wready && s_axil_arready)) fail("same-cycle accept");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    #0.5;
    while (!s_axil_rvalid) sample_point();
    if (s_axil_rdata !== 32'h1) fail("read beside a write did not return the old value");
    @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    rd(A_WATCHDOG, 32'h2);

    // fatal event stops the block
    wr(A_CTRL, 32'h1);
    drive_events(8'b0000_0010, 0, EV_PTR_FATAL);
    wait_cycles(3);
    if (regs_all_enable) fail("enable after a fatal event");
    rd(A_STATUS, 32'h4);
    rd(A_IRQ_STATUS, 32'hE);
    rd(A_ERRLOG, errlog_word(UNIT_SCHED, 0, EV_PTR_FATAL));
    $display("fatal: ok");

    // reset clears everything
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    #0.5;
    if (s_axil_awready || s_axil_wready || s_axil_arready) fail("ready in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    if (!(s_axil_awready && s_axil_wready && s_axil_arready)) fail("not ready after reset");
    rd(A_STATUS, 32'h1);
    rd(A_WATCHDOG, 32'h0);
    rd(A_REBUILD_WDOG, 32'hFFFF_FFFF);
    rd(A_ERR_COUNT, 32'h0);
    rd(A_QCOUNT + 16'h70, 32'h0);
    rd(A_QSTALL + 16'h1C, 32'h0);
    rd(A_QFPFAIL + 16'h1C, 32'h0);
    rd(A_QREBUILT + 16'h1C, 32'h0);
    rd(A_QRBFAIL + 16'h1C, 32'h0);

    // write address and data on their own schedules
    model_reset();
    model_check();
    for (int batch = 0; batch < 48; batch++) begin
      order_e  order;
      bready_e bready;
      order  = order_e'(batch % 4);
      bready = bready_e'((batch / 4) % 3);
      split_batch(order, bready);
      model_check();
    end
    $display("split write channels: ok");

    // first-pass status bit, profile window and event unit
    bf_regs_fp_unusable = 1'b1;
    rd(A_STATUS, 32'h9);
    bf_regs_fp_unusable = 1'b0;
    rd(A_STATUS, 32'h1);
    fp_profile_fields(1'b1);
    retry_regs_bank_use[1] = 6'd1;
    table_refused(A_FP_PROFILE, 32'd4, 4'hF);
    table_refused(A_FP_PROFILE + 16'h4, 32'h0, 4'hF);
    retry_regs_bank_use[0] = 6'd2;
    retry_regs_bank_use[1] = 6'd0;
    table_expect(A_FP_PROFILE + 16'h24, 32'h5555_5555, TBL_FP_PROFILE, 9, 32'h5555_5555, 1'b1);
    wr(A_COMMIT, 32'h1);
    table_refused(A_FP_PROFILE, 32'd4, 4'hF);
    retry_regs_bank_use[0] = 6'd0;
    fp_profile_fields(1'b0);
    wr(A_COMMIT, 32'h1);
    rd(A_STATUS, 32'h1);
    rd(A_ERR_COUNT, 32'h0);
    drive_events(9'h1FF, 4, EV_FP_UNUSABLE);
    drive_events(9'h100, 6, EV_FSM_ILLEGAL);
    wait_cycles(3);
    rd(A_ERR_COUNT, 32'd10);
    for (int i = 0; i < 8; i++) rd(A_ERRLOG, errlog_word(UNIT_INTAKE + i, 4, EV_FP_UNUSABLE));
    rd(A_ERRLOG, errlog_word(UNIT_FIRST, 4, EV_FP_UNUSABLE));
    rd(A_ERRLOG, errlog_word(UNIT_FIRST, 6, EV_FSM_ILLEGAL));
    rd(A_ERRLOG, 32'h0);
    $display("first-pass registers: ok");

    // state upsets of the write, read, window and commit FSMs
    upsets_done = 0;
    upset_window_write(5'b00010, 0, 4, 0, 32'h11, OKAY);
    upset_window_write(5'b00100, 4, 0, 0, 32'h12, OKAY);
    upset_window_write(5'b01000, 0, 0, 0, 32'h13, OKAY);
    upset_window_write(5'b10000, 0, 0, 4, 32'h14, OKAY);
    upset_window_write(5'b00001, 3, 3, 0, 32'h15, OKAY);
    retry_regs_bank_use[1] = 6'd1;
    upset_window_write(5'b01000, 0, 0, 0, 32'h16, SLVERR);
    upset_window_write(5'b10000, 2, 0, 3, 32'h17, SLVERR);
    retry_regs_bank_use[1] = 6'd0;
    $display("write FSM upsets: ok");

    // A read of ERRLOG in hand of an upset removes one entry.
    for (int state = 0; state < 3; state++) begin
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      int          count_before;
      axil_read(A_ERR_COUNT, read_data, read_resp);
      count_before = int'(read_data);
      drive_events(9'h003, 7 + state, EV_SENSE_STALE);
      wait_cycles(3);
      fork
        read_delayed(A_ERRLOG, 3, read_data, read_resp);
        upset(FSM_READ, 8'd1 << state);
      join
      if ((read_data !== errlog_word(
              UNIT_INTAKE, 7 + state, EV_SENSE_STALE
          )) || (read_resp !== OKAY)) begin
        fail($sformatf("ERRLOG read in hand of upset %0d: 0x%08h", state, read_data));
      end
      wait_cycles(3);
      rd(A_ERR_COUNT, 32'(count_before + 3));
      rd(A_ERRLOG, errlog_word(UNIT_SCHED, 7 + state, EV_SENSE_STALE));
      rd(A_ERRLOG, ERRLOG_REGS_ILLEGAL);
      rd(A_ERRLOG, 32'h0);
    end
    begin
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      int          count_before;
      axil_read(A_ERR_COUNT, read_data, read_resp);
      count_before = int'(read_data);
      fork
        read_delayed(16'h1518, 2, read_data, read_resp);
        upset(FSM_READ, 8'b100);
      join
      if ((read_data !== 32'h0) || (read_resp !== SLVERR))
        fail("unmapped read in hand of an upset");
      upset_logged(count_before);
    end
    $display("read FSM upsets: ok");

    // The table bus write and the commit pulse go out once.
    for (int state = 0; state < 2; state++) begin
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      int          count_before;
      int          tbl_before;
      int          commit_before;
      logic        bank_before;
      axil_read(A_ERR_COUNT, read_data, read_resp);
      count_before = int'(read_data);
      tbl_before   = tbl_count;
      fork
        wr(A_FP_PROFILE + 16'h20, 32'd7 + 32'(state));
        upset(FSM_ACCESS, 8'd1 << state);
      join
      wait_cycles(2);
      if (tbl_count != tbl_before + 1)
        fail($sformatf("%0d table writes in hand of an upset", tbl_count - tbl_before));
      if (tbl_last.data !== 32'd7 + 32'(state)) fail("table write in hand of an upset");
      upset_logged(count_before);
      axil_read(A_ERR_COUNT, read_data, read_resp);
      count_before  = int'(read_data);
      commit_before = commit_count;
      bank_before   = regs_all_active_bank;
      fork
        wr(A_COMMIT, 32'h1);
        upset(FSM_COMMIT, 8'd1 << state);
      join
      wait_cycles(2);
      if (commit_count != commit_before + 1)
        fail($sformatf("%0d commit pulses for one commit", commit_count - commit_before));
      if (regs_all_active_bank !== !bank_before) fail("commit in hand of an upset");
      upset_logged(count_before);
    end
    $display("window and commit FSM upsets: ok");

    // The event of an upset goes ahead of unit events of the same cycle.
    begin
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      axil_read(A_ERR_COUNT, read_data, read_resp);
      @(negedge clk);
      intake_regs_event_valid = 1'b1;
      intake_regs_event       = make_event(2, EV_SENSE_DUPLICATE);
      bf_regs_event_valid     = 1'b1;
      bf_regs_event           = make_event(3, EV_FP_UNUSABLE);
      for (int b = 0; b < 2; b++) u_dut.commit_state_q[b] = 1'b0;
      @(negedge clk);
      intake_regs_event_valid = 1'b0;
      bf_regs_event_valid     = 1'b0;
      wait_cycles(3);
      rd(A_ERR_COUNT, read_data + 32'd3);
      rd(A_ERRLOG, ERRLOG_REGS_ILLEGAL);
      rd(A_ERRLOG, errlog_word(UNIT_INTAKE, 2, EV_SENSE_DUPLICATE));
      rd(A_ERRLOG, errlog_word(UNIT_FIRST, 3, EV_FP_UNUSABLE));
      rd(A_ERRLOG, 32'h0);
      upsets_done++;
    end
    $display("state upsets: %0d, ok", upsets_done);



    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_lsh_unload_output.sv : engine unloads into the output, with unload upsets
// =============================================================================

module tb_lsh_unload_output;
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
  import lsh_output_pkg::*;

  localparam int LANES = Z;
  localparam int MAX_JOBS = 600;
  localparam int JOBS = 400;
  localparam logic [ADDR_W-1:0] DATA_BASE = 40'h24_0000_0000;
  localparam int JOB_SPAN = 16384;
  localparam int INFO_BYTES = DATA_BEATS * BEAT_BYTES;
  localparam int CRC_BYTES = CRC_W / 8;
  localparam int UPSET_GAP = 700;
  localparam int WATCHDOG_CYCLES = 1000000;

  // illegal values written into the unload state
  localparam logic [2:0] UNLOAD_ILLEGAL[3] = '{3'b011, 3'b110, 3'b000};

  // ===========================================================================
  // Clock, reset and the units
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                               ctrl_unload_req_valid       [NUM_ENGINES];
  logic                               unload_ctrl_req_ready       [NUM_ENGINES];
  lsh_dec_unload_req_t                ctrl_unload_req             [NUM_ENGINES];
  logic                [         1:0] unload_ctrl_bank_busy       [NUM_ENGINES];
  logic                               unload_dp_rd_valid          [NUM_ENGINES];
  logic                               unload_dp_rd_bank           [NUM_ENGINES];
  logic                [   COL_W-1:0] unload_dp_rd_col            [NUM_ENGINES];
  logic                [   LANES-1:0] dp_unload_rd_signs          [NUM_ENGINES];
  logic                [ SHIFT_W-1:0] dp_unload_rd_rotation       [NUM_ENGINES];
  logic                               engine_output_unload_valid  [NUM_ENGINES];
  logic                               output_engine_unload_ready  [NUM_ENGINES];
  logic                [  DATA_W-1:0] engine_output_unload_data   [NUM_ENGINES];
  logic                               engine_output_unload_last   [NUM_ENGINES];
  lsh_unload_hdr_t                    engine_output_unload_hdr    [NUM_ENGINES];
  logic                               engine_output_unload_discard[NUM_ENGINES];
  logic                               unload_ctrl_illegal_valid   [NUM_ENGINES];
  logic                [  SLOT_W-1:0] unload_ctrl_illegal_slot    [NUM_ENGINES];
  logic                               output_bf_unload_ready;
  logic                               output_retry_verdict_valid;
  lsh_verdict_t                       output_retry_verdict;
  logic                               retry_output_end_ready;
  logic                               output_retry_end_done_valid;
  logic                [  SLOT_W-1:0] output_retry_end_done_slot;
  logic                               output_retry_rb_ready;
  logic                               output_retry_rb_fault_valid;
  logic                               output_retry_rb_fault_begun;
  logic                               intake_output_reject_ready;
  logic                               output_intake_ring_advance;
  logic                               output_regs_busy;
  logic                               output_regs_count_valid;
  lsh_count_t                         output_regs_count;
  logic                               output_regs_event_valid;
  lsh_event_t                         output_regs_event;
  logic                [AXI_ID_W-1:0] m_axi_awid;
  logic                [  ADDR_W-1:0] m_axi_awaddr;
  logic                [         7:0] m_axi_awlen;
  logic                [         2:0] m_axi_awsize;
  logic                [         1:0] m_axi_awburst;
  logic                [         3:0] m_axi_awcache;
  logic                [         2:0] m_axi_awprot;
  logic                               m_axi_awvalid;
  logic                               m_axi_awready;
  logic                [  DATA_W-1:0] m_axi_wdata;
  logic                [  STRB_W-1:0] m_axi_wstrb;
  logic                               m_axi_wlast;
  logic                               m_axi_wvalid;
  logic                               m_axi_wready;
  logic                               m_axi_bvalid;
  logic                               m_axi_bready;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_unload
    lsh_dec_unload #(
        .LANES(LANES)
    ) u_unload (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .ctrl_unload_req_valid       (ctrl_unload_req_valid[e]),
        .unload_ctrl_req_ready       (unload_ctrl_req_ready[e]),
        .ctrl_unload_req             (ctrl_unload_req[e]),
        .unload_ctrl_bank_busy       (unload_ctrl_bank_busy[e]),
        .unload_dp_rd_valid          (unload_dp_rd_valid[e]),
        .unload_dp_rd_bank           (unload_dp_rd_bank[e]),
        .unload_dp_rd_col            (unload_dp_rd_col[e]),
        .dp_unload_rd_signs          (dp_unload_rd_signs[e]),
        .dp_unload_rd_rotation       (dp_unload_rd_rotation[e]),
        .engine_output_unload_valid  (engine_output_unload_valid[e]),
        .output_engine_unload_ready  (output_engine_unload_ready[e]),
        .engine_output_unload_data   (engine_output_unload_data[e]),
        .engine_output_unload_last   (engine_output_unload_last[e]),
        .engine_output_unload_hdr    (engine_output_unload_hdr[e]),
        .engine_output_unload_discard(engine_output_unload_discard[e]),
        .unload_ctrl_illegal_valid   (unload_ctrl_illegal_valid[e]),
        .unload_ctrl_illegal_slot    (unload_ctrl_illegal_slot[e])
    );
  end

  lsh_output u_output (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .engine_output_unload_valid  (engine_output_unload_valid),
      .output_engine_unload_ready  (output_engine_unload_ready),
      .engine_output_unload_data   (engine_output_unload_data),
      .engine_output_unload_last   (engine_output_unload_last),
      .engine_output_unload_hdr    (engine_output_unload_hdr),
      .engine_output_unload_discard(engine_output_unload_discard),
      .bf_output_unload_valid      (1'b0),
      .output_bf_unload_ready      (output_bf_unload_ready),
      .bf_output_unload_data       ('0),
      .bf_output_unload_last       (1'b0),
      .bf_output_unload_hdr        ('0),
      .bf_output_unload_discard    (1'b0),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (1'b0),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            ('0),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot),
      .retry_output_rb_valid       (1'b0),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .retry_output_rb             ('0),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun),
      .intake_output_reject_valid  (1'b0),
      .intake_output_reject_ready  (intake_output_reject_ready),
      .intake_output_reject        ('0),
      .intake_output_ring_addr     ('0),
      .intake_output_ring_phase    (1'b1),
      .intake_output_ring_space    (1'b1),
      .output_intake_ring_advance  (output_intake_ring_advance),
      .output_regs_busy            (output_regs_busy),
      .output_regs_count_valid     (output_regs_count_valid),
      .output_regs_count           (output_regs_count),
      .output_regs_event_valid     (output_regs_event_valid),
      .output_regs_event           (output_regs_event),
      .m_axi_awid                  (m_axi_awid),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_awsize                (m_axi_awsize),
      .m_axi_awburst               (m_axi_awburst),
      .m_axi_awcache               (m_axi_awcache),
      .m_axi_awprot                (m_axi_awprot),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wstrb                 (m_axi_wstrb),
      .m_axi_wlast                 (m_axi_wlast),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_bid                   ('0),
      .m_axi_bresp                 (2'b00),
      .m_axi_bvalid                (m_axi_bvalid),
      .m_axi_bready                (m_axi_bready)
  );

  // ===========================================================================
  // Failure and watchdog
  // ===========================================================================

  int cycle = 0;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  logic [DATA_W-1:0] job_beat         [MAX_JOBS] [DATA_BEATS];
  int                job_beats_written[MAX_JOBS];
  bit                job_verdict      [MAX_JOBS];
  int                verdicts = 0;
  int                next_job = 0;

  function automatic logic [31:0] ref_crc(input logic [7:0] bytes[], input int length);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc = crc ^ {24'h0, bytes[i]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic lsh_jid_t job_jid(input int k);
    lsh_jid_t jid;
    jid.slot  = SLOT_W'(k % NUM_SLOTS);
    jid.epoch = EPOCH_W'(k / NUM_SLOTS);
    return jid;
  endfunction

  function automatic logic [ADDR_W-1:0] job_dest(input int k);
    return DATA_BASE + ADDR_W'(k * JOB_SPAN);
  endfunction

  // payload with a matching CRC, so every verdict must be OK
  task automatic make_job(input int k);
    logic [ 7:0] info[];
    logic [31:0] crc;
    info = new[INFO_BYTES];
    foreach (info[i]) info[i] = 8'($urandom);
    crc = ref_crc(info, INFO_BYTES - CRC_BYTES);
    for (int i = 0; i < CRC_BYTES; i++) info[INFO_BYTES-CRC_BYTES+i] = crc[8*i+:8];
    for (int c = 0; c < DATA_BEATS; c++) begin
      for (int b = 0; b < BEAT_BYTES; b++) job_beat[k][c][8*b+:8] = info[c*BEAT_BYTES+b];
    end
    job_beats_written[k] = 0;
    job_verdict[k] = 1'b0;
  endtask

  // A slot is used again only after the verdict of its last job
  function automatic bit slot_ready(input int k);
    return k < NUM_SLOTS || job_verdict[k-NUM_SLOTS];
  endfunction

  // ===========================================================================
  // Decoder control and APP bank models
  // ===========================================================================

  int bank_job[NUM_ENGINES][2];

  // Memory lane j of a column holds bit (j + rotation) mod LANES
  function automatic logic [SHIFT_W-1:0] rotation_of(input int k, input int c);
    return SHIFT_W'(k * 7 + c * 13);
  endfunction

  function automatic logic [LANES-1:0] lanes_of(input int k, input int c);
    logic [LANES-1:0] lanes;
    int rotation;
    rotation = int'(rotation_of(k, c));
    for (int j = 0; j < LANES; j++) lanes[j] = job_beat[k][c][(j+rotation)%LANES];
    return lanes;
  endfunction

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_model
    bit req_fired;

    always @(posedge clk) begin
      req_fired = rst_n && ctrl_unload_req_valid[e] && unload_ctrl_req_ready[e];
      if (unload_dp_rd_valid[e]) begin
        dp_unload_rd_signs[e] <= lanes_of(
            bank_job[e][unload_dp_rd_bank[e]], int'(unload_dp_rd_col[e])
        );
        dp_unload_rd_rotation[e] <= rotation_of(
            bank_job[e][unload_dp_rd_bank[e]], int'(unload_dp_rd_col[e])
        );
      end
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        ctrl_unload_req_valid[e] = 1'b0;
      end else begin
        if (req_fired) ctrl_unload_req_valid[e] = 1'b0;
        if (!ctrl_unload_req_valid[e] && next_job < JOBS && slot_ready(
                next_job
            ) && ($urandom % 4 == 0)) begin
          for (int bank = 0; bank < 2; bank++) begin
            if (!ctrl_unload_req_valid[e] && !unload_ctrl_bank_busy[e][bank]) begin
              make_job(next_job);
              bank_job[e][bank] = next_job;
              ctrl_unload_req_valid[e] = 1'b1;
              ctrl_unload_req[e].app_bank = 1'(bank);
              ctrl_unload_req[e].hdr.jid = job_jid(next_job);
              ctrl_unload_req[e].hdr.dest_addr = job_dest(next_job);
              next_job++;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // DRAM model and verdicts
  // ===========================================================================

  logic [ADDR_W-1:0] aw_addr_queue [$];
  int                w_beat = 0;
  int                b_pending = 0;

  always @(negedge clk) begin
    m_axi_awready = ($urandom % 100) < 70;
    m_axi_wready  = ($urandom % 100) < 80;
    m_axi_bvalid  = rst_n && (b_pending != 0);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) aw_addr_queue.push_back(m_axi_awaddr);
      if (m_axi_bvalid && m_axi_bready) b_pending--;
      if (m_axi_wvalid && m_axi_wready) begin
        logic [ADDR_W-1:0] addr;
        int k;
        int c;
        if (aw_addr_queue.size() == 0) fail("write data ahead of its address");
        addr = aw_addr_queue[0] + ADDR_W'(w_beat * BEAT_BYTES);
        k = int'((addr - DATA_BASE) / JOB_SPAN);
        c = int'(addr - job_dest(k)) / BEAT_BYTES;
        if (k < 0 || k >= next_job || c >= DATA_BEATS) fail($sformatf("write to %h", addr));
        if (m_axi_wdata !== job_beat[k][c]) fail($sformatf("job %0d beat %0d data", k, c));
        job_beats_written[k]++;
        w_beat++;
        if (m_axi_wlast) begin
          void'(aw_addr_queue.pop_front());
          w_beat = 0;
          b_pending++;
        end
      end
      if (output_retry_verdict_valid) begin
        int k;
        k = int'(output_retry_verdict.jid.slot) + NUM_SLOTS * int'(output_retry_verdict.jid.epoch);
        while (k < next_job && job_verdict[k]) k += NUM_SLOTS * 8;
        if (k >= next_job) fail("verdict for no waiting job");
        if (output_retry_verdict.verdict != VERDICT_OK) fail($sformatf("job %0d verdict", k));
        if (job_beats_written[k] != DATA_BEATS) begin
          fail($sformatf("job %0d passed with %0d beats written", k, job_beats_written[k]));
        end
        job_verdict[k] = 1'b1;
        verdicts++;
      end
    end
  end

  // ===========================================================================
  // Unload upsets
  // ===========================================================================

  int upsets = 0;
  int restarts = 0;
  int events = 0;
  int discards = 0;
  int drops = 0;
  int event_slot_expected[NUM_ENGINES];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (unload_ctrl_illegal_valid[e]) begin
          events++;
          if (int'(unload_ctrl_illegal_slot[e]) != event_slot_expected[e]) begin
            fail($sformatf(
                 "engine %0d event slot %0d, expected %0d",
                 e,
                 unload_ctrl_illegal_slot[e],
                 event_slot_expected[e]
                 ));
          end
        end
        if (engine_output_unload_discard[e]) discards++;
      end
      if (u_output.g_stage[0].u_stage.discard || u_output.g_stage[1].u_stage.discard) drops++;
    end
  end

  // A busy state with a sound checkpoint carries on, and with its column
  // count pushed out of range restarts from column 0 behind a discard. The
  // last beat being taken in the upset cycle ends the unload instead.
  task automatic upset_unload(input int e, input bit restart);
    int waited;
    logic [2:0] state;
    waited = 0;
    do begin
      @(negedge clk);
      state = 3'(e == 0 ? g_unload[0].u_unload.state_q : g_unload[1].u_unload.state_q);
      waited++;
      if (waited > 50000) fail("no busy unload state");
    end while (state == 3'b001 || (engine_output_unload_valid[e] && engine_output_unload_last[e]) ||
               ($urandom % 8 != 0));
    event_slot_expected[e] = int'(engine_output_unload_hdr[e].jid.slot);
    if (e == 0) begin
      for (int b = 0; b < 3; b++) g_unload[0].u_unload.state_q[b] = UNLOAD_ILLEGAL[upsets%3][b];
      if (restart) g_unload[0].u_unload.issue_col_q = 8'd200;
    end else begin
      for (int b = 0; b < 3; b++) g_unload[1].u_unload.state_q[b] = UNLOAD_ILLEGAL[upsets%3][b];
      if (restart) g_unload[1].u_unload.issue_col_q = 8'd200;
    end
    upsets++;
    if (restart) restarts++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    // a falling edge at time zero, so the asynchronous reset acts in every simulator
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int e = 0; e < NUM_ENGINES; e++) begin
      ctrl_unload_req_valid[e] = 1'b0;
      ctrl_unload_req[e] = '0;
      event_slot_expected[e] = 0;
      bank_job[e][0] = 0;
      bank_job[e][1] = 0;
    end
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bvalid  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        for (int n = 0; n < 40; n++) begin
          repeat (UPSET_GAP) @(negedge clk);
          upset_unload(n % NUM_ENGINES, (n / NUM_ENGINES) % 2 == 1);
        end
      end
      begin
        while (verdicts < JOBS) begin
          @(negedge clk);
          if (cycle > WATCHDOG_CYCLES - 10) fail($sformatf("%0d verdicts of %0d", verdicts, JOBS));
        end
      end
    join
    while (verdicts < JOBS) @(negedge clk);
    repeat (20) @(negedge clk);

    if (events != upsets) fail($sformatf("%0d FSM_ILLEGAL reports for %0d upsets", events, upsets));
    if (discards != restarts) fail($sformatf("%0d discards for %0d restarts", discards, restarts));
    if (drops == 0) fail("no discard found beats staged in the output");
    $display("%0d jobs, %0d unload upsets, %0d of them restarted behind a discard, %0d cycles",
             JOBS, upsets, restarts, cycle);
    $display("%0d discards dropped beats staged in the output", drops);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_lsh_topcfg.sv : configuration, abort and upset testbench
// =============================================================================

`timescale 1ns / 1ps

// Reset is asynchronous in the models and sampled by the window checks
/* verilator lint_off SYNCASYNCNET */
// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// The host random stream is passed by reference, which lint counts as unused
/* verilator lint_off UNUSEDSIGNAL */

module tb_lsh_topcfg;
  import lsh_tb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real CLOCK_PERIOD_NS = 2.353;
  localparam longint DEFAULT_WATCHDOG = 64'd4_000_000;

  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_RING_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_RING_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_RING_SIZE = 16'h0048;
  localparam logic [15:0] REG_RING_CONS = 16'h0050;
  localparam logic [15:0] REG_ERRLOG = 16'h0060;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_QUANTUM = 16'h001C;
  localparam logic [31:0] QUANTUM_RESET = 32'd64;
  localparam logic [31:0] QUANTUM_PROBE = 32'h55;

  // flags beyond those of the shared vectors
  localparam int FLAG_STATUS_ONLY = 7;
  localparam int FLAG_UPSET_OK = 8;
  localparam int FLAG_STOP_TIMEOUT = 9;
  localparam int FLAG_STALL_EXACT = 10;

  localparam int STATUS_ABORTED = 3;
  localparam int STATUS_TIMEOUT = 7;
  localparam int STATUS_CTRL_FAULT = 10;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================

  logic clk;
  logic rst_n;

  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [127:0] s_axis_desc_tdata;
  logic s_axis_desc_tvalid;
  logic s_axis_desc_tready;

  logic [63:0] m_axis_rcmd_tdata;
  logic [SENSE_TID_W-1:0] m_axis_rcmd_tid;
  logic m_axis_rcmd_tvalid;
  logic m_axis_rcmd_tready;

  logic [255:0] s_axis_sense_tdata;
  logic [SENSE_TID_W-1:0] s_axis_sense_tid;
  logic [2:0] s_axis_sense_tuser;
  logic s_axis_sense_tlast;
  logic s_axis_sense_tvalid;
  logic s_axis_sense_tready;

  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  logic irq;

  // sense port: NAND model, or the probe beat after reset
  logic [255:0] nand_sense_tdata;
  logic [SENSE_TID_W-1:0] nand_sense_tid;
  logic [2:0] nand_sense_tuser;
  logic nand_sense_tlast;
  logic nand_sense_tvalid;
  logic probe_active;
  logic probe_sense_tvalid;

  assign s_axis_sense_tdata  = probe_active ? '0 : nand_sense_tdata;
  assign s_axis_sense_tid    = probe_active ? '0 : nand_sense_tid;
  assign s_axis_sense_tuser  = probe_active ? '0 : nand_sense_tuser;
  assign s_axis_sense_tlast  = probe_active ? 1'b1 : nand_sense_tlast;
  assign s_axis_sense_tvalid = probe_active ? probe_sense_tvalid : nand_sense_tvalid;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // ===========================================================================
  // Design and models
  // ===========================================================================

  lsh_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axis_desc_tdata(s_axis_desc_tdata),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(s_axis_desc_tready),
      .m_axis_rcmd_tdata(m_axis_rcmd_tdata),
      .m_axis_rcmd_tid(m_axis_rcmd_tid),
      .m_axis_rcmd_tvalid(m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready(m_axis_rcmd_tready),
      .s_axis_sense_tdata(s_axis_sense_tdata),
      .s_axis_sense_tid(s_axis_sense_tid),
      .s_axis_sense_tuser(s_axis_sense_tuser),
      .s_axis_sense_tlast(s_axis_sense_tlast),
      .s_axis_sense_tvalid(s_axis_sense_tvalid),
      .s_axis_sense_tready(s_axis_sense_tready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .irq(irq)
  );

  lsh_desc_bfm u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_axis_desc_tdata),
      .tvalid(s_axis_desc_tvalid),
      .tready(s_axis_desc_tready)
  );

  lsh_nand_bfm u_nand (
      .clk(clk),
      .rst_n(rst_n),
      .rcmd_tdata(m_axis_rcmd_tdata),
      .rcmd_tid(m_axis_rcmd_tid),
      .rcmd_tvalid(m_axis_rcmd_tvalid),
      .rcmd_tready(m_axis_rcmd_tready),
      .sense_tdata(nand_sense_tdata),
      .sense_tid(nand_sense_tid),
      .sense_tuser(nand_sense_tuser),
      .sense_tlast(nand_sense_tlast),
      .sense_tvalid(nand_sense_tvalid),
      .sense_tready(s_axis_sense_tready)
  );

  lsh_dram_bfm u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================

  longint watchdog_limit;
  int completions;
  int required_seen;
  bit job_seen[MAX_JOBS];

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("state: %0d completions, %0d of %0d required seen, %0d descriptors queued",
               completions, required_seen, required_sent, desc_tail - desc_head);
      $display("NAND: %0d reads pending, %0d packets sent, packet active %0d job %0d beat %0d",
               u_nand.pending_count, u_nand.packets_sent, u_nand.current_active,
               u_nand.current.job, u_nand.current_beat);
      for (int j = 0; j < num_jobs; j++)
      if (job_sent[j] && !job_seen[j])
        $display(
            "job %0d waiting: %0d reads issued, %0d outstanding, model %0d",
            j,
            reads_seen[j],
            u_nand.job_outstanding[j],
            job_reads[j]
        );
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "test hung");
    end
  end

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Reset window checks
  // ===========================================================================

  int edges_since_release;
  int reset_offer_edges;
  bit enable_shadow;
  longint disable_cycle;

  always @(posedge clk) begin
    if (cycle >= 2 && (!rst_n || edges_since_release < 2)) begin
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
          s_axil_rvalid || s_axis_desc_tready || m_axis_rcmd_tvalid || s_axis_sense_tready ||
          m_axi_awvalid || m_axi_wvalid || m_axi_bready)
        fail(
            $sformatf(
            "a ready or valid output is high in reset (edge %0d after release)", edges_since_release
            ));
    end
    if (!rst_n) edges_since_release <= 0;
    else if (edges_since_release < 1000) edges_since_release <= edges_since_release + 1;

    // descriptors only while enabled, with two cycles for a clear to take effect
    if (rst_n && edges_since_release >= 2 && !enable_shadow && cycle - disable_cycle > 2 &&
        s_axis_desc_tready)
      fail("s_axis_desc_tready is high while CTRL.ENABLE is clear");

    // no transfer on any port in reset, whatever the other side offers
    if (cycle >= 2 && (!rst_n || edges_since_release < 2) &&
        ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) ||
         (s_axil_bvalid && s_axil_bready) || (s_axil_arvalid && s_axil_arready) ||
         (s_axil_rvalid && s_axil_rready) || (s_axis_desc_tvalid && s_axis_desc_tready) ||
         (m_axis_rcmd_tvalid && m_axis_rcmd_tready) ||
         (s_axis_sense_tvalid && s_axis_sense_tready) || (m_axi_awvalid && m_axi_awready) ||
         (m_axi_wvalid && m_axi_wready) || (m_axi_bvalid && m_axi_bready)))
      fail("a port took a transfer in reset");
    if (!rst_n && cycle >= 2 && s_axil_awvalid && s_axil_wvalid && s_axil_arvalid &&
        s_axis_sense_tvalid)
      reset_offer_edges <= reset_offer_edges + 1;
  end

  // ===========================================================================
  // AXI4-Lite host
  // ===========================================================================

  bit axil_busy;
  int unsigned host_random;
  longint ctrl_write_cycle;
  longint ctrl_response_cycle;

  task automatic axil_acquire();
    while (axil_busy) @(posedge clk);
    axil_busy = 1'b1;
  endtask

  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            output logic [1:0] response);
    bit address_done;
    bit data_done;
    axil_acquire();
    s_axil_awaddr  <= address;
    s_axil_awprot  <= 3'b000;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    response = 2'b11;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
        axil_busy = 1'b0;
        return;
      end
      if (s_axil_awvalid && s_axil_awready && !address_done) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready && !data_done) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    if (address == REG_CTRL) begin
      ctrl_write_cycle = cycle;
      if (enable_shadow && !data[0]) disable_cycle = cycle;
      enable_shadow <= data[0];
    end
    s_axil_bready <= !stall(host_random);
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_axil_bvalid && s_axil_bready) begin
        response = s_axil_bresp;
        if (address == REG_CTRL) ctrl_response_cycle = cycle;
        break;
      end
      s_axil_bready <= !stall(host_random);
    end
    s_axil_bready <= 1'b0;
    axil_busy = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    axil_acquire();
    s_axil_araddr  <= address;
    s_axil_arprot  <= 3'b000;
    s_axil_arvalid <= 1'b1;
    data = '0;
    response = 2'b11;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_axil_arvalid <= 1'b0;
        axil_busy = 1'b0;
        return;
      end
      if (s_axil_arvalid && s_axil_arready) break;
    end
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= !stall(host_random);
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        response = s_axil_rresp;
        break;
      end
      s_axil_rready <= !stall(host_random);
    end
    s_axil_rready <= 1'b0;
    axil_busy = 1'b0;
  endtask

  // register write as software does it, keeping the testbench view of the ring
  task automatic host_write(input logic [15:0] address, input logic [31:0] data,
                            input int expected_response);
    logic [1:0] response;
    axil_write(address, data, response);
    if (int'(response) != expected_response) begin
      fail(
          $sformatf(
          "write %04h = %08h answered %0d, expected %0d", address, data, response, expected_response
          ));
      return;
    end
    if (response != 2'b00) return;
    case (address)
      REG_RING_BASE_LO: begin
        ring_base[31:0] = {data[31:5], 5'd0};
        ring_reprogrammed();
      end
      REG_RING_BASE_HI: begin
        ring_base[39:32] = data[7:0];
        ring_reprogrammed();
      end
      REG_RING_SIZE: begin
        ring_size_log2 = int'(data[3:0]);
        ring_reprogrammed();
      end
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Completion ring consumer and scoreboard
  // ===========================================================================

  int ring_cons;
  bit verbose;
  bit ring_phase;
  bit consumer_paused;
  int ok_since_mark;

  int records_consumed;
  int records_base;
  int stopped_jobs;
  int upset_jobs;
  int upsets_done;
  int refused_writes;

  // sums of the records taken, per queue, against QCOUNT
  int record_done[32];
  int record_fail[32];
  int record_iters[32];
  int record_retries[32];
  int record_stalls[32];

  // events read from ERRLOG by log_check, per code and unit
  int event_tally[16][16];

  // the block may hold at most ring size - 1 records that software has not taken
  always @(posedge clk) begin
    if (rst_n && ring_size_log2 > 0 &&
        u_dram.record_count - records_base - records_consumed > (1 << ring_size_log2) - 1)
      fail($sformatf(
           "%0d records written past RING_CONS in a ring of %0d entries",
           u_dram.record_count - records_base - records_consumed,
           1 << ring_size_log2
           ));
  end

  function automatic void ring_reprogrammed();
    ring_cons = 0;
    ring_phase = 1'b1;
    records_consumed = 0;
    records_base = u_dram.record_count;
    if (ring_size_log2 > 0) u_dram.clear(ring_base, 32 << ring_size_log2);
  endfunction

  function automatic logic [31:0] crc32c_of_result(longint unsigned base);
    logic [ 31:0] crc;
    logic [255:0] line;
    logic [  7:0] value;
    crc = 32'hFFFF_FFFF;
    for (int n = 0; n < CRC_BYTES; n++) begin
      if (n % 32 == 0) line = u_dram.peek(base + longint'(n));
      value = line[8*(n%32)+:8];
      crc ^= {24'd0, value};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void check_result_data(int job);
    longint unsigned dest;
    logic [255:0] line;
    logic [31:0] stored_crc;
    int mismatches;
    dest = desc_dest(job);
    mismatches = 0;
    for (int c = 0; c < INFO_COLUMNS; c++) begin
      line = u_dram.peek(dest + 32 * longint'(c));
      if (line != expected_data[job*INFO_COLUMNS+c]) begin
        if (mismatches < 4)
          fail($sformatf(
               "job %0d column %0d differs from the model: %h, expected %h",
               job,
               c,
               line,
               expected_data[job*INFO_COLUMNS+c]
               ));
        mismatches++;
      end
      if (line != original_data[job*INFO_COLUMNS+c]) begin
        fail($sformatf("job %0d reported OK but column %0d is not the written codeword", job, c));
        break;
      end
    end
    line = u_dram.peek(dest + 32 * 64'(INFO_COLUMNS - 1));
    stored_crc = line[255:224];
    if (crc32c_of_result(dest) != stored_crc)
      fail($sformatf("job %0d reported OK with a CRC-32C mismatch in DRAM", job));
  endfunction

  function automatic void check_record(logic [255:0] record);
    int job;
    int status;
    job = int'(record[15:0]);
    status = int'(record[27:24]);
    if (verbose)
      $display(
          "%0d: record at %0d: job %0d status %0d iters %0d stage %0d decodes %0d stalls %0d",
          cycle,
          ring_cons,
          job,
          status,
          record[37:32],
          record[43:40],
          record[48:44],
          record[53:49]
      );
    if (record[23:21] != 0 || record[30:28] != 0 || record[39:38] != 0 || record[255:54] != 0)
      fail($sformatf("record with reserved bits set: %h", record));
    if (record[53:49] > record[48:44])
      fail($sformatf("record with %0d stalls in %0d decodes: %h", record[53:49], record[48:44], record));
    if (job >= num_jobs || !job_sent[job]) begin
      fail($sformatf("record for tag %0d, which was never accepted", job));
      return;
    end
    if (job_seen[job]) begin
      fail($sformatf("second record for job %0d", job));
      return;
    end
    job_seen[job] = 1'b1;
    queue_outstanding[desc_queue_of(job)]--;
    completions++;
    record_done[desc_queue_of(job)]++;
    if (status != 0) record_fail[desc_queue_of(job)]++;
    record_iters[desc_queue_of(job)] += int'(record[37:32]);
    if (record[48:44] != 0) record_retries[desc_queue_of(job)] += int'(record[48:44]) - 1;
    record_stalls[desc_queue_of(job)] += int'(record[53:49]);
    if (!job_flags[job][FLAG_OPTIONAL]) required_seen++;
    if (int'(record[20:16]) != desc_queue_of(job))
      fail($sformatf(
           "job %0d record queue %0d, expected %0d", job, record[20:16], desc_queue_of(job)));
    if (!job_flags[job][FLAG_EXPECTED]) return;

    // stopped by an abort before its data write, or finished on its own
    if (job_flags[job][FLAG_MAY_STOP] && status != job_status[job]) begin
      if (status != STATUS_ABORTED && !(status == STATUS_TIMEOUT && job_flags[job][FLAG_STOP_TIMEOUT]))
        fail($sformatf("job %0d ended %0d, expected %0d or a stop", job, status, job_status[job]));
      if (data_written[job]) fail($sformatf("job %0d aborted after writing data", job));
      stopped_jobs++;
      return;
    end

    // ended by an abort at an unknown point of its walk
    if (job_flags[job][FLAG_STATUS_ONLY]) begin
      if (status != job_status[job])
        fail($sformatf("job %0d ended %0d, expected %0d", job, status, job_status[job]));
      if (data_written[job]) fail($sformatf("job %0d ended %0d but wrote data", job, status));
      return;
    end

    // the job in hand at an upset may restart its stage or end CTRL_FAULT
    if (job_flags[job][FLAG_UPSET_OK] && (status != job_status[job] ||
        int'(record[37:32]) != job_iters[job] || int'(record[43:40]) != job_stage[job] ||
        int'(record[48:44]) != job_decodes[job] || int'(record[53:49]) != job_stalls[job] ||
        reads_seen[job] != job_reads[job])) begin
      upset_jobs++;
      $display("%0d: job %0d changed by an upset: status %0d iters %0d decodes %0d reads %0d",
               cycle, job, status, record[37:32], record[48:44], reads_seen[job]);
      if (upset_jobs > upsets_done)
        fail($sformatf(
             "job %0d is the %0d-th job changed by %0d upsets", job, upset_jobs, upsets_done));
      if (status == STATUS_CTRL_FAULT) begin
        if (data_written[job]) fail($sformatf("job %0d ended CTRL_FAULT but wrote data", job));
        return;
      end
      // a decode repeated after an engine fault is not counted
      if (job_flags[job][FLAG_STALL_EXACT] && (int'(record[37:32]) != job_iters[job] ||
          int'(record[43:40]) != job_stage[job] || int'(record[48:44]) != job_decodes[job] ||
          int'(record[53:49]) != job_stalls[job]))
        fail($sformatf(
             "job %0d after an upset: iters %0d stage %0d decodes %0d stalls %0d, model %0d %0d %0d %0d",
             job,
             record[37:32],
             record[43:40],
             record[48:44],
             record[53:49],
             job_iters[job],
             job_stage[job],
             job_decodes[job],
             job_stalls[job]
             ));
      if (status != job_status[job])
        fail($sformatf(
             "job %0d ended %0d after an upset, expected %0d or CTRL_FAULT",
             job,
             status,
             job_status[job]
             ));
      if (reads_seen[job] < job_reads[job])
        fail($sformatf(
             "job %0d issued %0d reads, fewer than the model's %0d",
             job,
             reads_seen[job],
             job_reads[job]
             ));
      if (status == 0) check_result_data(job);
      return;
    end

    if (status != job_status[job] || int'(record[37:32]) != job_iters[job] ||
        int'(record[43:40]) != job_stage[job] || int'(record[48:44]) != job_decodes[job] ||
        int'(record[53:49]) != job_stalls[job])
      fail($sformatf(
           "job %0d record status %0d iters %0d stage %0d decodes %0d stalls %0d, model %0d %0d %0d %0d %0d",
           job,
           status,
           record[37:32],
           record[43:40],
           record[48:44],
           record[53:49],
           job_status[job],
           job_iters[job],
           job_stage[job],
           job_decodes[job],
           job_stalls[job]
           ));
    if (status != STATUS_ABORTED && status != 7 && reads_seen[job] != job_reads[job])
      fail($sformatf(
           "job %0d issued %0d reads, the model walk has %0d", job, reads_seen[job], job_reads[job]
           ));
    if (status == 0) begin
      ok_since_mark++;
      check_result_data(job);
    end
    if (status != 0 && status != 11 && data_written[job])
      fail($sformatf("job %0d ended with status %0d but wrote data", job, status));
  endfunction

  initial begin
    logic [255:0] record;
    logic [1:0] response;
    int taken;
    consumer_paused = 1'b0;
    ring_size_log2  = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || consumer_paused || ring_size_log2 == 0) continue;
      taken = 0;
      forever begin
        record = u_dram.peek(ring_base + 32 * longint'(ring_cons));
        if (record[31] != ring_phase) break;
        check_record(record);
        ring_cons++;
        taken++;
        if (ring_cons == (1 << ring_size_log2)) begin
          ring_cons  = 0;
          ring_phase = !ring_phase;
        end
      end
      if (taken > 0) begin
        records_consumed += taken;
        if (verbose) $display("%0d: RING_CONS = %0d", cycle, ring_cons);
        axil_write(REG_RING_CONS, 32'(ring_cons), response);
        if (response != 2'b00 && rst_n) fail($sformatf("RING_CONS write answered %0d", response));
      end
    end
  end

  // ===========================================================================
  // Reset with the first-cycle accesses
  // ===========================================================================

  task automatic apply_reset(int cycles, bit probe, int first_job);
    @(negedge clk);
    rst_n = 1'b0;
    enable_shadow <= 1'b0;

    // Host tasks in flight let go at the first edge in reset. The host and
    // sense ports are offered a transfer at every later edge in reset.
    @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    axil_busy = 1'b1;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_arvalid = 1'b1;
    probe_active = 1'b1;
    probe_sense_tvalid = 1'b1;
    repeat (cycles - 1) @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    probe_active = 1'b0;
    probe_sense_tvalid = 1'b0;
    axil_busy = 1'b0;
    rst_n = 1'b1;
    for (int j = 0; j < num_jobs; j++) data_bursts_open[j] = 0;
    for (int q = 0; q < 32; q++) queue_outstanding[q] = 0;
    u_nand.build_map();
    u_nand.clear_slots();
    ring_size_log2 = 0;

    // a descriptor offered from the first cycle, held until ENABLE
    if (first_job >= 0) begin
      u_desc.first_accept_armed = 1'b1;
      desc_queue[desc_tail%MAX_JOBS] = first_job;
      desc_tail++;
    end
    @(posedge clk);
    @(posedge clk);
    if (!probe) return;

    // write and read of one register, and a sense beat, in the first cycle
    axil_busy = 1'b1;
    s_axil_awaddr <= REG_QUANTUM;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata <= QUANTUM_PROBE;
    s_axil_wstrb <= 4'hF;
    s_axil_wvalid <= 1'b1;
    s_axil_araddr <= REG_QUANTUM;
    s_axil_arvalid <= 1'b1;
    probe_active <= 1'b1;
    probe_sense_tvalid <= 1'b1;
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready))
      fail("s_axil write not accepted in the first cycle after reset");
    if (!s_axil_arready) fail("s_axil read not accepted in the first cycle after reset");
    if (!s_axis_sense_tready) fail("s_axis_sense beat not accepted in the first cycle after reset");
    probe_sense_tvalid <= 1'b0;
    probe_active <= 1'b0;
    while (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid) begin
      if (s_axil_awvalid && s_axil_awready) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) s_axil_wvalid <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 1'b0;
      @(posedge clk);
    end
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
        if (s_axil_bresp != 2'b00) fail("first write after reset not answered OKAY");
      end
      begin
        do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
        if (s_axil_rdata != QUANTUM_RESET || s_axil_rresp != 2'b00)
          fail($sformatf(
               "first read of QUANTUM gave %h (%0d), expected the reset value",
               s_axil_rdata,
               s_axil_rresp
               ));
      end
    join
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    axil_busy = 1'b0;
  endtask

  // ===========================================================================
  // Disable sequence
  // ===========================================================================

  // Polls STATUS after ENABLE is cleared. Until DISABLED reads 1 a code-table
  // write must be refused, and once it reads 1 every slot must be free and
  // every record in DRAM. A write that lands just as DISABLED sets is OKAY,
  // so an OKAY answer is checked against a second STATUS read.
  task automatic disable_watch(logic [15:0] address, logic [31:0] value, int polls);
    logic [31:0] status;
    logic [1:0] response;
    bit disabled;
    disabled = 1'b0;
    for (int n = 0; n < polls && !disabled; n++) begin
      axil_read(REG_STATUS, status, response);
      if (status[0]) begin
        disabled = 1'b1;
        break;
      end
      axil_write(address, value, response);
      if (response == 2'b00) begin
        axil_read(REG_STATUS, status, response);
        if (!status[0]) fail($sformatf("code-table write taken while STATUS = %08h", status));
        disabled = status[0];
        break;
      end
      if (response != 2'b10)
        fail($sformatf("code-table write before DISABLED answered %0d, expected SLVERR", response));
      refused_writes++;
      repeat (32) @(posedge clk);
    end
    if (!disabled) fail("STATUS.DISABLED never set after ENABLE was cleared");
    if (status[13:8] != 0)
      fail($sformatf("STATUS.DISABLED set with %0d slots in use", status[13:8]));
    if (required_seen != required_sent)
      fail($sformatf(
           "STATUS.DISABLED set with %0d of %0d records seen", required_seen, required_sent));
    axil_write(address, value, response);
    if (response != 2'b00)
      fail($sformatf("code-table write while DISABLED answered %0d, expected OKAY", response));
    $display("%0d: DISABLED after %0d refused code-table writes", cycle, refused_writes);
  endtask

  // ===========================================================================
  // Job states of one queue, as seen at the ports and the probe
  // ===========================================================================

  task automatic snapshot(int queue);
    int queued;
    int sensing;
    int decoding;
    int decoded;
    int ended;
    queued = 0;
    sensing = 0;
    decoding = 0;
    decoded = 0;
    ended = 0;
    for (int j = 0; j < num_jobs; j++) begin
      if (!job_sent[j] || desc_queue_of(j) != queue || job_codeword[j] < 0) continue;
      if (record_landed[j]) ended++;
      else if (admit_cycle[j] < 0) queued++;
      else if (u_nand.job_outstanding[j] > 0) sensing++;
      else if (result_cycle[j] < 0) decoding++;
      else decoded++;
    end
    $display(
        "%0d: queue %0d: %0d queued, %0d sensing, %0d ready or decoding, %0d decoded, %0d ended",
        cycle, queue, queued, sensing, decoding, decoded, ended);
  endtask

  // ===========================================================================
  // Event log
  // ===========================================================================

  // Reads the log empty. Every entry must have a code in allowed (one bit per
  // code), and the code and unit packed in required ({code, unit}, 0 for
  // none) must appear at least once.
  task automatic log_check(int required, logic [31:0] allowed);
    logic [31:0] entry;
    logic [1:0] response;
    bit found;
    found = required == 0;
    for (int n = 0; n < 20; n++) begin
      axil_read(REG_ERRLOG, entry, response);
      if (!entry[31]) break;
      if (verbose)
        $display(
            "%0d: event code %0d unit %0d slot %0d", cycle, entry[3:0], entry[19:16], entry[12:8]
        );
      event_tally[entry[3:0]][entry[19:16]]++;
      if (!allowed[{1'b0, entry[3:0]}])
        fail($sformatf(
             "event code %0d unit %0d slot %0d not expected here",
             entry[3:0],
             entry[19:16],
             entry[12:8]
             ));
      if ({24'd0, entry[3:0], entry[19:16]} == 32'(required)) found = 1'b1;
    end
    if (entry[31]) fail("event log still holds entries after 20 reads");
    if (!found)
      fail($sformatf("event code %0d of unit %0d not logged", required >> 4, required & 15));
  endtask

  // ===========================================================================
  // Queue counters against the records
  // ===========================================================================

  // QCOUNT of every queue in mask must equal the sums of the records taken,
  // so it is read only once every record has landed.
  task automatic count_records(logic [31:0] mask);
    logic [31:0] value;
    logic [1:0] response;
    int expected[4];
    for (int q = 0; q < 32; q++) begin
      if (!mask[q]) continue;
      expected = '{record_done[q], record_fail[q], record_iters[q], record_retries[q]};
      for (int w = 0; w < 4; w++) begin
        axil_read(16'h0200 + 16'(16 * q + 4 * w), value, response);
        if (response != 2'b00 || value != 32'(expected[w]))
          fail($sformatf(
               "queue %0d counter %0d reads %0d (%0d), its records add up to %0d",
               q,
               w,
               value,
               response,
               expected[w]
               ));
      end
    end
  endtask

  // QSTALL of every queue in mask against the stalls fields of its records
  task automatic count_stalls(logic [31:0] mask);
    logic [31:0] value;
    logic [1:0] response;
    for (int q = 0; q < 32; q++) begin
      if (!mask[q]) continue;
      axil_read(16'h0400 + 16'(4 * q), value, response);
      if (response != 2'b00 || value != 32'(record_stalls[q]))
        fail($sformatf(
             "queue %0d QSTALL reads %0d (%0d), its records add up to %0d stalls",
             q,
             value,
             response,
             record_stalls[q]
             ));
    end
  endtask

  // ===========================================================================
  // Quiet engines
  // ===========================================================================

  // Waits until every job in flight other than target is queued or waits for
  // a read, so target's is the next codeword load. The other jobs must be
  // held, or this never ends. A hold does not stop a packet that has begun,
  // so its job counts as busy until the packet ends.
  task automatic wait_quiet(int target);
    bit busy;
    do begin
      @(posedge clk);
      busy = u_nand.current_active && !u_nand.current_stale && u_nand.current.job != target;
      for (int j = 0; j < num_jobs; j++) begin
        if (j == target || !job_sent[j] || job_seen[j] || job_codeword[j] < 0) continue;
        if (admit_cycle[j] >= 0 && u_nand.job_outstanding[j] == 0) busy = 1'b1;
      end
    end while (busy);
  endtask

  // ===========================================================================
  // Control upsets
  // ===========================================================================

  // Each upset is a one-cycle deposit at a falling edge, so the design's own
  // next-state logic runs from the bad value at the following rising edge.
  task automatic upset(string name, logic [31:0] value);
    int slot;
    int waited;
    waited = 0;
    case (name)
      // admission FSM: no job in hand
      "sched_admit": begin
        @(negedge clk);
        u_dut.u_sched.admit_state_q = 3'(value);
      end

      // stage FSM of the slot of job value, while it senses
      "retry_slot": begin
        while (!(u_nand.job_slot[value] >= 0 && u_nand.job_outstanding[value] > 0)) @(posedge clk);
        slot = u_nand.job_slot[value];
        @(negedge clk);
        u_dut.u_retry.slot_q[slot].phase = 7'b0011000;
      end

      // read command issue, while it emits a stage
      "retry_issue": begin
        do begin
          @(negedge clk);
          waited++;
        end while (u_dut.u_retry.u_issue.issue_state_q != 4'b1000 && waited < 100000);
        u_dut.u_retry.u_issue.issue_state_q = 4'(value);
      end

      // packet FSM, inside a packet
      "assembler": begin
        do begin
          @(negedge clk);
          waited++;
        end while (u_dut.u_assembler.state_q != 2'b10 && waited < 100000);
        u_dut.u_assembler.state_q = 2'(value);
      end

      // decode and load FSMs of engine 0, while busy
      "engine_dec": begin
        do begin
          @(negedge clk);
          waited++;
        end while (u_dut.g_engine[0].u_engine.u_ctrl.dec_state_q != lsh_dec_pkg::DEC_RUN &&
                   waited < 100000);
        u_dut.g_engine[0].u_engine.u_ctrl.dec_state_q = lsh_dec_pkg::dec_state_e'(value[3:0]);
      end
      "engine_load": begin
        do begin
          @(negedge clk);
          waited++;
        end while (u_dut.g_engine[0].u_engine.u_llrmap.state_q != lsh_dec_pkg::LOAD_READ &&
                   waited < 100000);
        u_dut.g_engine[0].u_engine.u_llrmap.state_q = lsh_dec_pkg::load_state_e'(value[3:0]);
      end

      // one copy of the Q FIFO write pointer of engine 0, while it decodes
      "engine_qfifo": begin
        do begin
          @(negedge clk);
          waited++;
        end while (u_dut.g_engine[0].u_engine.u_ctrl.dec_state_q != lsh_dec_pkg::DEC_RUN &&
                   waited < 100000);
        u_dut.g_engine[0].u_engine.u_datapath.u_update.u_qfifo_ptrs.wr_ptr_copy_a_q ^=
            7'(value);
      end

      // one copy of each pointer of queue 5 in the intake
      "intake_wr_ptr": begin
        @(negedge clk);
        u_dut.u_intake.g_queue[5].u_ptrs.wr_ptr_copy_a_q ^= 5'(value);
      end
      "intake_rd_ptr": begin
        @(negedge clk);
        u_dut.u_intake.g_queue[5].u_ptrs.rd_ptr_copy_b_q ^= 5'(value);
      end

      default: $fatal(1, "unknown upset %s", name);
    endcase
    if (waited >= 100000) fail($sformatf("upset %s: its state never came", name));
    upsets_done++;
    $display("%0d: upset %s = %h", cycle, name, value);
  endtask

  // ===========================================================================
  // Timed events in a decode
  // ===========================================================================

  // engine that last took each job, from the dispatches
  int job_engine[MAX_JOBS];

  initial for (int j = 0; j < MAX_JOBS; j++) job_engine[j] = -1;

  always @(posedge clk) begin
    int job;
    for (int e = 0; e < lsh_pkg::NUM_ENGINES; e++) begin
      if (u_dut.sched_engine_dispatch_valid[e] && u_dut.engine_sched_dispatch_ready[e]) begin
        job = int'((longint'(u_dut.sched_engine_dispatch[e].dest_addr) - longint'(DATA_BASE)) /
                   longint'(JOB_STRIDE));
        if (job >= 0 && job < num_jobs) job_engine[job] = e;
      end
    end
  end

  function automatic bit decoding(int engine);
    if (engine == 0)
      return u_dut.g_engine[0].u_engine.u_ctrl.dec_state_q == lsh_dec_pkg::DEC_RUN;
    return u_dut.g_engine[1].u_engine.u_ctrl.dec_state_q == lsh_dec_pkg::DEC_RUN;
  endfunction

  // One-cycle deposit into the decode FSM of the engine that holds job,
  // made only while that engine decodes
  task automatic upset_decode(int job, logic [3:0] value);
    int engine;
    @(negedge clk);
    engine = job_engine[job];
    if (engine < 0 || !decoding(engine)) begin
      $display("%0d: decode upset for job %0d missed, engine %0d not decoding", cycle, job, engine);
      return;
    end
    if (engine == 0)
      u_dut.g_engine[0].u_engine.u_ctrl.dec_state_q = lsh_dec_pkg::dec_state_e'(value);
    else u_dut.g_engine[1].u_engine.u_ctrl.dec_state_q = lsh_dec_pkg::dec_state_e'(value);
    upsets_done++;
    $display("%0d: decode upset for job %0d on engine %0d, %0d cycles after admission", cycle, job,
             engine, cycle - admit_cycle[job]);
  endtask

  // ===========================================================================
  // Program
  // ===========================================================================

  string vectors;
  int seed;
  longint throughput_cycles;
  longint measured_cycles;

  function automatic bit all_done();
    return required_seen == required_sent && desc_head == desc_tail && !s_axis_desc_tvalid;
  endfunction

  task automatic run_program(string path);
    int file;
    string line;
    string command;
    int count;
    int a;
    int b;
    int events;
    logic [31:0] word;
    logic [31:0] mask;
    logic [31:0] data;
    logic [1:0] response;
    int line_number;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    line_number = 0;
    while (!$feof(
        file
    )) begin
      count = $fgets(line, file);
      line_number++;
      if (count == 0) continue;
      count = $sscanf(line, "%s", command);
      if (count != 1 || command == "#") continue;

      case (command)
        "W": begin
          count = $sscanf(line, "W %h %h %d", a, word, b);
          host_write(16'(a), word, b);
        end
        "R": begin
          count = $sscanf(line, "R %h %h %h", a, word, mask);
          axil_read(16'(a), data, response);
          if (response != 2'b00 || (data & mask) != word)
            fail($sformatf(
                 "read %04h = %08h (%0d), expected %08h under mask %08h",
                 a,
                 data,
                 response,
                 word,
                 mask
                 ));
        end
        "POLL": begin
          count = $sscanf(line, "POLL %h %h %h %d", a, word, mask, b);
          repeat (b) begin
            axil_read(16'(a), data, response);
            if ((data & mask) == word) break;
            repeat (16) @(posedge clk);
          end
          if ((data & mask) != word)
            fail($sformatf(
                 "poll %04h stayed %08h, expected %08h under mask %08h", a, data, word, mask));
        end
        "D": begin
          count = $sscanf(line, "D %d %d", a, b);
          for (int j = a; j < a + b; j++) begin
            desc_queue[desc_tail%MAX_JOBS] = j;
            desc_tail++;
          end
        end
        "WAIT_SENT": begin
          while (!(desc_head == desc_tail && !s_axis_desc_tvalid)) @(posedge clk);
        end
        "WAIT_DONE": begin
          count = $sscanf(line, "WAIT_DONE %d", a);
          while (completions < a) @(posedge clk);
        end
        "WAIT_IDLE": begin
          while (!all_done()) @(posedge clk);
        end
        "WAIT_READS": begin
          count = $sscanf(line, "WAIT_READS %d %d", a, b);
          while (reads_seen[a] < b) @(posedge clk);
        end
        "CYCLES": begin
          count = $sscanf(line, "CYCLES %d", a);
          repeat (a) @(posedge clk);
        end
        "HOLD": begin
          count = $sscanf(line, "HOLD %d", a);
          job_hold[a] = 1'b1;
        end
        "RELEASE": begin
          count = $sscanf(line, "RELEASE %d", a);
          job_hold[a] = 1'b0;
        end
        "CONS": begin
          count = $sscanf(line, "CONS %d", a);
          consumer_paused = a == 0;
        end
        "BP": begin
          count = $sscanf(line, "BP %d", a);
          backpressure = a;
        end
        "NAND": begin
          count = $sscanf(line, "NAND %d %d", a, b);
          nand_latency_min = a;
          nand_latency_max = b;
        end
        "STALE": begin
          count = $sscanf(line, "STALE %h", a);
          stale_tid = SENSE_TID_W'(a);
          stale_request = 1'b1;
          while (stale_request) @(posedge clk);
        end
        "RESET": begin
          b = -1;
          count = $sscanf(line, "RESET %d %d", a, b);
          apply_reset(a, 1'b1, b);
        end
        "IRQ": begin
          count = $sscanf(line, "IRQ %d", a);
          @(posedge clk);
          if (irq !== 1'(a)) fail($sformatf("irq is %b, expected %0d", irq, a));
        end
        "DESC_ARM": begin
          u_desc.first_accept_armed = 1'b1;
        end
        "DESC_FIRST": begin
          while (u_desc.first_accept_armed) @(posedge clk);
          if (u_desc.first_accept_cycle <= ctrl_write_cycle ||
              u_desc.first_accept_cycle > ctrl_response_cycle + 1)
            fail($sformatf(
                 "first descriptor taken at cycle %0d, ENABLE written at %0d and answered at %0d",
                 u_desc.first_accept_cycle,
                 ctrl_write_cycle,
                 ctrl_response_cycle
                 ));
        end
        "TP_START": begin
          ok_since_mark = 0;
          u_desc.first_accept_armed = 1'b1;
        end
        "TP_STOP": begin
          real megabytes;
          count = $sscanf(line, "TP_STOP %d", a);
          throughput_cycles = last_record_cycle - u_desc.first_accept_cycle;
          megabytes = 4096.0 * ok_since_mark / (real'(throughput_cycles) * CLOCK_PERIOD_NS * 1.0e-9)
              / 1.0e6;
          $display("THROUGHPUT_MBPS %0.1f", megabytes);
          $display("throughput: %0d jobs OK in %0d cycles", ok_since_mark, throughput_cycles);
          if (megabytes < real'(a))
            fail($sformatf("throughput %0.1f MB/s below %0d MB/s", megabytes, a));
        end
        "DRAIN": begin
          repeat (32) begin
            axil_read(REG_ERRLOG, data, response);
            if (!data[31]) break;
          end
          if (data[31]) fail("event log still holds entries after 32 reads");
        end
        "WAIT_BEATS": begin
          count = $sscanf(line, "WAIT_BEATS %d %d", a, b);
          while (!(u_nand.current_active && !u_nand.current_stale && u_nand.current.job == a &&
                   u_nand.current_beat >= b))
          @(posedge clk);
        end
        "WAIT_UNLOAD": begin
          count = $sscanf(line, "WAIT_UNLOAD %d", a);
          if (!probe_present) $fatal(1, "WAIT_UNLOAD needs the probe in the file list");
          while (unload_cycle[a] < 0) @(posedge clk);
        end
        "MEASURE": begin
          count = $sscanf(line, "MEASURE %d", a);
          if (admit_cycle[a] < 0 || result_cycle[a] < 0)
            $fatal(1, "MEASURE: no admission or result seen for job %0d", a);
          measured_cycles = result_cycle[a] - admit_cycle[a];
          $display("job %0d: result %0d cycles after admission", a, measured_cycles);
        end
        "WATCHDOG_REL": begin
          count = $sscanf(line, "WATCHDOG_REL %d", a);
          host_write(16'h0018, 32'(measured_cycles + longint'(a)), 0);
        end
        "AT_RESULT": begin
          count = $sscanf(line, "AT_RESULT %d %d", a, b);
          while (admit_cycle[a] < 0) @(posedge clk);
          while (cycle < admit_cycle[a] + measured_cycles + longint'(b)) @(posedge clk);
        end
        "UPSET_DECODE": begin
          count = $sscanf(line, "UPSET_DECODE %d %h", a, word);
          upset_decode(a, word[3:0]);
        end
        "READS_EQ": begin
          count = $sscanf(line, "READS_EQ %d %d", a, b);
          if (reads_seen[a] != b)
            fail($sformatf("job %0d issued %0d reads, expected %0d by now", a, reads_seen[a], b));
        end
        "RESTART": begin
          count = $sscanf(line, "RESTART %d", a);
          u_nand.job_restart[a] = 1'b1;
        end
        "LIMIT": begin
          count = $sscanf(line, "LIMIT %d", a);
          queue_limit = a;
        end
        "HOLDS": begin
          count = $sscanf(line, "HOLDS %d %d", a, b);
          for (int j = a; j < a + b; j++) job_hold[j] = 1'b1;
        end
        "RELEASES": begin
          count = $sscanf(line, "RELEASES %d %d", a, b);
          for (int j = a; j < a + b; j++) job_hold[j] = 1'b0;
        end
        "WAIT_ADMIT": begin
          count = $sscanf(line, "WAIT_ADMIT %d %d", a, b);
          for (int j = a; j < a + b; j++) while (admit_cycle[j] < 0) @(posedge clk);
        end
        "WAIT_RETURNED": begin
          count = $sscanf(line, "WAIT_RETURNED %d %d", a, b);
          while (!(reads_seen[a] >= b && u_nand.job_outstanding[a] == 0)) @(posedge clk);
        end
        "RNZ": begin
          count = $sscanf(line, "RNZ %h %h", a, mask);
          axil_read(16'(a), data, response);
          if (response != 2'b00 || (data & mask) == 0)
            fail($sformatf(
                 "read %04h = %08h (%0d), expected a nonzero field under %08h",
                 a,
                 data,
                 response,
                 mask
                 ));
        end
        "DISABLE_WATCH": begin
          count = $sscanf(line, "DISABLE_WATCH %h %h %d", a, word, b);
          disable_watch(16'(a), word, b);
        end
        "LOG_CHECK": begin
          count = $sscanf(line, "LOG_CHECK %h %h", a, mask);
          log_check(a, mask);
        end
        "SNAPSHOT": begin
          count = $sscanf(line, "SNAPSHOT %d", a);
          snapshot(a);
        end
        "UPSET": begin
          count = $sscanf(line, "UPSET %s %h", command, word);
          upset(command, word);
        end
        "PARITY": begin
          if (!inject_present) $fatal(1, "PARITY needs the inject module in the file list");
          inject_request = 1;
          while (inject_request != 0) @(posedge clk);
        end
        "WAIT_QUIET": begin
          count = $sscanf(line, "WAIT_QUIET %d", a);
          wait_quiet(a);
        end
        "WAIT_RECORD": begin
          count = $sscanf(line, "WAIT_RECORD %d", a);
          while (!job_seen[a]) @(posedge clk);
        end
        "COUNT_RECORDS": begin
          count = $sscanf(line, "COUNT_RECORDS %h", word);
          count_records(word);
        end
        "COUNT_STALLS": begin
          count = $sscanf(line, "COUNT_STALLS %h", word);
          count_stalls(word);
        end
        "EVENTS_MIN": begin
          count = $sscanf(line, "EVENTS_MIN %d %d %d", a, b, events);
          if (event_tally[a][b] < events)
            fail($sformatf(
                 "event code %0d of unit %0d read %0d times, expected %0d or more",
                 a,
                 b,
                 event_tally[a][b],
                 events
                 ));
        end
        // both engines together, whose units follow each other
        "ENGINE_EVENTS_MIN": begin
          count = $sscanf(line, "ENGINE_EVENTS_MIN %d %d %d", a, b, events);
          if (event_tally[a][b] + event_tally[a][b + 1] < events)
            fail($sformatf(
                 "event code %0d of the engines read %0d times, expected %0d or more",
                 a,
                 event_tally[a][b] + event_tally[a][b + 1],
                 events
                 ));
        end
        "END":   break;
        default: $fatal(1, "%s line %0d: unknown command %s", path, line_number, command);
      endcase
      if (errors > 20) $fatal(1, "too many errors");
    end
    $fclose(file);
  endtask

  initial begin
    // a falling edge before the first clock edge, so asynchronous resets act at once
    rst_n = 1'b1;
    #(CLOCK_PERIOD_NS / 8.0) rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    probe_active = 1'b0;
    probe_sense_tvalid = 1'b0;
    axil_busy = 1'b0;
    enable_shadow = 1'b0;
    disable_cycle = 0;
    edges_since_release = 0;
    reset_offer_edges = 0;
    errors = 0;
    stopped_jobs = 0;
    upset_jobs = 0;
    upsets_done = 0;
    refused_writes = 0;
    completions = 0;
    required_sent = 0;
    required_seen = 0;
    backpressure = 0;
    nand_latency_min = 50;
    nand_latency_max = 400;
    stale_request = 1'b0;
    inject_request = 0;
    for (int q = 0; q < 32; q++) begin
      record_done[q] = 0;
      record_fail[q] = 0;
      record_iters[q] = 0;
      record_retries[q] = 0;
      record_stalls[q] = 0;
    end
    for (int c = 0; c < 16; c++) for (int u = 0; u < 16; u++) event_tally[c][u] = 0;
    last_record_cycle = 0;
    watchdog_limit = DEFAULT_WATCHDOG;

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    verbose = $test$plusargs("verbose");
    host_random = 32'h5eed_0000 ^ seed | 1;
    load_vectors(vectors);
    for (int j = 0; j < MAX_JOBS; j++) job_seen[j] = 1'b0;
    u_nand.build_map();
    u_nand.clear_slots();

    // From a random start the synchronized reset can already be low, so flops see no reset
    // edge and keep their start values until the first clock edge. Assertions stay off
    // until two edges in reset have passed.
    $assertoff;
    fork
      begin
        repeat (2) @(posedge clk);
        $asserton;
      end
    join_none
    apply_reset(4, 1'b1, -1);
    run_program({vectors, "/program.txt"});

    repeat (200) @(posedge clk);
    if (errors == 0) begin
      $display("completions %0d, cycles %0d, aborted by choice %0d, changed by upsets %0d",
               completions, cycle, stopped_jobs, upset_jobs);
      $display("TEST PASSED");
      $finish;
    end else begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
  end

endmodule

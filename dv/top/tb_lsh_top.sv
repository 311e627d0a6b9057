// =============================================================================
// tb_lsh_top.sv : top-level testbench
// =============================================================================

`timescale 1ns / 1ps

// Reset is asynchronous in the models and sampled by the window checks
/* verilator lint_off SYNCASYNCNET */
// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// The host random stream is passed by reference, which lint counts as unused
/* verilator lint_off UNUSEDSIGNAL */

module tb_lsh_top;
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
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_ERRLOG = 16'h0060;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_QUANTUM = 16'h001C;
  localparam logic [15:0] REG_WATCHDOG = 16'h0018;
  localparam logic [15:0] REG_QUEUE_ABORT = 16'h0024;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0034;
  localparam logic [31:0] ID_VALUE = 32'h4C53_4831;

  // payloads offered in reset, unlike anything sent after it
  localparam logic [31:0] RESET_OFFER_DATA = 32'hA5A5_123F;
  localparam logic [255:0] RESET_OFFER_SENSE = {8{32'hA5C3_0F96}};
  localparam logic [SENSE_TID_W-1:0] RESET_OFFER_TID = 'h020;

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
  logic [255:0] probe_sense_tdata;
  logic [SENSE_TID_W-1:0] probe_sense_tid;
  logic [2:0] probe_sense_tuser;
  logic probe_sense_tlast;

  assign s_axis_sense_tdata  = probe_active ? probe_sense_tdata : nand_sense_tdata;
  assign s_axis_sense_tid    = probe_active ? probe_sense_tid : nand_sense_tid;
  assign s_axis_sense_tuser  = probe_active ? probe_sense_tuser : nand_sense_tuser;
  assign s_axis_sense_tlast  = probe_active ? probe_sense_tlast : nand_sense_tlast;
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

  // The reset of RESET_OFFER also checks irq and unknown values, and counts
  // the edges at which every input offered its transfer.
  bit reset_offer_on;
  int reset_offer_full_edges;
  int reset_offer_b_edges;

  always @(posedge clk) begin
    if (reset_offer_on && (!rst_n || edges_since_release < 2)) begin
      if (irq !== 1'b0) fail($sformatf("irq is %b in reset", irq));
      if ({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
           s_axis_desc_tready, m_axis_rcmd_tvalid, s_axis_sense_tready, m_axi_awvalid,
           m_axi_wvalid, m_axi_bready} !== '0)
        fail("a ready or valid output is not low in reset");
      if (s_axil_awvalid && s_axil_wvalid && s_axil_bready && s_axil_arvalid && s_axil_rready &&
          s_axis_desc_tvalid && s_axis_sense_tvalid && m_axis_rcmd_tready && m_axi_awready &&
          m_axi_wready)
        reset_offer_full_edges <= reset_offer_full_edges + 1;
      if (m_axi_bvalid) reset_offer_b_edges <= reset_offer_b_edges + 1;
    end
  end

  // ===========================================================================
  // Valid held until taken, payload stable
  // ===========================================================================

  logic rcmd_waiting;
  logic [63+SENSE_TID_W:0] rcmd_held;
  logic aw_waiting;
  logic [56:0] aw_held;
  logic w_waiting;
  logic [288:0] w_held;
  logic b_waiting;
  logic [1:0] b_held;
  logic r_waiting;
  logic [33:0] r_held;

  always @(posedge clk) begin
    if (rst_n && edges_since_release >= 2) begin
      if (rcmd_waiting && !(m_axis_rcmd_tvalid && {m_axis_rcmd_tid, m_axis_rcmd_tdata} == rcmd_held))
        fail("m_axis_rcmd dropped or changed a command before it was taken");
      if (aw_waiting && !(m_axi_awvalid && {
              m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
          } == aw_held))
        fail("m_axi AW dropped or changed before it was taken");
      if (w_waiting && !(m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_held))
        fail("m_axi W dropped or changed before it was taken");
      if (b_waiting && !(s_axil_bvalid && s_axil_bresp == b_held))
        fail("s_axil B dropped or changed before it was taken");
      if (r_waiting && !(s_axil_rvalid && {s_axil_rdata, s_axil_rresp} == r_held))
        fail("s_axil R dropped or changed before it was taken");
    end
    rcmd_waiting <= rst_n && m_axis_rcmd_tvalid && !m_axis_rcmd_tready;
    rcmd_held <= {m_axis_rcmd_tid, m_axis_rcmd_tdata};
    aw_waiting <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_held <= {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst};
    w_waiting <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_held <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    b_waiting <= rst_n && s_axil_bvalid && !s_axil_bready;
    b_held <= s_axil_bresp;
    r_waiting <= rst_n && s_axil_rvalid && !s_axil_rready;
    r_held <= {s_axil_rdata, s_axil_rresp};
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
  int status_seen[16];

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
    int differs;
    dest = desc_dest(job);
    mismatches = 0;
    differs = 0;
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
        differs++;
        if (!job_rebuild_differs[job]) begin
          fail($sformatf("job %0d reported OK but column %0d is not the written codeword", job, c));
          break;
        end
      end
    end
    // a member that miscorrected with a matching CRC leaves other data, as the model gives
    if (job_rebuild_differs[job] && differs == 0)
      fail($sformatf("job %0d rebuilt its own codeword, the model rebuilds other data", job));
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
          "%0d: record at %0d: job %0d status %0d iters %0d stage %0d decodes %0d stalls %0d members %0d mdecodes %0d",
          cycle,
          ring_cons,
          job,
          status,
          record[37:32],
          record[43:40],
          record[48:44],
          record[53:49],
          record[60:56],
          record[69:61]
      );
    status_seen[status]++;
    if (record[23:21] != 0 || record[30:28] != 0 || record[39:38] != 0 || record[255:71] != 0)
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
    if (job_void[job]) fail($sformatf("record for job %0d, which must get none", job));
    if (!desc_rebuild(job) && record[70:56] != 0)
      fail($sformatf("job %0d without rebuild has rebuild fields set: %h", job, record));
    if ((job_fp_ran[job] != FP_EITHER && int'(record[54]) != job_fp_ran[job]) ||
        (job_fp_decoded[job] != FP_EITHER && int'(record[55]) != job_fp_decoded[job]))
      fail($sformatf(
           "job %0d record fp_ran %0d fp_decoded %0d, model %0d %0d",
           job,
           record[54],
           record[55],
           job_fp_ran[job],
           job_fp_decoded[job]
           ));
    queue_outstanding[desc_queue_of(job)]--;
    completions++;
    if (!job_flags[job][FLAG_OPTIONAL]) required_seen++;
    if (int'(record[20:16]) != desc_queue_of(job))
      fail($sformatf(
           "job %0d record queue %0d, expected %0d", job, record[20:16], desc_queue_of(job)));
    if (!job_flags[job][FLAG_EXPECTED]) return;
    if (job_flags[job][FLAG_MAY_STOP] && status != job_status[job]) begin
      if (status != 3 && status != 7)
        fail($sformatf("job %0d ended %0d, expected %0d or a stop", job, status, job_status[job]));
      if (data_written[job]) fail($sformatf("job %0d stopped after writing data", job));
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
    if (int'(record[60:56]) != job_members[job] || int'(record[69:61]) != job_mdecodes[job] ||
        int'(record[70]) != job_restarted[job])
      fail($sformatf(
           "job %0d record members %0d mdecodes %0d restarted %0d, model %0d %0d %0d",
           job,
           record[60:56],
           record[69:61],
           record[70],
           job_members[job],
           job_mdecodes[job],
           job_restarted[job]
           ));
    // a stage that ran to its decode has every read back, copies aside
    if ((status inside {0, 1, 2, 11, 12, 13, 14, 15}) && u_nand.job_outstanding[job] != 0)
      fail($sformatf(
           "job %0d ended with status %0d while %0d of its reads were still in flight",
           job,
           status,
           u_nand.job_outstanding[job]
           ));
    if (status != 3 && status != 7 && reads_seen[job] != job_reads[job])
      fail($sformatf(
           "job %0d issued %0d reads, the model walk has %0d", job, reads_seen[job], job_reads[job]
           ));
    if (status == 0) begin
      ok_since_mark++;
      check_result_data(job);
    end
    if (status == 12) check_result_data(job);
    if (!(status inside {0, 11, 12}) && data_written[job])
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

  task automatic apply_reset(int cycles, bit probe);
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
    @(posedge clk);
    @(posedge clk);
    if (!probe) return;

    // one write, one read and one sense beat in the first cycle out of reset
    axil_busy = 1'b1;
    s_axil_awaddr <= 16'h0034;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata <= 32'h0;
    s_axil_wstrb <= 4'hF;
    s_axil_wvalid <= 1'b1;
    s_axil_araddr <= REG_ID;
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
        if (s_axil_rdata != ID_VALUE) fail($sformatf("first read of ID gave %h", s_axil_rdata));
      end
    join
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    axil_busy = 1'b0;
  endtask

  // ===========================================================================
  // Reset with every input offered, then the first-cycle accesses
  // ===========================================================================

  // Every input holds a transfer of its own from the first edge in reset
  // through the second edge after rst_n rises, at which the block leaves
  // reset. The host offers are then replaced by the first-cycle accesses,
  // and the descriptor is withdrawn. The sense beat stays valid, as a stream
  // must, and is the beat taken in the first cycle. The B response is
  // withdrawn after the first release edge, because at the second one the
  // write checker already takes it as an answer with no burst.
  task automatic apply_reset_offer(int cycles, int job);
    int writes_answered;
    int reads_answered;
    bit address_taken;
    bit data_taken;
    bit read_taken;

    @(negedge clk);
    desc_reset_offer = job;
    b_reset_offer = 1'b1;
    reset_offer_on = 1'b1;
    reset_offer_full_edges = 0;
    reset_offer_b_edges = 0;
    rst_n = 1'b0;
    enable_shadow <= 1'b0;

    @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    axil_busy = 1'b1;
    s_axil_awaddr = REG_QUANTUM;
    s_axil_awprot = 3'b000;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = RESET_OFFER_DATA;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    s_axil_araddr = REG_VERSION;
    s_axil_arprot = 3'b000;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    probe_sense_tdata = RESET_OFFER_SENSE;
    probe_sense_tid = RESET_OFFER_TID;
    probe_sense_tuser = 3'd5;
    probe_sense_tlast = 1'b1;
    probe_active = 1'b1;
    probe_sense_tvalid = 1'b1;
    repeat (cycles - 1) @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    rst_n = 1'b1;
    b_reset_offer = 1'b0;
    for (int j = 0; j < num_jobs; j++) data_bursts_open[j] = 0;
    for (int q = 0; q < 32; q++) queue_outstanding[q] = 0;
    u_nand.build_map();
    u_nand.clear_slots();
    ring_size_log2 = 0;

    // the descriptor model lets go at the second release edge
    @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    desc_reset_offer = -1;
    @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    if (reset_offer_full_edges != cycles + 1 || reset_offer_b_edges != cycles + 1)
      fail($sformatf(
           "inputs offered at %0d edges in reset and B at %0d, expected %0d each",
           reset_offer_full_edges,
           reset_offer_b_edges,
           cycles + 1
           ));

    // one write and one read of their own in the first cycle out of reset
    s_axil_awaddr = REG_IRQ_ENABLE;
    s_axil_wdata  = 32'h0;
    s_axil_araddr = REG_ID;

    $display("%0d: first cycle after reset at %t", cycle, $realtime);

    // ready held since reset: exactly the two answers of these accesses
    writes_answered = 0;
    reads_answered  = 0;
    for (int edge_count = 0; edge_count < 64; edge_count++) begin
      @(posedge clk);
      address_taken = s_axil_awvalid && s_axil_awready;
      data_taken = s_axil_wvalid && s_axil_wready;
      read_taken = s_axil_arvalid && s_axil_arready;
      if (edge_count == 0) begin
        if (!(address_taken && data_taken))
          fail("s_axil write not accepted in the first cycle after reset");
        if (!read_taken) fail("s_axil read not accepted in the first cycle after reset");
        if (!s_axis_sense_tready)
          fail("s_axis_sense beat not accepted in the first cycle after reset");
        if (s_axis_desc_tvalid) fail("the descriptor offered in reset was not withdrawn");
        if (m_axi_bvalid) fail("the B response offered in reset was not withdrawn");
      end
      if (s_axil_bvalid && s_axil_bready) begin
        writes_answered++;
        if (s_axil_bresp != 2'b00) fail("first write after reset not answered OKAY");
      end
      if (s_axil_rvalid && s_axil_rready) begin
        reads_answered++;
        if (s_axil_rdata != ID_VALUE || s_axil_rresp != 2'b00)
          fail($sformatf(
               "read answered %h (%0d) after reset, expected the ID", s_axil_rdata, s_axil_rresp));
      end
      #(CLOCK_PERIOD_NS / 4.0);
      probe_sense_tvalid = 1'b0;
      probe_active = 1'b0;
      probe_sense_tdata = '0;
      probe_sense_tid = '0;
      probe_sense_tuser = '0;
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
      if (read_taken) s_axil_arvalid = 1'b0;
    end
    if (writes_answered != 1 || reads_answered != 1)
      fail($sformatf(
           "%0d write and %0d read answers after reset, expected one each",
           writes_answered,
           reads_answered
           ));
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    axil_busy = 1'b0;
  endtask

  // ===========================================================================
  // Stops aimed at the pop of a job
  // ===========================================================================

  // Cycles from the admission to the pop of a min-sum (0) and a first-pass
  // (1) job, and from an abort write or a watchdog deadline to the stop the
  // retry sequencer sends, each -1 until a job has measured it. Every job
  // aimed at its pop must run alone, with the NAND latency fixed, so that its
  // pop comes as long after its admission as that of the measuring job.
  longint aim_pop[2];
  longint aim_abort_delay;
  longint aim_watchdog_delay;
  longint abort_written[MAX_JOBS];
  longint watchdog_set[MAX_JOBS];

  function automatic int aim_kind(int job);
    return job_desc[job][3:0] == 4'd2 ? 1 : 0;
  endfunction

  function automatic void need_stop_probes(string command);
    if (!probe_present || !stop_probe_present)
      $fatal(1, "%s needs the job probe and the stop probe in the file list", command);
  endfunction

  task automatic aimed_abort(int job, int queue);
    abort_written[job] = cycle;
    host_write(REG_QUEUE_ABORT, 32'(1) << queue, 0);
  endtask

  task automatic aimed_watchdog(int job, longint value);
    if (value <= 0) $fatal(1, "watchdog aim of job %0d gives %0d cycles", job, value);
    watchdog_set[job] = value;
    host_write(REG_WATCHDOG, 32'(value), 0);
  endtask

  // The delays of a stopped job: every later measure must agree.
  function automatic void measure_stop(int job);
    longint pop_delay;
    longint stop_delay;
    int kind;
    if (admit_cycle[job] < 0 || pop_cycle[job] < 0 || stop_cycle[job] < 0) begin
      fail($sformatf("job %0d: admission %0d, pop %0d, stop %0d, one of them not seen", job,
                     admit_cycle[job], pop_cycle[job], stop_cycle[job]));
      return;
    end
    kind = aim_kind(job);
    if (int'(popped_first_pass[job]) != kind)
      fail($sformatf("job %0d left the wrong kind of ready list", job));
    pop_delay = pop_cycle[job] - admit_cycle[job];
    if (aim_pop[kind] < 0) aim_pop[kind] = pop_delay;
    else if (pop_delay != aim_pop[kind])
      fail($sformatf("job %0d popped %0d cycles after its admission, an earlier job %0d", job,
                     pop_delay, aim_pop[kind]));
    if (watchdog_set[job] > 0) begin
      stop_delay = stop_cycle[job] - admit_cycle[job] - watchdog_set[job];
      if (aim_watchdog_delay < 0) aim_watchdog_delay = stop_delay;
      else if (stop_delay != aim_watchdog_delay)
        fail($sformatf("job %0d stopped %0d cycles after its watchdog deadline, an earlier job %0d",
                       job, stop_delay, aim_watchdog_delay));
    end else if (abort_written[job] >= 0) begin
      stop_delay = stop_cycle[job] - abort_written[job];
      if (aim_abort_delay < 0) aim_abort_delay = stop_delay;
      else if (stop_delay != aim_abort_delay)
        fail($sformatf("job %0d stopped %0d cycles after its abort write, an earlier job %0d", job,
                       stop_delay, aim_abort_delay));
    end else begin
      fail($sformatf("job %0d has no aimed abort or watchdog to measure", job));
      return;
    end
    $display("job %0d: pop %0d cycles after admission, stop %0d cycles after its cause", job,
             pop_delay, stop_delay);
  endfunction

  // The engine takes no stop for a job before the cycle after its hand-over.
  function automatic void check_stop_window(int job);
    if (pop_cycle[job] < 0 || handover_cycle[job] < 0 || stop_cycle[job] < 0) begin
      fail($sformatf("job %0d: pop %0d, hand-over %0d, stop %0d, one of them not seen", job,
                     pop_cycle[job], handover_cycle[job], stop_cycle[job]));
      return;
    end
    if (stop_cycle[job] < pop_cycle[job] || stop_cycle[job] > handover_cycle[job])
      fail($sformatf("job %0d stopped at cycle %0d, outside its pop at %0d and hand-over at %0d",
                     job, stop_cycle[job], pop_cycle[job], handover_cycle[job]));
    else
      $display("job %0d: stop %0d cycles after its pop, hand-over %0d cycles after it", job,
               stop_cycle[job] - pop_cycle[job], handover_cycle[job] - pop_cycle[job]);
  endfunction

  // ===========================================================================
  // Program
  // ===========================================================================

  string vectors;
  int seed;
  longint throughput_cycles;
  longint measured_cycles;
  longint mark_cycle;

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
    int c;
    int d;
    int e;
    logic [31:0] word;
    logic [31:0] mask;
    logic [31:0] data;
    logic [1:0] response;
    int line_number;
    string place;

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
          count = $sscanf(line, "RESET %d", a);
          apply_reset(a, 1'b1);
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
          real block_rate;
          real engine_rate;
          count = $sscanf(line, "TP_STOP %d %d %d %d %d", a, b, c, d, e);
          if (count != 5) $fatal(1, "%s line %0d: TP_STOP needs five numbers", path, line_number);
          throughput_cycles = last_record_cycle - u_desc.first_accept_cycle;
          block_rate = 4096.0 * ok_since_mark /
              (real'(throughput_cycles) * CLOCK_PERIOD_NS * 1.0e-9) / 1.0e6;
          engine_rate = block_rate / a;
          $display("throughput: %0d jobs OK in %0d cycles on %0d engines", ok_since_mark,
                   throughput_cycles, a);
          $display("THROUGHPUT_MBPS %0.1f at a mean of %0.2f iterations a decode, %0.2f decodes a job (model)",
                   block_rate, d / 100.0, e / 100.0);
          $display("THROUGHPUT_PER_ENGINE_MBPS %0.1f at a mean of %0.2f iterations a decode",
                   engine_rate, d / 100.0);
          if (block_rate < real'(b))
            fail($sformatf("block throughput %0.1f MB/s below %0d MB/s", block_rate, b));
          if (engine_rate < real'(c))
            fail($sformatf("throughput per engine %0.1f MB/s below %0d MB/s", engine_rate, c));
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
        "ABORT_AT_POP": begin
          count = $sscanf(line, "ABORT_AT_POP %d %d %d", a, b, c);
          need_stop_probes("ABORT_AT_POP");
          while (pop_cycle[a] < 0) @(posedge clk);
          repeat (c) @(posedge clk);
          aimed_abort(a, b);
        end
        "ABORT_AIM": begin
          longint aim;
          count = $sscanf(line, "ABORT_AIM %d %d %d", a, b, c);
          need_stop_probes("ABORT_AIM");
          if (aim_pop[aim_kind(a)] < 0 || aim_abort_delay < 0)
            $fatal(1, "ABORT_AIM %0d before its pop and the abort delay were measured", a);
          while (admit_cycle[a] < 0) @(posedge clk);
          aim = admit_cycle[a] + aim_pop[aim_kind(a)] + longint'(c) - aim_abort_delay;
          if (cycle > aim) fail($sformatf("abort of job %0d due at cycle %0d, now %0d", a, aim, cycle));
          while (cycle < aim) @(posedge clk);
          aimed_abort(a, b);
        end
        "WATCHDOG_AT_POP": begin
          count = $sscanf(line, "WATCHDOG_AT_POP %d %d", a, b);
          need_stop_probes("WATCHDOG_AT_POP");
          if (aim_pop[aim_kind(a)] < 0) $fatal(1, "WATCHDOG_AT_POP %0d before its pop was measured", a);
          aimed_watchdog(a, aim_pop[aim_kind(a)] + longint'(b));
        end
        "WATCHDOG_AIM": begin
          count = $sscanf(line, "WATCHDOG_AIM %d %d", a, b);
          need_stop_probes("WATCHDOG_AIM");
          if (aim_pop[aim_kind(a)] < 0 || aim_watchdog_delay < 0)
            $fatal(1, "WATCHDOG_AIM %0d before its pop and the watchdog delay were measured", a);
          aimed_watchdog(a, aim_pop[aim_kind(a)] + longint'(b) - aim_watchdog_delay);
        end
        "STOP_MEASURE": begin
          count = $sscanf(line, "STOP_MEASURE %d", a);
          need_stop_probes("STOP_MEASURE");
          measure_stop(a);
        end
        "STOP_WINDOW": begin
          count = $sscanf(line, "STOP_WINDOW %d", a);
          need_stop_probes("STOP_WINDOW");
          check_stop_window(a);
        end
        "READS_EQ": begin
          count = $sscanf(line, "READS_EQ %d %d", a, b);
          if (reads_seen[a] != b)
            fail($sformatf("job %0d issued %0d reads, expected %0d by now", a, reads_seen[a], b));
        end
        "RESTART": begin
          count = $sscanf(line, "RESTART %d %d", a, b);
          u_nand.job_restart[a] = 1'b1;
          job_reads[a] += b;
        end
        "LIMIT": begin
          count = $sscanf(line, "LIMIT %d", a);
          queue_limit = a;
        end
        "UPSET_SLOT": begin
          count = $sscanf(line, "UPSET_SLOT %d", a);
          if (!upset_present) $fatal(1, "UPSET_SLOT needs the upset module in the file list");
          upset_slot = u_nand.job_slot[a];
          upset_request = 1;
          while (upset_request != 0) @(posedge clk);
        end
        "UPSET_ISSUE": begin
          if (!upset_present) $fatal(1, "UPSET_ISSUE needs the upset module in the file list");
          upset_request = 2;
          while (upset_request != 0) @(posedge clk);
        end
        "PARITY": begin
          if (!inject_present) $fatal(1, "PARITY needs the inject module in the file list");
          inject_request = 1;
          while (inject_request != 0) @(posedge clk);
        end
        "PARITY_RELEASE": begin
          count = $sscanf(line, "PARITY_RELEASE %d", a);
          if (!inject_present) $fatal(1, "PARITY_RELEASE needs the inject module in the file list");
          inject_request = 3;
          job_hold[a] = 1'b0;
          while (inject_request != 0) @(posedge clk);
        end
        "FP": begin
          count = $sscanf(line, "FP %d %d %d", a, b, c);
          job_fp_ran[a] = b;
          job_fp_decoded[a] = c;
        end
        "PTR_FATAL": begin
          count = $sscanf(line, "PTR_FATAL %d", a);
          if (!inject_present) $fatal(1, "PTR_FATAL needs the inject module in the file list");
          inject_queue = a;
          inject_request = 2;
          while (inject_request != 0) @(posedge clk);
          $display("%0d: queue %0d write pointers corrupted", cycle, a);
        end
        "DESC_BLOCKED": begin
          count = $sscanf(line, "DESC_BLOCKED %d", a);
          repeat (a) begin
            @(posedge clk);
            if (s_axis_desc_tready) fail("s_axis_desc_tready is high after a fatal error");
          end
        end
        "COPY_SEND": begin
          count = $sscanf(line, "COPY_SEND %d", a);
          copy_release[a] = 1'b1;
          while (copies_sent[a] == 0) @(posedge clk);
        end
        "MARK": begin
          mark_cycle = cycle;
        end
        "WITHIN": begin
          count = $sscanf(line, "WITHIN %d", a);
          if (cycle - mark_cycle > longint'(a))
            fail($sformatf("%0d cycles since the mark, expected at most %0d", cycle - mark_cycle, a));
          else $display("%0d: %0d cycles since the mark", cycle, cycle - mark_cycle);
        end
        "WAIT_COPY": begin
          count = $sscanf(line, "WAIT_COPY %d", a);
          while (copies_sent[a] == 0) @(posedge clk);
        end
        "RCMD_WAIT": begin
          while (!m_axis_rcmd_tvalid) @(posedge clk);
        end
        "RESET_OFFERS": begin
          count = $sscanf(line, "RESET_OFFERS %d", a);
          if (reset_offer_edges < a)
            fail($sformatf("transfers offered at %0d edges in reset, expected %0d or more",
                           reset_offer_edges, a));
        end
        "RESET_OFFER": begin
          count = $sscanf(line, "RESET_OFFER %d %d", a, b);
          if (count != 2)
            $fatal(1, "%s line %0d: RESET_OFFER needs two numbers", path, line_number);
          apply_reset_offer(a, b);
        end
        "VOID": begin
          count = $sscanf(line, "VOID %d %d", a, b);
          for (int j = a; j < a + b; j++) begin
            if (!job_seen[j]) begin
              job_void[j]   = 1'b1;
              void_reads[j] = reads_seen[j];
            end
          end
        end
        "WAIT_RECORDS": begin
          count = $sscanf(line, "WAIT_RECORDS %d %d", a, b);
          for (int j = a; j < a + b; j++) while (!job_seen[j]) @(posedge clk);
        end
        "WAIT_RECORDS_BY": begin
          longint deadline;
          count = $sscanf(line, "WAIT_RECORDS_BY %d %d %d", a, b, c);
          if (count != 3)
            $fatal(1, "%s line %0d: WAIT_RECORDS_BY needs three numbers", path, line_number);
          deadline = cycle + longint'(c);
          for (int j = a; j < a + b; j++) while (!job_seen[j] && cycle < deadline) @(posedge clk);
          for (int j = a; j < a + b; j++)
          if (!job_seen[j])
            fail($sformatf("job %0d has no record %0d cycles after the wait began", j, c));
          $display("%0d: jobs %0d to %0d waited for %0d cycles", cycle, a, a + b - 1,
                   longint'(c) - (deadline - cycle));
        end
        "SAME_SLOT": begin
          count = $sscanf(line, "SAME_SLOT %d %d", a, b);
          if (u_nand.job_slot[a] < 0 || u_nand.job_slot[a] != u_nand.job_slot[b])
            fail($sformatf("job %0d ran in slot %0d and job %0d in slot %0d, expected one slot", a,
                           u_nand.job_slot[a], b, u_nand.job_slot[b]));
          else $display("jobs %0d and %0d ran in slot %0d", a, b, u_nand.job_slot[a]);
        end
        "FRESH_SLOT": begin
          count = $sscanf(line, "FRESH_SLOT %d", a);
          b = u_nand.job_slot[a];
          if (b < 0) fail($sformatf("job %0d was given no slot", a));
          else if (u_nand.slot_first_job[b] != a)
            fail($sformatf("job %0d ran in slot %0d, which job %0d had before it", a, b,
                           u_nand.slot_first_job[b]));
          else $display("job %0d ran in slot %0d, unused before", a, b);
        end
        "STATUS_COUNT": begin
          count = $sscanf(line, "STATUS_COUNT %d %d", a, b);
          if (count != 2) $fatal(1, "%s line %0d: STATUS_COUNT needs two numbers", path, line_number);
          if (status_seen[a] != b)
            fail($sformatf("%0d records of status %0d, expected %0d", status_seen[a], a, b));
        end
        "MEMBER_READS": begin
          count = $sscanf(line, "MEMBER_READS %d %d", a, b);
          if (count != 2) $fatal(1, "%s line %0d: MEMBER_READS needs two numbers", path, line_number);
          if (a >= 0 && member_reads_seen[a] != b)
            fail($sformatf("job %0d issued %0d member reads, expected %0d", a, member_reads_seen[a], b));
          if (a < 0 && u_nand.member_reads_total != b)
            fail($sformatf("%0d member reads in all, expected %0d", u_nand.member_reads_total, b));
        end
        "MEMBER_NEIGHBOR_READS": begin
          count = $sscanf(line, "MEMBER_NEIGHBOR_READS %d", a);
          if (u_nand.member_neighbor_reads_total != a)
            fail($sformatf("%0d neighbor reads of member runs, expected %0d",
                           u_nand.member_neighbor_reads_total, a));
        end
        "RCMD_HOLD": begin
          count = $sscanf(line, "RCMD_HOLD %d", a);
          rcmd_hold = a != 0;
        end
        "NBR_ORDER": begin
          count = $sscanf(line, "NBR_ORDER %d %d %s", a, b, place);
          if (count != 3)
            $fatal(1, "%s line %0d: NBR_ORDER needs a job, a run and a place", path, line_number);
          u_nand.check_neighbor_place(a, b, place);
        end
        "END":   break;
        default: $fatal(1, "%s line %0d: unknown command %s", path, line_number, command);
      endcase
      if (errors > 20) $fatal(1, "too many errors");
    end
    $fclose(file);
  endtask

  initial begin
    // From a random start the synchronized reset can already be low, so flops see no reset
    // edge and keep their start values until the first clock edge. Assertions stay off
    // until two edges in reset have passed.
    $assertoff;
    rst_n = 1'b1;
    #(CLOCK_PERIOD_NS / 8.0) rst_n = 1'b0;
    fork
      begin
        repeat (2) @(posedge clk);
        $asserton;
      end
    join_none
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
    probe_sense_tdata = '0;
    probe_sense_tid = '0;
    probe_sense_tuser = '0;
    probe_sense_tlast = 1'b1;
    axil_busy = 1'b0;
    reset_offer_on = 1'b0;
    reset_offer_full_edges = 0;
    reset_offer_b_edges = 0;
    enable_shadow = 1'b0;
    disable_cycle = 0;
    edges_since_release = 0;
    reset_offer_edges = 0;
    errors = 0;
    completions = 0;
    for (int s = 0; s < 16; s++) status_seen[s] = 0;
    required_sent = 0;
    required_seen = 0;
    backpressure = 0;
    nand_latency_min = 50;
    nand_latency_max = 400;
    stale_request = 1'b0;
    upset_request = 0;
    inject_request = 0;
    rcmd_hold = 1'b0;
    last_record_cycle = 0;
    watchdog_limit = DEFAULT_WATCHDOG;
    aim_pop = '{-1, -1};
    aim_abort_delay = -1;
    aim_watchdog_delay = -1;
    for (int j = 0; j < MAX_JOBS; j++) begin
      abort_written[j] = -1;
      watchdog_set[j]  = -1;
    end

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    verbose = $test$plusargs("verbose");
    host_random = 32'h5eed_0000 ^ seed | 1;
    load_vectors(vectors);
    for (int j = 0; j < MAX_JOBS; j++) job_seen[j] = 1'b0;
    u_nand.build_map();
    u_nand.clear_slots();

    apply_reset(4, 1'b1);
    run_program({vectors, "/program.txt"});

    repeat (200) @(posedge clk);
    for (int j = 0; j < num_jobs; j++) begin
      if (copy_mode[j] != COPY_NONE && job_sent[j] && !job_flags[j][FLAG_OPTIONAL] &&
          copies_sent[j] == 0)
        fail($sformatf("the packet copy of job %0d was never sent", j));
      if (job_void[j] && reads_seen[j] != void_reads[j])
        fail($sformatf(
             "%0d read commands for job %0d, which must get none", reads_seen[j] - void_reads[j], j
             ));
    end
    if (errors == 0) begin
      $display("completions %0d, cycles %0d", completions, cycle);
      $display("TEST PASSED");
      $finish;
    end else begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
  end

endmodule

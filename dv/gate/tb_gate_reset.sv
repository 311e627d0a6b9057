// =============================================================================
// tb_gate_reset.sv : netlist leaves reset with known control outputs
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;
  import lsh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real CLOCK_PERIOD_NS = 2.353;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic clk;
  logic rst_n;

  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [DESC_W-1:0] s_axis_desc_tdata;
  logic s_axis_desc_tvalid;
  logic s_axis_desc_tready;
  logic [RCMD_W-1:0] m_axis_rcmd_tdata;
  logic [TID_W-1:0] m_axis_rcmd_tid;
  logic m_axis_rcmd_tvalid;
  logic m_axis_rcmd_tready;
  logic [SENSE_W-1:0] s_axis_sense_tdata;
  logic [TID_W-1:0] s_axis_sense_tid;
  logic [STROBE_W-1:0] s_axis_sense_tuser;
  logic s_axis_sense_tlast;
  logic s_axis_sense_tvalid;
  logic s_axis_sense_tready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  lsh_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axis_desc_tdata  (s_axis_desc_tdata),
      .s_axis_desc_tvalid (s_axis_desc_tvalid),
      .s_axis_desc_tready (s_axis_desc_tready),
      .m_axis_rcmd_tdata  (m_axis_rcmd_tdata),
      .m_axis_rcmd_tid    (m_axis_rcmd_tid),
      .m_axis_rcmd_tvalid (m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready (m_axis_rcmd_tready),
      .s_axis_sense_tdata (s_axis_sense_tdata),
      .s_axis_sense_tid   (s_axis_sense_tid),
      .s_axis_sense_tuser (s_axis_sense_tuser),
      .s_axis_sense_tlast (s_axis_sense_tlast),
      .s_axis_sense_tvalid(s_axis_sense_tvalid),
      .s_axis_sense_tready(s_axis_sense_tready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .irq                (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [11:0] control_outputs;
  assign control_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_desc_tready,
    m_axis_rcmd_tvalid,
    s_axis_sense_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  // Inputs are known and idle, so every unknown left on an output after
  // reset comes from a flop or macro that reset did not reach
  int errors;

  initial begin
    errors = 0;
    rst_n = 1'b0;
    {s_axil_awaddr, s_axil_awprot, s_axil_awvalid, s_axil_wdata, s_axil_wstrb} = '0;
    {s_axil_wvalid, s_axil_bready, s_axil_araddr, s_axil_arprot, s_axil_arvalid} = '0;
    s_axil_rready = 1'b0;
    {s_axis_desc_tdata, s_axis_desc_tvalid, m_axis_rcmd_tready} = '0;
    {s_axis_sense_tdata, s_axis_sense_tid, s_axis_sense_tuser} = '0;
    {s_axis_sense_tlast, s_axis_sense_tvalid} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PERIOD_NS / 4.0) rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control_outputs)) begin
        errors++;
        $error("cycle %0d after release: control outputs %b", cycle, control_outputs);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    $finish;
  end

endmodule

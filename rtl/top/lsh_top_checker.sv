// =============================================================================
// lsh_top_checker.sv : port protocol and reset assertions
// =============================================================================

module lsh_top_checker
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [              2:0] s_axil_awprot,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [              2:0] s_axil_arprot,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,

    input logic [DESC_W-1:0] s_axis_desc_tdata,
    input logic              s_axis_desc_tvalid,
    input logic              s_axis_desc_tready,

    input logic [RCMD_W-1:0] m_axis_rcmd_tdata,
    input logic [ TID_W-1:0] m_axis_rcmd_tid,
    input logic              m_axis_rcmd_tvalid,
    input logic              m_axis_rcmd_tready,

    input logic [ SENSE_W-1:0] s_axis_sense_tdata,
    input logic [   TID_W-1:0] s_axis_sense_tid,
    input logic [STROBE_W-1:0] s_axis_sense_tuser,
    input logic                s_axis_sense_tlast,
    input logic                s_axis_sense_tvalid,
    input logic                s_axis_sense_tready,

    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [  ADDR_W-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         1:0] m_axi_awburst,
    input logic [         3:0] m_axi_awcache,
    input logic [         2:0] m_axi_awprot,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [  DATA_W-1:0] m_axi_wdata,
    input logic [  STRB_W-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,

    input logic irq
);

  // ===========================================================================
  // Reset state seen from the ports
  // ===========================================================================

  // The block leaves reset on the second rising edge after rst_n rises.
  logic [1:0] reset_count;
  logic       out_of_reset;
  logic       first_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_count <= '0;
      first_cycle <= 1'b0;
    end else begin
      reset_count <= {reset_count[0], 1'b1};
      first_cycle <= reset_count == 2'b01;
    end
  end

  assign out_of_reset = reset_count[1];

  // ===========================================================================
  // Nothing moves in reset
  // ===========================================================================

  a_reset_no_accept :
  assert property (@(posedge clk)
    !out_of_reset
    |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
        && !s_axis_desc_tready && !s_axis_sense_tready);

  a_reset_no_valid :
  assert property (@(posedge clk)
    !out_of_reset
    |-> !s_axil_bvalid && !s_axil_rvalid && !m_axis_rcmd_tvalid
        && !m_axi_awvalid && !m_axi_wvalid);

  a_sense_first_cycle :
  assert property (@(posedge clk) first_cycle |-> s_axis_sense_tready);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!out_of_reset) !$isunknown(
      {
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
      }
  ));

  // ===========================================================================
  // AXI4-Lite
  // ===========================================================================

  a_axil_aw_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axil_awvalid && !s_axil_awready
    |=> s_axil_awvalid && $stable(
      {s_axil_awaddr, s_axil_awprot}
  ));

  a_axil_w_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axil_wvalid && !s_axil_wready
    |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_axil_ar_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axil_arvalid && !s_axil_arready
    |=> s_axil_arvalid && $stable(
      {s_axil_araddr, s_axil_arprot}
  ));

  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axil_rvalid && !s_axil_rready
    |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // ===========================================================================
  // Streams
  // ===========================================================================

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axis_desc_tvalid && !s_axis_desc_tready
    |=> s_axis_desc_tvalid && $stable(
      s_axis_desc_tdata
  ));

  a_rcmd_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axis_rcmd_tvalid && !m_axis_rcmd_tready
    |=> m_axis_rcmd_tvalid && $stable(
      {m_axis_rcmd_tdata, m_axis_rcmd_tid}
  ));

  a_sense_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    s_axis_sense_tvalid && !s_axis_sense_tready
    |=> s_axis_sense_tvalid
        && $stable(
      {s_axis_sense_tdata, s_axis_sense_tid, s_axis_sense_tuser, s_axis_sense_tlast}
  ));

  // ===========================================================================
  // AXI4 write master
  // ===========================================================================

  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axi_awvalid && !m_axi_awready
    |=> m_axi_awvalid
        && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                    m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ));

  a_axi_aw_fixed :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axi_awvalid
    |-> (m_axi_awid == '0) && (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01)
        && (m_axi_awcache == 4'b0011) && (m_axi_awprot == 3'b000)
        && (int'(m_axi_awlen) < MAX_BURST));

  // No 4 KiB crossing
  a_axi_aw_boundary :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axi_awvalid
    |-> (int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * STRB_W) <= 4096);

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axi_wvalid && !m_axi_wready
    |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_axi_b_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
    m_axi_bvalid && !m_axi_bready
    |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

endmodule

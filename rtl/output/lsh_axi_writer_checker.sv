// =============================================================================
// lsh_axi_writer_checker.sv : AXI4 write master rules and record order
// =============================================================================

module lsh_axi_writer_checker
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic           [     AXI_ID_W-1:0] m_axi_awid,
    input logic           [       ADDR_W-1:0] m_axi_awaddr,
    input logic           [    AXI_LEN_W-1:0] m_axi_awlen,
    input logic           [              2:0] m_axi_awsize,
    input logic           [              1:0] m_axi_awburst,
    input logic           [              3:0] m_axi_awcache,
    input logic           [              2:0] m_axi_awprot,
    input logic                               m_axi_awvalid,
    input logic                               m_axi_awready,
    input logic           [       DATA_W-1:0] m_axi_wdata,
    input logic           [       STRB_W-1:0] m_axi_wstrb,
    input logic                               m_axi_wlast,
    input logic                               m_axi_wvalid,
    input logic                               m_axi_wready,
    input logic           [     AXI_ID_W-1:0] m_axi_bid,
    input logic                               m_axi_bvalid,
    input logic                               m_axi_bready,
    input lsh_out_burst_t                     aw_burst_q,
    input logic           [OUTSTANDING_W-1:0] outstanding_q,
    input logic                               writer_output_done_valid,
    input lsh_jid_t                           writer_output_done_jid,
    input logic                               writer_accum_done_valid,
    input logic                               record_writer_valid,
    input logic                               writer_record_ready
);

  localparam int LOG_DEPTH = 2 * MAX_OUTSTANDING;
  localparam int LOG_W = $clog2(LOG_DEPTH);
  localparam int COUNT_W = $clog2(LOG_DEPTH + 1);

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;

  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_handshake  = m_axi_wvalid && m_axi_wready;
  assign b_handshake  = m_axi_bvalid && m_axi_bready;

  // ===========================================================================
  // Reset and constant fields
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == AXI_SIZE_BEAT &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awcache == AXI_CACHE_MODIFIABLE &&
      m_axi_awprot == AXI_PROT_DATA && m_axi_awaddr[BEAT_SHIFT-1:0] == '0 &&
      m_axi_awlen < AXI_LEN_W'(MAX_BURST));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[PAGE_SHIFT-1:BEAT_SHIFT]} + {1'b0, m_axi_awlen} + 1'b1
          <= (AXI_LEN_W + 1)'(PAGE_BEATS));

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bid == '0);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= OUTSTANDING_W'(MAX_OUTSTANDING));

  // ===========================================================================
  // Valid stability
  // ===========================================================================

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ));

  // ===========================================================================
  // Beat count per burst
  // ===========================================================================

  logic [AXI_LEN_W-1:0] len_log_q       [LOG_DEPTH];
  logic                 record_log_q    [LOG_DEPTH];
  logic                 rebuild_log_q   [LOG_DEPTH];
  logic                 zero_seen_q;
  logic                 slot_valid_log_q[LOG_DEPTH];
  logic [   SLOT_W-1:0] slot_log_q      [LOG_DEPTH];
  logic [    LOG_W-1:0] aw_ptr_q;
  logic [    LOG_W-1:0] w_ptr_q;
  logic [    LOG_W-1:0] b_ptr_q;
  logic [  COUNT_W-1:0] w_pending_q;
  logic [  COUNT_W-1:0] b_pending_q;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic [  COUNT_W-1:0] data_out_q      [NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q    <= '0;
      w_ptr_q     <= '0;
      b_ptr_q     <= '0;
      w_pending_q <= '0;
      b_pending_q <= '0;
      w_beat_q    <= '0;
      zero_seen_q <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        data_out_q[s] <= '0;
      end
    end else begin
      if (aw_handshake) begin
        len_log_q[aw_ptr_q] <= m_axi_awlen;
        record_log_q[aw_ptr_q] <= aw_burst_q.record;
        rebuild_log_q[aw_ptr_q]    <= !aw_burst_q.record && (aw_burst_q.source == SOURCE_W'(SOURCE_ACCUM));
        slot_valid_log_q[aw_ptr_q] <= aw_burst_q.slot_valid;
        slot_log_q[aw_ptr_q] <= aw_burst_q.jid.slot;
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_handshake) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) begin
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end
      if (b_handshake) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
      if (writer_accum_done_valid) begin
        zero_seen_q <= 1'b0;
      end else if (w_handshake && m_axi_wstrb == '0) begin
        zero_seen_q <= 1'b1;
      end
      w_pending_q <= w_pending_q + COUNT_W'(aw_handshake) - COUNT_W'(w_handshake && m_axi_wlast);
      b_pending_q <= b_pending_q + COUNT_W'(w_handshake && m_axi_wlast) - COUNT_W'(b_handshake);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        data_out_q[s] <= data_out_q[s]
            + COUNT_W'(aw_handshake && !aw_burst_q.record && (aw_burst_q.jid.slot == SLOT_W'(s)))
            - COUNT_W'(b_handshake && !record_log_q[b_ptr_q] && (slot_log_q[b_ptr_q] == SLOT_W'(s)));
      end
    end
  end

  // Only a rebuilt write goes out with no strobe, and from its first such
  // beat on, every beat of it does
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == '1 || (m_axi_wstrb == '0 && rebuild_log_q[w_ptr_q]));

  a_w_strobe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && rebuild_log_q[w_ptr_q] && zero_seen_q |-> m_axi_wstrb == '0);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_pending_q != '0);

  a_wlast_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_handshake |-> m_axi_wlast == (w_beat_q == len_log_q[w_ptr_q]));

  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_pending_q != '0);

  // A burst never pauses once its first beat has been sent.
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_beat_q != '0 |-> m_axi_wvalid);

  // ===========================================================================
  // Records after the data of their job
  // ===========================================================================

  a_record_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_handshake && aw_burst_q.record && aw_burst_q.slot_valid |->
          data_out_q[aw_burst_q.jid.slot] == '0);

  // Verdict with the last response
  a_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_output_done_valid |-> data_out_q[writer_output_done_jid.slot] == '0);

  a_record_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) writer_record_ready |-> record_writer_valid);

endmodule

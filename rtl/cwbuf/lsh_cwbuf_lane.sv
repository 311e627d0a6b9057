// =============================================================================
// lsh_cwbuf_lane.sv : codeword buffer read lane with a two-entry queue
// =============================================================================

module lsh_cwbuf_lane
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         client_lane_req_valid,
    output logic         lane_client_req_ready,
    // Only the slot and row of a read are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsh_buf_req_t client_lane_req,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              lane_arbiter_valid_s0,
    output logic [SLOT_W-1:0] lane_arbiter_slot_s0,
    output logic [ ROW_W-1:0] lane_arbiter_row_s0,
    input  logic              arbiter_lane_grant_s0
);

  // Ready comes from the queue's own flops and never from the other lanes'
  // requests of the same cycle. While the queue is empty a read goes straight
  // into the bank arbitration and is queued only when it loses its bank.
  localparam int LANE_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
  } queue_entry_t;

  queue_entry_t                  queue_entry_q [LANE_DEPTH];
  logic         [LANE_DEPTH-1:0] queue_valid_q;
  logic                          queue_write_q;
  logic                          queue_read_q;
  logic                          queue_head_s0;
  logic                          queue_push_s0;
  logic                          queue_pop_s0;

  assign lane_client_req_ready = !queue_valid_q[queue_write_q];
  assign queue_head_s0 = queue_valid_q[queue_read_q];

  // Queue moves
  assign queue_pop_s0 = queue_head_s0 && arbiter_lane_grant_s0;
  assign queue_push_s0 = client_lane_req_valid && lane_client_req_ready
                         && (queue_head_s0 || !arbiter_lane_grant_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_write_q <= 1'b0;
      queue_read_q  <= 1'b0;
    end else begin
      if (queue_push_s0) begin
        queue_valid_q[queue_write_q] <= 1'b1;
        queue_write_q <= !queue_write_q;
      end
      if (queue_pop_s0) begin
        queue_valid_q[queue_read_q] <= 1'b0;
        queue_read_q <= !queue_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < LANE_DEPTH; entry++) begin
      if (queue_push_s0 && (queue_write_q == 1'(entry))) begin
        queue_entry_q[entry] <= '{slot: client_lane_req.slot, row: client_lane_req.row};
      end
    end
  end

  // Head of the queue, or the new read while the queue is empty
  always_comb begin
    if (queue_head_s0) begin
      lane_arbiter_valid_s0 = 1'b1;
      lane_arbiter_slot_s0  = queue_entry_q[queue_read_q].slot;
      lane_arbiter_row_s0   = queue_entry_q[queue_read_q].row;
    end else begin
      lane_arbiter_valid_s0 = client_lane_req_valid;
      lane_arbiter_slot_s0  = client_lane_req.slot;
      lane_arbiter_row_s0   = client_lane_req.row;
    end
  end

endmodule

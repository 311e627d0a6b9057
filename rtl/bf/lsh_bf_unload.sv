// =============================================================================
// lsh_bf_unload.sv : information column unload to the output
// =============================================================================

module lsh_bf_unload
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            ctrl_unload_start,
    input  logic            ctrl_unload_bank,
    input  lsh_unload_hdr_t ctrl_unload_hdr,
    output logic            unload_ctrl_idle,
    output logic            unload_ctrl_active,
    output logic            unload_ctrl_bank,
    output logic            unload_ctrl_done_valid,
    output logic            unload_ctrl_illegal,

    output logic             unload_bank_rd_valid,
    output logic [COL_W-1:0] unload_bank_rd_column,
    input  logic [    Z-1:0] bank_unload_x,

    output logic                         bf_output_unload_valid,
    input  logic                         output_bf_unload_ready,
    output logic            [DATA_W-1:0] bf_output_unload_data,
    output logic                         bf_output_unload_last,
    output lsh_unload_hdr_t              bf_output_unload_hdr,
    output logic                         bf_output_unload_discard
);

  localparam int FifoDepth = 2;
  localparam int FifoPtrW = $clog2(FifoDepth);
  localparam int FifoCountW = $clog2(FifoDepth + 1);

  // ===========================================================================
  // State
  // ===========================================================================

  logic            [UNLOAD_STATES-1:0] state_q;
  logic            [UNLOAD_STATES-1:0] state_d;
  logic                                illegal;
  logic                                active_q;
  logic                                bank_q;
  lsh_unload_hdr_t                     hdr_q;
  logic            [        COL_W-1:0] read_column_q;
  logic                                read_pending_q;
  logic            [        COL_W-1:0] pending_column_q;
  logic            [   FifoCountW-1:0] count_q;
  logic            [     FifoPtrW-1:0] head_q;
  logic            [     FifoPtrW-1:0] tail_q;
  logic            [            Z-1:0] fifo_data_q      [FifoDepth];
  logic                                fifo_last_q      [FifoDepth];
  logic                                start;
  logic                                pop;
  logic                                read;
  logic                                push;
  logic                                last_read;
  logic                                flushed;

  lsh_fsm_check #(
      .WIDTH(UNLOAD_STATES)
  ) u_state_check (
      .state  (state_q),
      .illegal(illegal)
  );

  assign start = ctrl_unload_start && state_q[UNLOAD_IDLE] && !illegal;
  assign pop = bf_output_unload_valid && output_bf_unload_ready;
  // A read is made only when its beat will find room, counting the beat
  // leaving in this cycle.
  assign read = state_q[UNLOAD_READ] && !illegal
      && ((int'(count_q) + int'(read_pending_q) - int'(pop)) < FifoDepth);
  assign last_read = (read_column_q == COL_W'(INFO_COLS - 1));
  assign push = read_pending_q && !illegal;
  assign flushed = (count_q == '0) && !read_pending_q;

  always_comb begin
    state_d = state_q;
    if (illegal) begin
      state_d = '0;
      state_d[active_q?UNLOAD_READ : UNLOAD_IDLE] = 1'b1;
    end else if (start) begin
      state_d = '0;
      state_d[UNLOAD_READ] = 1'b1;
    end else if (read && last_read) begin
      state_d = '0;
      state_d[UNLOAD_FLUSH] = 1'b1;
    end else if (state_q[UNLOAD_FLUSH] && flushed) begin
      state_d = '0;
      state_d[UNLOAD_IDLE] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= '0;
      state_q[UNLOAD_IDLE] <= 1'b1;
      active_q             <= 1'b0;
      bank_q               <= 1'b0;
      read_column_q        <= '0;
      read_pending_q       <= 1'b0;
      pending_column_q     <= '0;
      count_q              <= '0;
      head_q               <= '0;
      tail_q               <= '0;
    end else begin
      state_q <= state_d;

      if (start) begin
        active_q <= 1'b1;
        bank_q   <= ctrl_unload_bank;
      end else if (state_q[UNLOAD_FLUSH] && flushed && !illegal) begin
        active_q <= 1'b0;
      end

      // The staged beats and the read in flight are dropped on a fault, and the
      // unload starts again at column 0.
      if (illegal) begin
        read_column_q  <= '0;
        read_pending_q <= 1'b0;
        count_q        <= '0;
        head_q         <= '0;
        tail_q         <= '0;
      end else begin
        if (start) begin
          read_column_q <= '0;
        end else if (read) begin
          read_column_q <= read_column_q + 1'b1;
        end
        read_pending_q <= read;
        if (read) begin
          pending_column_q <= read_column_q;
        end
        count_q <= count_q + FifoCountW'(push) - FifoCountW'(pop);
        if (push) begin
          tail_q <= tail_q + 1'b1;
        end
        if (pop) begin
          head_q <= head_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hdr_q <= ctrl_unload_hdr;
    end
    if (push) begin
      fifo_data_q[tail_q] <= bank_unload_x;
      fifo_last_q[tail_q] <= (pending_column_q == COL_W'(INFO_COLS - 1));
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_ctrl_done_valid   <= 1'b0;
      bf_output_unload_discard <= 1'b0;
    end else begin
      unload_ctrl_done_valid   <= state_q[UNLOAD_FLUSH] && flushed && !illegal;
      bf_output_unload_discard <= illegal && active_q;
    end
  end

  assign bf_output_unload_valid = (count_q != '0);
  assign bf_output_unload_data = fifo_data_q[head_q];
  assign bf_output_unload_last = fifo_last_q[head_q];
  assign bf_output_unload_hdr = hdr_q;

  assign unload_ctrl_idle = state_q[UNLOAD_IDLE] && !illegal && !unload_ctrl_done_valid;
  assign unload_ctrl_active = active_q;
  assign unload_ctrl_bank = bank_q;
  assign unload_ctrl_illegal = illegal;

  assign unload_bank_rd_valid = read;
  assign unload_bank_rd_column = read_column_q;

endmodule

// =============================================================================
// lsh_dec_unload.sv : hard-decision unload of a finished bank
// =============================================================================

module lsh_dec_unload
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    input  logic                      ctrl_unload_req_valid,
    output logic                      unload_ctrl_req_ready,
    input  lsh_dec_unload_req_t       ctrl_unload_req,
    output logic                [1:0] unload_ctrl_bank_busy,

    output logic               unload_dp_rd_valid,
    output logic               unload_dp_rd_bank,
    output logic [  COL_W-1:0] unload_dp_rd_col,
    input  logic [  LANES-1:0] dp_unload_rd_signs,
    input  logic [SHIFT_W-1:0] dp_unload_rd_rotation,

    output logic                        engine_output_unload_valid,
    input  logic                        output_engine_unload_ready,
    output logic            [LANES-1:0] engine_output_unload_data,
    output logic                        engine_output_unload_last,
    output lsh_unload_hdr_t             engine_output_unload_hdr,
    output logic                        engine_output_unload_discard,

    output logic              unload_ctrl_illegal_valid,
    output logic [SLOT_W-1:0] unload_ctrl_illegal_slot
);

  localparam int FifoDepth = 4;
  localparam int FifoPtrW = $clog2(FifoDepth);
  localparam int FifoCountW = $clog2(FifoDepth + 1);
  localparam int ColCountW = $clog2(INFO_COLS + 1);

  typedef enum logic [2:0] {
    UNLOAD_IDLE  = 3'b001,
    UNLOAD_READ  = 3'b010,
    UNLOAD_DRAIN = 3'b100
  } unload_state_e;

  // ===========================================================================
  // Request queue
  // ===========================================================================

  lsh_dec_unload_req_t queue_q      [2];
  logic                queue_valid_q[2];
  logic                queue_push;
  logic                queue_pop;

  always_comb begin
    unload_ctrl_req_ready = !queue_valid_q[1];
    queue_push = ctrl_unload_req_valid && unload_ctrl_req_ready;
    for (int bank = 0; bank < 2; bank++) begin
      unload_ctrl_bank_busy[bank] = (queue_valid_q[0] && (int'(queue_q[0].app_bank) == bank))
          || (queue_valid_q[1] && (int'(queue_q[1].app_bank) == bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q[0] <= 1'b0;
      queue_valid_q[1] <= 1'b0;
    end else begin
      if (queue_pop) begin
        queue_valid_q[0] <= queue_valid_q[1] || (queue_push && queue_valid_q[0]);
        queue_valid_q[1] <= 1'b0;
      end else if (queue_push) begin
        if (queue_valid_q[0]) begin
          queue_valid_q[1] <= 1'b1;
        end else begin
          queue_valid_q[0] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_q[0] <= queue_valid_q[1] ? queue_q[1] : ctrl_unload_req;
      if (queue_push && queue_valid_q[1]) begin
        queue_q[1] <= ctrl_unload_req;
      end
    end else if (queue_push) begin
      if (queue_valid_q[0]) begin
        queue_q[1] <= ctrl_unload_req;
      end else begin
        queue_q[0] <= ctrl_unload_req;
      end
    end
  end

  // ===========================================================================
  // Unload FSM
  // ===========================================================================

  unload_state_e                  state_q;
  logic                           state_illegal;
  logic                           state_illegal_q;
  logic          [ ColCountW-1:0] issue_col_q;
  logic          [FifoCountW-1:0] fifo_count_q;
  logic                           r1_valid_q;
  logic                           r2_valid_q;
  logic                           r1_last_q;
  logic                           r2_last_q;
  logic                           room;
  logic                           issue;
  logic                           issue_last;
  logic                           next_job;
  logic                           checkpoint_ok;
  logic                           restart;

  lsh_fsm_check #(
      .WIDTH($bits(unload_state_e))
  ) u_fsm_check (
      .state  (state_q),
      .illegal(state_illegal)
  );

  assign room = (FifoCountW + 1)'(fifo_count_q) + (FifoCountW + 1)'(r1_valid_q)
      + (FifoCountW + 1)'(r2_valid_q) < (FifoCountW + 1)'(FifoDepth);
  assign issue = (state_q == UNLOAD_READ) && room;
  assign issue_last = issue && (issue_col_q == ColCountW'(INFO_COLS - 1));
  assign next_job = queue_valid_q[1] || queue_push;

  // The column count and the FIFO occupancy are the checkpoint of the job in
  // hand. A sound checkpoint lets the unload carry on where it stopped, and
  // an unsound one restarts it from column 0 after the output is told to drop
  // what it has staged.
  assign checkpoint_ok = (issue_col_q <= ColCountW'(INFO_COLS))
      && ((FifoCountW + 1)'(fifo_count_q) + (FifoCountW + 1)'(r1_valid_q)
          + (FifoCountW + 1)'(r2_valid_q) <= (FifoCountW + 1)'(FifoDepth));
  assign restart = state_illegal && queue_valid_q[0] && !queue_pop && !checkpoint_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UNLOAD_IDLE;
    end else if (state_illegal) begin
      if (queue_pop) begin
        state_q <= next_job ? UNLOAD_READ : UNLOAD_IDLE;
      end else if (!queue_valid_q[0]) begin
        state_q <= queue_push ? UNLOAD_READ : UNLOAD_IDLE;
      end else if (!checkpoint_ok || (issue_col_q < ColCountW'(INFO_COLS))) begin
        state_q <= UNLOAD_READ;
      end else begin
        state_q <= UNLOAD_DRAIN;
      end
    end else begin
      unique case (state_q)
        UNLOAD_IDLE: begin
          if (queue_push) begin
            state_q <= UNLOAD_READ;
          end
        end
        UNLOAD_READ: begin
          if (issue_last) begin
            state_q <= UNLOAD_DRAIN;
          end
        end
        UNLOAD_DRAIN: begin
          if (queue_pop) begin
            state_q <= next_job ? UNLOAD_READ : UNLOAD_IDLE;
          end
        end
        default: state_q <= UNLOAD_IDLE;
      endcase
    end
  end

  // An illegal state held for more than a cycle is reported once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_illegal_q              <= 1'b0;
      engine_output_unload_discard <= 1'b0;
    end else begin
      state_illegal_q              <= state_illegal;
      engine_output_unload_discard <= restart;
    end
  end

  assign unload_ctrl_illegal_valid = state_illegal && !state_illegal_q;
  assign unload_ctrl_illegal_slot  = queue_valid_q[0] ? queue_q[0].hdr.jid.slot : '0;

  // ===========================================================================
  // Column reads
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_col_q <= '0;
      r1_valid_q  <= 1'b0;
      r2_valid_q  <= 1'b0;
      r1_last_q   <= 1'b0;
      r2_last_q   <= 1'b0;
    end else begin
      if (queue_pop || restart) begin
        issue_col_q <= '0;
      end else if (issue) begin
        issue_col_q <= issue_col_q + ColCountW'(1);
      end
      r1_valid_q <= issue;
      r1_last_q  <= issue_last;
      r2_valid_q <= r1_valid_q && !restart;
      r2_last_q  <= r1_last_q;
    end
  end

  assign unload_dp_rd_valid = issue;
  assign unload_dp_rd_bank  = queue_q[0].app_bank;
  assign unload_dp_rd_col   = COL_W'(issue_col_q);

  // ===========================================================================
  // Un-rotate
  // ===========================================================================

  logic [  LANES-1:0] signs_q;
  logic [SHIFT_W-1:0] rotation_q;
  logic [  LANES-1:0] unrotated;

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      signs_q    <= dp_unload_rd_signs;
      rotation_q <= dp_unload_rd_rotation;
    end
  end

  // Memory lane j holds bit (j + rotation) mod LANES, so bit z comes from
  // lane (z - rotation) mod LANES.
  always_comb begin
    logic [LANES-1:0] level_bits;
    level_bits = signs_q;
    for (int level = 0; level < SHIFT_W; level++) begin
      logic [LANES-1:0] shifted;
      for (int lane = 0; lane < LANES; lane++) begin
        shifted[lane] = level_bits[(lane+LANES-(1<<level))%LANES];
      end
      if (rotation_q[level]) begin
        level_bits = shifted;
      end
    end
    unrotated = level_bits;
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  logic [   LANES-1:0] fifo_data_q   [FifoDepth];
  logic                fifo_last_q   [FifoDepth];
  logic [FifoPtrW-1:0] fifo_rd_ptr_q;
  logic [FifoPtrW-1:0] fifo_wr_ptr_q;
  logic                fifo_pop;

  always_comb begin
    engine_output_unload_valid = (fifo_count_q != '0);
    engine_output_unload_data = fifo_data_q[fifo_rd_ptr_q];
    engine_output_unload_last = fifo_last_q[fifo_rd_ptr_q];
    engine_output_unload_hdr = queue_q[0].hdr;
    fifo_pop = engine_output_unload_valid && output_engine_unload_ready;
    queue_pop = fifo_pop && engine_output_unload_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q  <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
    end else if (restart) begin
      fifo_count_q  <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
    end else begin
      if (r2_valid_q) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + FifoPtrW'(1);
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + FifoPtrW'(1);
      end
      fifo_count_q <= fifo_count_q + FifoCountW'(r2_valid_q) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (r2_valid_q && (int'(fifo_wr_ptr_q) == entry)) begin
        fifo_data_q[entry] <= unrotated;
        fifo_last_q[entry] <= r2_last_q;
      end
    end
  end

endmodule

// =============================================================================
// lsh_bf_decode.sv : first-pass decode sequencing and stop
// =============================================================================

module lsh_bf_decode
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            ctrl_decode_start,
    input  logic            ctrl_decode_bank,
    input  lsh_bf_profile_t ctrl_decode_profile,
    input  logic            ctrl_decode_abort,
    output logic            decode_ctrl_idle,
    output logic            decode_ctrl_active,
    output logic            decode_ctrl_bank,
    output logic            decode_ctrl_done_valid,
    output lsh_bf_outcome_t decode_ctrl_outcome,
    output logic            decode_ctrl_illegal,
    output lsh_bf_tag_t     decode_ctrl_issue,

    output logic         [COL_W-1:0] decode_walk_column,
    input  lsh_bf_view_t             walk_decode_view,

    output logic             decode_bank_rd_valid,
    output logic [COL_W-1:0] decode_bank_rd_column,
    input  logic [    Z-1:0] bank_decode_x,
    input  logic [    Z-1:0] bank_decode_y,
    output logic             decode_bank_wr_valid,
    output logic [COL_W-1:0] decode_bank_wr_column,
    output logic [    Z-1:0] decode_bank_wr_data
);

  // ===========================================================================
  // State
  // ===========================================================================

  localparam int GapW = $clog2(SYNDROME_GAP + 1);

  logic          [DEC_STATES-1:0] state_q;
  logic          [DEC_STATES-1:0] state_d;
  logic                           illegal;
  logic                           active_q;
  logic                           bank_q;
  logic          [    ITER_W-1:0] cap_q;
  lsh_bf_theta_t                  theta_q;
  logic          [     COL_W-1:0] column_q;
  logic          [    ITER_W-1:0] iteration_q;
  logic          [      GapW-1:0] gap_q;
  logic          [   CYCLE_W-1:0] cycles_q;
  logic                           stopped_q;
  logic                           converged_q;
  logic                           aborted_q;
  logic                           fault_q;
  logic          [    ITER_W-1:0] iterations_q;
  logic          [    ITER_W-1:0] start_cap;
  logic                           start;
  logic                           start_q;
  logic                           last_column;
  logic                           stop_issue;

  lsh_fsm_check #(
      .WIDTH(DEC_STATES)
  ) u_state_check (
      .state  (state_q),
      .illegal(illegal)
  );

  // A cap of 0 runs one iteration and a cap above MAX_ITER runs MAX_ITER.
  always_comb begin
    if (ctrl_decode_profile.cap == '0) begin
      start_cap = ITER_W'(1);
    end else if (int'(ctrl_decode_profile.cap) > MAX_ITER) begin
      start_cap = ITER_W'(MAX_ITER);
    end else begin
      start_cap = ITER_W'(ctrl_decode_profile.cap);
    end
  end

  assign start = ctrl_decode_start && state_q[DEC_IDLE] && !illegal;
  assign last_column = (column_q == COL_W'(BASE_COLS - 1));

  // ===========================================================================
  // Datapath
  // ===========================================================================

  lsh_bf_tag_t               issue;
  logic        [THETA_W-1:0] issue_theta;
  lsh_bf_tag_t               done_tag;
  logic                      done_zero;
  logic        [      Z-1:0] done_x;
  logic                      dp_busy;
  logic                      zero_hit;
  logic                      cap_hit;

  always_comb begin
    issue = '0;
    issue.column = column_q;
    issue.iteration = iteration_q;
    if (state_q[DEC_SYNDROME] && !illegal && !aborted_q) begin
      issue.valid = 1'b1;
      issue.syndrome = 1'b1;
      issue.last_syndrome = last_column;
    end else if (state_q[DEC_ITERATE] && !illegal && !stop_issue) begin
      issue.valid = 1'b1;
      issue.last_column = last_column && (iteration_q == cap_q);
    end
    issue_theta = theta_q[iteration_q[ITER_W-2:0]-1'b1];
  end

  lsh_bf_datapath u_datapath (
      .clk            (clk),
      .rst_n          (rst_n),
      .decode_dp_clear(start),
      .decode_dp_tag  (issue),
      .decode_dp_theta(issue_theta),
      .walk_dp_view   (walk_decode_view),
      .bank_dp_x      (bank_decode_x),
      .bank_dp_y      (bank_decode_y),
      .dp_decode_tag  (done_tag),
      .dp_decode_zero (done_zero),
      .dp_decode_x    (done_x),
      .dp_decode_busy (dp_busy)
  );

  // The stop column is the first whose update leaves the syndrome zero. The
  // initial syndrome counts as the end of the syndrome pass.
  assign zero_hit = done_tag.valid && (done_tag.last_syndrome || !done_tag.syndrome) && done_zero
      && !stopped_q;
  assign cap_hit = done_tag.valid && done_tag.last_column && !done_zero && !stopped_q;
  assign stop_issue = stopped_q || aborted_q || zero_hit;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    if (illegal) begin
      state_d = '0;
      state_d[active_q?DEC_DRAIN : DEC_IDLE] = 1'b1;
    end else if (start) begin
      state_d = '0;
      state_d[DEC_SYNDROME] = 1'b1;
    end else if ((state_q[DEC_SYNDROME] || state_q[DEC_GAP]) && aborted_q) begin
      state_d = '0;
      state_d[DEC_DRAIN] = 1'b1;
    end else if (state_q[DEC_SYNDROME] && last_column) begin
      state_d = '0;
      state_d[DEC_GAP] = 1'b1;
    end else if (state_q[DEC_GAP] && (gap_q == GapW'(SYNDROME_GAP - 1))) begin
      state_d = '0;
      state_d[DEC_ITERATE] = 1'b1;
    end else if (state_q[DEC_ITERATE] && (stop_issue || (last_column && (iteration_q == cap_q))))
    begin
      state_d = '0;
      state_d[DEC_DRAIN] = 1'b1;
    end else if (state_q[DEC_DRAIN] && !dp_busy) begin
      state_d = '0;
      state_d[DEC_DONE] = 1'b1;
    end else if (state_q[DEC_DONE]) begin
      state_d = '0;
      state_d[DEC_IDLE] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= '0;
      state_q[DEC_IDLE] <= 1'b1;
      active_q          <= 1'b0;
      start_q           <= 1'b0;
      bank_q            <= 1'b0;
      cap_q             <= ITER_W'(1);
      column_q          <= '0;
      iteration_q       <= '0;
      gap_q             <= '0;
      cycles_q          <= '0;
      stopped_q         <= 1'b0;
      converged_q       <= 1'b0;
      aborted_q         <= 1'b0;
      fault_q           <= 1'b0;
      iterations_q      <= '0;
    end else begin
      state_q <= state_d;

      // job in hand, with its profile a cycle after the start
      start_q <= start;
      if (start_q) begin
        cap_q <= start_cap;
      end
      if (start) begin
        active_q <= 1'b1;
        bank_q   <= ctrl_decode_bank;
      end else if (state_q[DEC_DONE] && !illegal) begin
        active_q <= 1'b0;
      end

      // column and iteration counters
      if (start) begin
        column_q    <= '0;
        iteration_q <= '0;
        gap_q       <= '0;
      end else if (state_q[DEC_SYNDROME] && !illegal) begin
        column_q <= last_column ? '0 : column_q + 1'b1;
        if (last_column) begin
          iteration_q <= ITER_W'(1);
        end
      end else if (state_q[DEC_GAP] && !illegal) begin
        gap_q <= gap_q + 1'b1;
      end else if (issue.valid && !issue.syndrome) begin
        column_q <= last_column ? '0 : column_q + 1'b1;
        if (last_column) begin
          iteration_q <= iteration_q + 1'b1;
        end
      end

      if (start) begin
        cycles_q <= '0;
      end else if (active_q && (cycles_q != '1)) begin
        cycles_q <= cycles_q + 1'b1;
      end

      // outcome
      if (start) begin
        stopped_q    <= 1'b0;
        converged_q  <= 1'b0;
        aborted_q    <= 1'b0;
        fault_q      <= 1'b0;
        iterations_q <= '0;
      end else begin
        if (zero_hit) begin
          stopped_q    <= 1'b1;
          converged_q  <= 1'b1;
          iterations_q <= done_tag.syndrome ? '0 : done_tag.iteration;
        end else if (cap_hit) begin
          stopped_q    <= 1'b1;
          iterations_q <= cap_q;
        end
        if (ctrl_decode_abort && active_q && !state_q[DEC_DONE]) begin
          aborted_q <= 1'b1;
        end
        if (illegal && active_q) begin
          fault_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      theta_q <= ctrl_decode_profile.theta;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_ctrl_done_valid <= 1'b0;
    end else begin
      decode_ctrl_done_valid <= state_q[DEC_DONE] && !illegal;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q[DEC_DONE]) begin
      decode_ctrl_outcome.converged  <= converged_q && !aborted_q && !fault_q;
      decode_ctrl_outcome.aborted    <= aborted_q && !fault_q;
      decode_ctrl_outcome.fault      <= fault_q;
      decode_ctrl_outcome.iterations <= iterations_q;
      decode_ctrl_outcome.cycles     <= cycles_q + 1'b1;
    end
  end

  assign decode_ctrl_idle = state_q[DEC_IDLE] && !illegal && !decode_ctrl_done_valid;
  assign decode_ctrl_active = active_q;
  assign decode_ctrl_bank = bank_q;
  assign decode_ctrl_illegal = illegal;
  assign decode_ctrl_issue = issue;

  assign decode_walk_column = column_q;
  assign decode_bank_rd_valid = issue.valid;
  assign decode_bank_rd_column = column_q;

  // Flips of the columns after the stop column never reach x.
  assign decode_bank_wr_valid = done_tag.valid && !done_tag.syndrome && !stopped_q && active_q;
  assign decode_bank_wr_column = done_tag.column;
  assign decode_bank_wr_data = done_x;

endmodule

// =============================================================================
// tb_common_cells.sv : reset synchronizer and FSM state checker
// =============================================================================

module tb_common_cells;

  localparam int STATE_W = 5;
  localparam int WATCHDOG_CYCLES = 1000;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  logic [STATE_W-1:0] state;
  logic illegal;

  lsh_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  lsh_fsm_check #(
      .WIDTH(STATE_W)
  ) u_fsm_check (
      .state  (state),
      .illegal(illegal)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic expect_reset(logic expected, string where);
    if (rst_n_out !== expected) begin
      $error("reset output %b, expected %b %s", rst_n_out, expected, where);
      $fatal(1, "reset synchronizer");
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int ones;
    rst_n_in = 1'b0;
    state = '0;
    #1;
    expect_reset(1'b0, "at start");

    // every state value against a count of its set bits
    for (int value = 0; value < (1 << STATE_W); value++) begin
      state = STATE_W'(value);
      #1;
      ones = $countones(state);
      if (illegal !== (ones != 1)) begin
        $error("state %b: illegal %b", state, illegal);
        $fatal(1, "FSM checker");
      end
    end

    // release on the second rising edge, then an assert between edges
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      rst_n_in = 1'b1;
      @(posedge clk);
      #1;
      expect_reset(1'b0, "after one edge");
      @(posedge clk);
      #1;
      expect_reset(1'b1, "after two edges");
      repeat (round + 1) @(posedge clk);
      #2;
      rst_n_in = 1'b0;
      #1;
      expect_reset(1'b0, "right after the assert");
      @(posedge clk);
      #1;
      expect_reset(1'b0, "while asserted");
    end

    // a pulse shorter than a cycle still resets
    @(negedge clk);
    rst_n_in = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    expect_reset(1'b1, "before the pulse");
    #1;
    rst_n_in = 1'b0;
    #1;
    rst_n_in = 1'b1;
    #1;
    expect_reset(1'b0, "after a short pulse");
    @(posedge clk);
    #1;
    expect_reset(1'b0, "one edge after a short pulse");
    @(posedge clk);
    #1;
    expect_reset(1'b1, "two edges after a short pulse");

    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule

// =============================================================================
// tb_fifo_dup.sv : duplicated-pointer FIFO under traffic and upsets
// =============================================================================

module tb_fifo_dup;

  localparam int NUM_HARNESSES = 3;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic [31:0] seed;
  logic start;
  logic [NUM_HARNESSES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // power-of-two depth on flops
  fifo_dup_harness #(
      .DEPTH (16),
      .WIDTH (32),
      .CYCLES(4000)
  ) u_small (
      .clk  (clk),
      .seed (seed ^ 32'h1357_9bdf),
      .start(start),
      .done (done[0])
  );

  // depth that is not a power of two
  fifo_dup_harness #(
      .DEPTH (12),
      .WIDTH (8),
      .CYCLES(4000)
  ) u_odd (
      .clk  (clk),
      .seed (seed ^ 32'h2468_ace0),
      .start(start),
      .done (done[1])
  );

  // register-file tiles
  fifo_dup_harness #(
      .DEPTH (256),
      .WIDTH (40),
      .CYCLES(6000)
  ) u_macro (
      .clk  (clk),
      .seed (seed ^ 32'h0f1e_2d3c),
      .start(start),
      .done (done[2])
  );

  initial begin
    int unsigned seed_arg;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed_arg)) begin
      seed_arg = 1;
    end
    seed  = 32'h9e37_79b9 * (seed_arg + 1);
    start = 1'b1;
    wait (&done);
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

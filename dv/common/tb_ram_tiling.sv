// =============================================================================
// tb_ram_tiling.sv : RAM wrappers over every tiling case
// =============================================================================

module tb_ram_tiling;

  localparam int NUM_HARNESSES = 17;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CYCLES = 3000;

  // tile kinds of lsh_ram_1rw
  localparam int KIND_FLOPS = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_256X32 = 3;
  localparam int KIND_256X34 = 4;
  localparam int KIND_128X64 = 5;
  localparam int KIND_64X21 = 6;
  localparam int KIND_64X25 = 7;
  localparam int KIND_64X28 = 8;

  // tile kinds of lsh_ram_1r1w
  localparam int KIND_RF_FLOPS = 0;
  localparam int KIND_RF_128X64 = 1;
  localparam int KIND_RF_64X64 = 2;
  localparam int KIND_RF_32X46 = 3;

  logic clk;
  logic [31:0] seed;
  logic start;
  logic [NUM_HARNESSES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // flops
  ram_1rw_harness #(
      .DEPTH        (64),
      .WIDTH        (32),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_FLOPS)
  ) u_1rw_64x32 (
      .clk  (clk),
      .seed (seed ^ 32'h01000193),
      .start(start),
      .done (done[0])
  );

  // 64 x 21 tiles, partial rows and columns
  ram_1rw_harness #(
      .DEPTH        (300),
      .WIDTH        (40),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_64X21)
  ) u_1rw_300x40 (
      .clk  (clk),
      .seed (seed ^ 32'h02000326),
      .start(start),
      .done (done[1])
  );

  // 256 x 256 tiles, partial last row
  ram_1rw_harness #(
      .DEPTH        (600),
      .WIDTH        (256),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_256X256)
  ) u_1rw_600x256 (
      .clk  (clk),
      .seed (seed ^ 32'h030004b9),
      .start(start),
      .done (done[2])
  );

  // one 2048 x 39 tile, partly used
  ram_1rw_harness #(
      .DEPTH        (2000),
      .WIDTH        (36),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_2048X39)
  ) u_1rw_2000x36 (
      .clk  (clk),
      .seed (seed ^ 32'h0400064c),
      .start(start),
      .done (done[3])
  );

  // one 256 x 34 tile, partly used
  ram_1rw_harness #(
      .DEPTH        (250),
      .WIDTH        (33),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_256X34)
  ) u_1rw_250x33 (
      .clk  (clk),
      .seed (seed ^ 32'h050007df),
      .start(start),
      .done (done[4])
  );

  // 64 x 25 tiles, partial last column
  ram_1rw_harness #(
      .DEPTH        (64),
      .WIDTH        (70),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_64X25)
  ) u_1rw_64x70 (
      .clk  (clk),
      .seed (seed ^ 32'h06000972),
      .start(start),
      .done (done[5])
  );

  // 64 x 28 tiles, partial last column
  ram_1rw_harness #(
      .DEPTH        (60),
      .WIDTH        (80),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_64X28)
  ) u_1rw_60x80 (
      .clk  (clk),
      .seed (seed ^ 32'h07000b05),
      .start(start),
      .done (done[6])
  );

  // 128 x 64 tiles, partial last row
  ram_1rw_harness #(
      .DEPTH        (200),
      .WIDTH        (60),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_128X64)
  ) u_1rw_200x60 (
      .clk  (clk),
      .seed (seed ^ 32'h08000c98),
      .start(start),
      .done (done[7])
  );

  // 256 x 32 tiles, partial last row
  ram_1rw_harness #(
      .DEPTH        (500),
      .WIDTH        (30),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_256X32)
  ) u_1rw_500x30 (
      .clk  (clk),
      .seed (seed ^ 32'h09000e2b),
      .start(start),
      .done (done[8])
  );

  // flops
  ram_1r1w_harness #(
      .DEPTH        (32),
      .WIDTH        (64),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_FLOPS)
  ) u_1r1w_32x64 (
      .clk  (clk),
      .seed (seed ^ 32'h0a000fbe),
      .start(start),
      .done (done[9])
  );

  // 128 x 64 tiles, partial last row and column
  ram_1r1w_harness #(
      .DEPTH        (300),
      .WIDTH        (100),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_128X64)
  ) u_1r1w_300x100 (
      .clk  (clk),
      .seed (seed ^ 32'h0b001151),
      .start(start),
      .done (done[10])
  );

  // one row of 32 tiles of 128 x 64
  ram_1r1w_harness #(
      .DEPTH        (74),
      .WIDTH        (2048),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_128X64)
  ) u_1r1w_74x2048 (
      .clk  (clk),
      .seed (seed ^ 32'h0c0012e4),
      .start(start),
      .done (done[11])
  );

  // 32 x 46 tiles, partial depth and last column
  ram_1r1w_harness #(
      .DEPTH        (20),
      .WIDTH        (300),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_32X46)
  ) u_1r1w_20x300 (
      .clk  (clk),
      .seed (seed ^ 32'h0d001477),
      .start(start),
      .done (done[12])
  );

  // 32 x 46 tiles filled to exactly half their depth
  ram_1r1w_harness #(
      .DEPTH        (16),
      .WIDTH        (260),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_32X46)
  ) u_1r1w_16x260 (
      .clk  (clk),
      .seed (seed ^ 32'h0e00160a),
      .start(start),
      .done (done[13])
  );

  // 64 x 64 tiles, partial depth and last column
  ram_1r1w_harness #(
      .DEPTH        (50),
      .WIDTH        (200),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_64X64)
  ) u_1r1w_50x200 (
      .clk  (clk),
      .seed (seed ^ 32'h0f00179d),
      .start(start),
      .done (done[14])
  );

  // 64 x 64 tiles by area, with 128 x 64 also filled to half its depth
  ram_1r1w_harness #(
      .DEPTH        (64),
      .WIDTH        (100),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_64X64)
  ) u_1r1w_64x100 (
      .clk  (clk),
      .seed (seed ^ 32'h10001930),
      .start(start),
      .done (done[15])
  );

  // 64 x 64 tiles by area, with two rows of 32 x 46 also allowed
  ram_1r1w_harness #(
      .DEPTH        (33),
      .WIDTH        (150),
      .CYCLES       (CYCLES),
      .EXPECTED_KIND(KIND_RF_64X64)
  ) u_1r1w_33x150 (
      .clk  (clk),
      .seed (seed ^ 32'h11001ac3),
      .start(start),
      .done (done[16])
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

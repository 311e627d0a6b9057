// =============================================================================
// ram_1r1w_harness.sv : random accesses to one two-port RAM shape
// =============================================================================

module ram_1r1w_harness #(
    parameter int DEPTH         = 128,
    parameter int WIDTH         = 64,
    parameter int CYCLES        = 3000,
    parameter int EXPECTED_KIND = 0
) (
    input  logic        clk,
    input  logic [31:0] seed,
    input  logic        start,
    output logic        done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int HOT_ADDRS = 24;

  // Kinds in the wrapper's numbering: flops, 128 x 64, 64 x 64, 32 x 46
  localparam int KIND_FLOPS = 0;
  localparam int KIND_128X64 = 1;
  localparam int KIND_64X64 = 2;
  localparam int KIND_32X46 = 3;

  localparam int TILE_DEPTH = (EXPECTED_KIND == KIND_128X64) ? 128 :
                              (EXPECTED_KIND == KIND_64X64) ? 64 :
                              (EXPECTED_KIND == KIND_32X46) ? 32 : DEPTH;
  localparam int TILE_WIDTH = (EXPECTED_KIND == KIND_32X46) ? 46 :
                              (EXPECTED_KIND == KIND_FLOPS) ? WIDTH : 64;
  localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  lsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  // ===========================================================================
  // Reference array
  // ===========================================================================

  logic [WIDTH-1:0] model_mem[DEPTH];
  bit model_written[DEPTH];
  logic [WIDTH-1:0] expected_rdata;
  bit expected_known;
  int hot_addr[HOT_ADDRS];
  logic [31:0] random_state;
  int reads_checked;
  int collisions;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % limit);
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] data;
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        word = next_random();
      end
      data[i] = word[i%32];
    end
    return data;
  endfunction

  // half the accesses go to a few addresses, tile edges among them
  function automatic int random_addr();
    if (random_below(2) == 0) begin
      return random_below(DEPTH);
    end
    return hot_addr[random_below(HOT_ADDRS)];
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done = 1'b0;
    ren = 1'b0;
    raddr = '0;
    wen = 1'b0;
    waddr = '0;
    wdata = '0;
    expected_known = 1'b0;
    expected_rdata = '0;
    reads_checked = 0;
    collisions = 0;
    for (int i = 0; i < DEPTH; i++) begin
      model_written[i] = 1'b0;
    end
    wait (start);
    random_state = seed;

    if (dut.TILE_KIND != EXPECTED_KIND) begin
      $error("1R1W %0d x %0d: tile kind %0d, expected %0d", DEPTH, WIDTH, dut.TILE_KIND,
             EXPECTED_KIND);
      $fatal(1, "tile kind");
    end
    if ((EXPECTED_KIND != KIND_FLOPS) && ((dut.ROWS != TILE_ROWS) || (dut.COLS != TILE_COLS))) begin
      $error("1R1W %0d x %0d: %0d x %0d tiles, expected %0d x %0d", DEPTH, WIDTH, dut.ROWS,
             dut.COLS, TILE_ROWS, TILE_COLS);
      $fatal(1, "tile grid");
    end

    // tile edges: the first and last word of a row of tiles and their neighbours
    hot_addr[0] = 0;
    hot_addr[1] = DEPTH - 1;
    for (int i = 2; i < HOT_ADDRS; i++) begin
      hot_addr[i] = (i % 2 == 0) ? random_below(DEPTH) :
          ((TILE_DEPTH * random_below(TILE_ROWS) + random_below(3) - 1 + DEPTH) % DEPTH);
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // read data of the last read, held until the next one
      if (expected_known && (rdata !== expected_rdata)) begin
        $error("1R1W %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_rdata);
        $fatal(1, "read data");
      end
      reads_checked += int'(expected_known);

      ren   = random_below(100) < 70;
      wen   = random_below(100) < 70;
      raddr = ADDR_W'(random_addr());
      waddr = (random_below(4) == 0) ? raddr : ADDR_W'(random_addr());
      wdata = random_data();

      // a read meeting a write on its address returns the old word
      if (ren) begin
        expected_rdata = model_mem[raddr];
        expected_known = model_written[raddr];
        collisions += int'(wen && (waddr == raddr) && model_written[raddr]);
      end
      if (wen) begin
        model_mem[waddr] = wdata;
        model_written[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    ren = 1'b0;
    wen = 1'b0;
    if (collisions == 0) begin
      $error("1R1W %0d x %0d: no read met a write", DEPTH, WIDTH);
      $fatal(1, "collisions");
    end
    $display("1R1W %0d x %0d kind %0d: %0d reads checked, %0d on the written address", DEPTH,
             WIDTH, EXPECTED_KIND, reads_checked, collisions);
    done = 1'b1;
  end

endmodule

// =============================================================================
// ram_1rw_harness.sv : random accesses to one single-port RAM shape
// =============================================================================

module ram_1rw_harness #(
    parameter int DEPTH         = 256,
    parameter int WIDTH         = 32,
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  lsh_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_known = 1'b0;
    expected_rdata = '0;
    reads_checked = 0;
    for (int i = 0; i < DEPTH; i++) begin
      model_written[i] = 1'b0;
    end
    wait (start);
    random_state = seed;

    if (dut.TILE_KIND != EXPECTED_KIND) begin
      $error("1RW %0d x %0d: tile kind %0d, expected %0d", DEPTH, WIDTH, dut.TILE_KIND,
             EXPECTED_KIND);
      $fatal(1, "tile kind");
    end

    hot_addr[0] = 0;
    hot_addr[1] = DEPTH - 1;
    for (int i = 2; i < HOT_ADDRS; i++) begin
      hot_addr[i] = (i % 2 == 0) ? random_below(DEPTH) :
          ((64 * random_below((DEPTH + 63) / 64) + random_below(3) - 1 + DEPTH) % DEPTH);
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // read data of the last read, held until the next one
      if (expected_known && (rdata !== expected_rdata)) begin
        $error("1RW %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_rdata);
        $fatal(1, "read data");
      end
      reads_checked += int'(expected_known);

      en    = random_below(100) < 80;
      we    = random_below(2) == 0;
      addr  = ADDR_W'(random_addr());
      wdata = random_data();
      if (en && we) begin
        model_mem[addr] = wdata;
        model_written[addr] = 1'b1;
      end else if (en) begin
        expected_rdata = model_mem[addr];
        expected_known = model_written[addr];
      end
    end

    @(negedge clk);
    en = 1'b0;
    $display("1RW %0d x %0d kind %0d: %0d reads checked", DEPTH, WIDTH, EXPECTED_KIND,
             reads_checked);
    done = 1'b1;
  end

endmodule

// =============================================================================
// lsh_ram_1r1w.sv : one-read one-write RAM on flops or regfile tiles
// =============================================================================

module lsh_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  // Arrays up to 4,096 bits are flops, larger ones a grid of 128 x 64 tiles.
  localparam int FLOP_MAX_BITS = 4096;
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_W = COLS * TILE_WIDTH;

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (wen) begin
        mem_q[waddr] <= wdata;
      end
    end

    // a read of the word written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (ren) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_tiles

    logic [      PAD_W-1:0]            wdata_pad;
    logic [TILE_ADDR_W-1:0]            tile_raddr;
    logic [TILE_ADDR_W-1:0]            tile_waddr;
    logic [       ROWS-1:0]            row_ren;
    logic [       ROWS-1:0]            row_wen;
    /* verilator lint_off UNUSEDSIGNAL */
    // the padding bits of the last tile column are never read
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad  = PAD_W'(wdata);
    assign tile_raddr = TILE_ADDR_W'(raddr);
    assign tile_waddr = TILE_ADDR_W'(waddr);

    // row select and read mux
    if (ROWS == 1) begin : g_one_row

      assign row_ren = ren;
      assign row_wen = wen;
      assign rdata   = row_rdata[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int ROW_W = ADDR_W - TILE_ADDR_W;

      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_q;

      assign read_row  = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_en
        assign row_ren[r] = ren && (read_row == ROW_W'(r));
        assign row_wen[r] = wen && (write_row == ROW_W'(r));
      end

      always_ff @(posedge clk) begin
        if (ren) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];

    end

    // register-file tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col

        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren[r]),
            .raddr_in (tile_raddr),
            .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_wen[r]),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );

      end
    end

  end

endmodule

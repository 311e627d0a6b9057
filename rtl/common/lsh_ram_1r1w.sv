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

  localparam int FLOP_MAX_BITS = 4096;

  localparam int KIND_FLOPS = 0;
  localparam int KIND_128X64 = 1;
  localparam int KIND_64X64 = 2;
  localparam int KIND_32X46 = 3;
  localparam int NUM_KINDS = 4;

  function automatic int kind_depth(int kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      KIND_32X46:  return 32;
      default:     return DEPTH;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      KIND_32X46:  return 46;
      default:     return WIDTH;
    endcase
  endfunction

  // Footprints include a 2 um placement halo and are in 0.01 um^2.
  function automatic longint kind_area(int kind);
    case (kind)
      KIND_128X64: return 46474;
      KIND_64X64:  return 39552;
      KIND_32X46:  return 20966;
      default:     return 0;
    endcase
  endfunction

  function automatic int kind_rows(int kind);
    return (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
  endfunction

  function automatic int kind_tiles(int kind);
    return kind_rows(kind) * ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  // A kind qualifies only when the array fills at least half the depth of
  // its rows of tiles.
  function automatic bit kind_fits(int kind);
    return 2 * DEPTH >= kind_rows(kind) * kind_depth(kind);
  endfunction

  function automatic bit kind_better(int kind, int best);
    longint area;
    longint best_area;
    area      = longint'(kind_tiles(kind)) * kind_area(kind);
    best_area = longint'(kind_tiles(best)) * kind_area(best);
    return (area < best_area) || ((area == best_area) && (kind_tiles(kind) < kind_tiles(best)));
  endfunction

  // Small arrays stay in flops, and larger ones take the qualifying macro of
  // least area, halo included, then of fewest tiles. NUM_KINDS is returned
  // when no macro qualifies.
  function automatic int pick_kind();
    int best;
    best = KIND_FLOPS;
    if (DEPTH * WIDTH > FLOP_MAX_BITS) begin
      best = NUM_KINDS;
      for (int kind = KIND_128X64; kind < NUM_KINDS; kind++) begin
        if (kind_fits(kind) && ((best == NUM_KINDS) || kind_better(kind, best))) begin
          best = kind;
        end
      end
    end
    return best;
  endfunction

  localparam int TILE_KIND = pick_kind();
  localparam bit USE_FLOPS = (TILE_KIND == KIND_FLOPS);

  // The $error alone only warns in a simulator build run with -Wno-fatal, so
  // a missing module stops that build as well.
  if (TILE_KIND == NUM_KINDS) begin : g_depth_check
    $error(
        "lsh_ram_1r1w %0d x %0d: every regfile tiling leaves over half its depth unused",
        DEPTH,
        WIDTH
    );
    lsh_ram_1r1w_depth_refused u_refused ();
  end

  localparam int TILE_DEPTH = kind_depth(TILE_KIND);
  localparam int TILE_WIDTH = kind_width(TILE_KIND);
  localparam int TILE_ADDR_W = (TILE_DEPTH > 1) ? $clog2(TILE_DEPTH) : 1;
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

    // A read of the word written in the same cycle returns the old word.
    always_ff @(posedge clk) begin
      if (ren) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;

  end else if (TILE_KIND < NUM_KINDS) begin : g_tiles

    logic [      PAD_W-1:0]            wdata_pad;
    logic [TILE_ADDR_W-1:0]            tile_raddr;
    logic [TILE_ADDR_W-1:0]            tile_waddr;
    logic [       ROWS-1:0]            row_ren;
    logic [       ROWS-1:0]            row_wen;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding bits of the last tile column are never read.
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

        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (TILE_KIND)
          KIND_128X64: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          KIND_64X64: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren[r]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen[r]),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        endcase

      end
    end

  end

endmodule

// =============================================================================
// lsh_ram_1rw.sv : single-port RAM on flops or fakeram tiles
// =============================================================================

module lsh_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  localparam int FLOP_MAX_BITS = 4096;

  localparam int KIND_FLOPS = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_256X32 = 3;
  localparam int KIND_256X34 = 4;
  localparam int KIND_128X64 = 5;
  localparam int KIND_64X21 = 6;
  localparam int KIND_64X25 = 7;
  localparam int KIND_64X28 = 8;
  localparam int NUM_KINDS = 9;

  function automatic int kind_depth(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 2048;
      KIND_256X32:  return 256;
      KIND_256X34:  return 256;
      KIND_128X64:  return 128;
      KIND_64X21:   return 64;
      KIND_64X25:   return 64;
      KIND_64X28:   return 64;
      default:      return DEPTH;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 39;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_128X64:  return 64;
      KIND_64X21:   return 21;
      KIND_64X25:   return 25;
      KIND_64X28:   return 28;
      default:      return WIDTH;
    endcase
  endfunction

  // Footprints include a 2 um placement halo and are in 0.01 um^2.
  function automatic longint kind_area(int kind);
    case (kind)
      KIND_256X256: return 327800;
      KIND_2048X39: return 415070;
      KIND_256X32:  return 56856;
      KIND_256X34:  return 59478;
      KIND_128X64:  return 53043;
      KIND_64X21:   return 14455;
      KIND_64X25:   return 17110;
      KIND_64X28:   return 18630;
      default:      return 0;
    endcase
  endfunction

  function automatic longint kind_tiles(int kind);
    int rows;
    int cols;
    rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return longint'(rows) * longint'(cols);
  endfunction

  // Small arrays stay in flops. Larger ones take the macro whose tiles cover
  // the array in the least area, halo included, and then the fewest tiles.
  function automatic int pick_kind();
    int best;
    best = KIND_FLOPS;
    if (DEPTH * WIDTH > FLOP_MAX_BITS) begin
      best = KIND_256X256;
      for (int kind = KIND_256X256 + 1; kind < NUM_KINDS; kind++) begin
        if ((kind_tiles(
                kind
            ) * kind_area(
                kind
            ) < kind_tiles(
                best
            ) * kind_area(
                best
            )) || ((kind_tiles(
                kind
            ) * kind_area(
                kind
            ) == kind_tiles(
                best
            ) * kind_area(
                best
            )) && (kind_tiles(
                kind
            ) < kind_tiles(
                best
            )))) begin
          best = kind;
        end
      end
    end
    return best;
  endfunction

  localparam int TILE_KIND = pick_kind();
  localparam int TILE_DEPTH = kind_depth(TILE_KIND);
  localparam int TILE_WIDTH = kind_width(TILE_KIND);
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_W = COLS * TILE_WIDTH;

  // ===========================================================================
  // Depth rule
  // ===========================================================================

  // A macro array that fills less than half the depth of its tiles is
  // refused, because most of its macro area would sit unused. The Verilator
  // simulation build, run with -Wno-fatal, reports it as a warning only.
  if ((TILE_KIND != KIND_FLOPS) && (2 * DEPTH < ROWS * TILE_DEPTH)) begin : g_depth_rule
    $fatal(
        1,
        "lsh_ram_1rw: %0d words use less than half of %0d tile rows of %0d words",
        DEPTH,
        ROWS,
        TILE_DEPTH
    );
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (TILE_KIND == KIND_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_tiles

    logic [      PAD_W-1:0]            wdata_pad;
    logic [TILE_ADDR_W-1:0]            tile_addr;
    logic [       ROWS-1:0]            row_en;
    /* verilator lint_off UNUSEDSIGNAL */
    // The padding bits of the last tile column are never read.
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PAD_W'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);

    // row select and read mux
    if (ROWS == 1) begin : g_one_row

      assign row_en = en;
      assign rdata  = row_rdata[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int ROW_W = ADDR_W - TILE_ADDR_W;

      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] read_row_q;

      assign row = addr[ADDR_W-1:TILE_ADDR_W];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_en
        assign row_en[r] = en && (row == ROW_W'(r));
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row;
        end
      end

      // The mux has a zero entry for every row code past the last tile row,
      // so a row count that is not a power of two leaves no undefined input.
      localparam int ROW_CODES = 2 ** ROW_W;

      logic [ROW_CODES-1:0][PAD_W-1:0] row_rdata_padded;

      for (genvar r = 0; r < ROW_CODES; r++) begin : g_row_pad
        if (r < ROWS) begin : g_used
          assign row_rdata_padded[r] = row_rdata[r];
        end else begin : g_unused
          assign row_rdata_padded[r] = '0;
        end
      end

      assign rdata = row_rdata_padded[read_row_q][WIDTH-1:0];

    end

    // macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col

        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (TILE_KIND)
          KIND_256X256: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_2048X39: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_256X32: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_256X34: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_128X64: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_64X21: begin : g_macro
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          KIND_64X25: begin : g_macro
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_macro
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en[r]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase

      end
    end

  end

endmodule

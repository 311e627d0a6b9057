// =============================================================================
// lsh_fifo_dup.sv : RAM FIFO with duplicated pointers
// =============================================================================

module lsh_fifo_dup #(
    parameter  int DEPTH = 16,
    parameter  int WIDTH = 32,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic [CNT_W-1:0] count,
    output logic             ptr_repaired,
    output logic             ptr_fatal
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic              push;
  logic              pop;
  logic              empty;
  logic              full;
  logic [ADDR_W-1:0] wr_ptr;
  logic [ADDR_W-1:0] rd_ptr;
  logic [ADDR_W-1:0] head_addr;
  logic [ WIDTH-1:0] ram_rdata;
  logic              bypass_load;
  logic              bypass_sel_q;
  logic [ WIDTH-1:0] bypass_data_q;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assign push_ready = !full;
  assign pop_valid = !empty;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  lsh_dup_ptrs #(
      .DEPTH(DEPTH)
  ) u_ptrs (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .pop         (pop),
      .wr_ptr      (wr_ptr),
      .rd_ptr      (rd_ptr),
      .count       (count),
      .empty       (empty),
      .full        (full),
      .ptr_repaired(ptr_repaired),
      .ptr_fatal   (ptr_fatal)
  );

  // ===========================================================================
  // Storage and head
  // ===========================================================================

  // Next head address
  always_comb begin
    head_addr = rd_ptr;
    if (pop) begin
      head_addr = (rd_ptr == LAST_ADDR) ? '0 : rd_ptr + 1'b1;
    end
  end

  // The RAM is read only when the head moves and holds its read data otherwise.
  lsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (pop),
      .raddr(head_addr),
      .rdata(ram_rdata),
      .wen  (push),
      .waddr(wr_ptr),
      .wdata(push_data)
  );

  // A push into the next head slot cannot be read back in time, because the
  // RAM returns the old word, so the head is taken from the bypass register.
  assign bypass_load = push && (wr_ptr == head_addr);

  always_ff @(posedge clk) begin
    if (bypass_load) begin
      bypass_data_q <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_sel_q <= 1'b0;
    end else if (bypass_load || pop) begin
      bypass_sel_q <= bypass_load;
    end
  end

  assign pop_data = bypass_sel_q ? bypass_data_q : ram_rdata;

endmodule

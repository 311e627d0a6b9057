// =============================================================================
// lsh_dec_records.sv : check-record RAM, write-back and read-ahead
// =============================================================================

module lsh_dec_records
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    input logic ctrl_dp_flush,

    input logic lock_dp_pair_valid,
    input logic lock_dp_pair_first,

    input logic                       cnu_rec_wen,
    input logic         [LAYER_W-1:0] cnu_rec_waddr,
    input lsh_dec_rec_t [  LANES-1:0] cnu_rec_wdata,

    output logic                     dp_lock_rec_ready,
    output lsh_dec_rec_t [LANES-1:0] records_dp_next
);

  localparam int WordW = (LANES / REC_WORDS) * REC_W;
  localparam int Depth = BASE_ROWS * REC_WORDS;
  localparam int AddrW = $clog2(Depth);
  localparam int IssueW = REC_WORD_SEL_W + 1;

  if (LANES % REC_WORDS != 0) begin : g_lanes_check
    $error("lsh_dec_records: %0d lanes do not split into %0d words", LANES, REC_WORDS);
  end

  // ===========================================================================
  // Record write, one word per cycle
  // ===========================================================================

  // The finalized record stays in the check-node stage for at least
  // REC_WORDS cycles, because the interlock holds the next layer's last pair
  // until this layer's write-back has begun.

  logic                                 write_busy_q;
  logic [REC_WORD_SEL_W-1:0]            write_word_q;
  logic                                 ram_wen;
  logic [REC_WORD_SEL_W-1:0]            write_word;
  logic [         AddrW-1:0]            ram_waddr;
  logic [     REC_WORDS-1:0][WordW-1:0] write_words;
  logic [         WordW-1:0]            ram_wdata;

  always_comb begin
    write_words = cnu_rec_wdata;
    ram_wen     = cnu_rec_wen || write_busy_q;
    write_word  = cnu_rec_wen ? '0 : write_word_q;
    ram_waddr   = {cnu_rec_waddr, write_word};
    ram_wdata   = write_words[write_word];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= 1'b0;
      write_word_q <= '0;
    end else if (ctrl_dp_flush) begin
      write_busy_q <= 1'b0;
      write_word_q <= '0;
    end else if (ram_wen) begin
      write_busy_q <= (write_word != REC_WORD_SEL_W'(REC_WORDS - 1));
      write_word_q <= write_word + REC_WORD_SEL_W'(1);
    end
  end

  // ===========================================================================
  // Read-ahead of the next layer
  // ===========================================================================

  // The buffer holds the layer after the last released first pair, and is
  // filled from the RAM only past the first iteration. A read of the layer
  // being written waits for the write to finish.

  logic [       LAYER_W-1:0] next_layer_q;
  logic                      next_old_q;
  logic [        IssueW-1:0] issued_q;
  logic                      capture_q;
  logic [REC_WORD_SEL_W-1:0] capture_word_q;
  logic                      ready_q;
  logic                      advance;
  logic                      advance_old;
  logic                      write_clash;
  logic                      ram_ren;
  logic [         AddrW-1:0] ram_raddr;
  logic [         WordW-1:0] ram_rdata;

  always_comb begin
    advance     = lock_dp_pair_valid && lock_dp_pair_first && !ctrl_dp_flush;
    advance_old = next_old_q || (next_layer_q == LAYER_W'(BASE_ROWS - 1));
    write_clash = ram_wen && (cnu_rec_waddr == next_layer_q);
    ram_ren     = next_old_q && (issued_q != IssueW'(REC_WORDS)) && !write_clash && !ctrl_dp_flush;
    ram_raddr   = {next_layer_q, issued_q[REC_WORD_SEL_W-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_layer_q   <= '0;
      next_old_q     <= 1'b0;
      issued_q       <= '0;
      capture_q      <= 1'b0;
      capture_word_q <= '0;
      ready_q        <= 1'b1;
    end else if (ctrl_dp_flush) begin
      next_layer_q   <= '0;
      next_old_q     <= 1'b0;
      issued_q       <= '0;
      capture_q      <= 1'b0;
      capture_word_q <= '0;
      ready_q        <= 1'b1;
    end else begin
      capture_q      <= ram_ren;
      capture_word_q <= issued_q[REC_WORD_SEL_W-1:0];
      if (advance) begin
        next_layer_q <= (next_layer_q == LAYER_W'(BASE_ROWS - 1)) ? '0 : next_layer_q + LAYER_W'(1);
        next_old_q <= advance_old;
        issued_q <= '0;
        ready_q <= !advance_old;
      end else begin
        if (ram_ren) begin
          issued_q <= issued_q + IssueW'(1);
        end
        if (capture_q && (capture_word_q == REC_WORD_SEL_W'(REC_WORDS - 1))) begin
          ready_q <= 1'b1;
        end
      end
    end
  end

  lsh_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(WordW)
  ) u_rec_ram (
      .clk  (clk),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  logic [REC_WORDS-1:0][WordW-1:0] next_words_q;

  always_ff @(posedge clk) begin
    if (capture_q) begin
      next_words_q[capture_word_q] <= ram_rdata;
    end
  end

  assign dp_lock_rec_ready = ready_q;
  assign records_dp_next   = next_words_q;

endmodule

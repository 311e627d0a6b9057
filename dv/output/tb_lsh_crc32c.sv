// =============================================================================
// tb_lsh_crc32c.sv : CRC-32C pipeline against a bitwise reference
// =============================================================================

module tb_lsh_crc32c;
  import lsh_pkg::*;
  import lsh_output_pkg::*;

  localparam int CODEWORDS = 60;
  localparam int INFO_BYTES = DATA_BEATS * BEAT_BYTES;
  localparam int CRC_BYTES = CRC_W / 8;
  localparam int WATCHDOG_CYCLES = 100000;

  // ===========================================================================
  // Clock, reset and the pipeline
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic              beat_valid;
  logic              beat_first;
  logic              beat_last;
  logic              beat_adjust;
  logic [DATA_W-1:0] beat_data;
  logic              check_valid;
  logic              check_match;
  logic [ CRC_W-1:0] check_crc;

  lsh_crc32c u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat_first (beat_first),
      .beat_last  (beat_last),
      .beat_adjust(beat_adjust),
      .beat_data  (beat_data),
      .check_valid(check_valid),
      .check_match(check_match),
      .check_crc  (check_crc)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // bitwise reflected CRC-32C, one byte at a time
  function automatic logic [31:0] ref_crc(input logic [7:0] bytes[], input int length);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc = crc ^ {24'h0, bytes[i]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // ===========================================================================
  // Expected results
  // ===========================================================================

  logic [31:0] expect_crc  [$];
  logic        expect_match[$];
  int          checked = 0;
  int          cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", cycle);
      $fatal(1, "hang");
    end
  end

  always @(posedge clk) begin
    if (rst_n && check_valid) begin
      if (expect_crc.size() == 0) begin
        $error("result with no codeword outstanding");
        $fatal(1, "unexpected result");
      end
      if (check_crc !== expect_crc[0] || check_match !== expect_match[0]) begin
        $error("codeword %0d: crc %08h match %0b, expected %08h match %0b", checked, check_crc,
               check_match, expect_crc[0], expect_match[0]);
        $fatal(1, "CRC mismatch");
      end
      void'(expect_crc.pop_front());
      void'(expect_match.pop_front());
      checked++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic [ 7:0] info          [];
  logic [31:0] zero_part_crc;
  bit          part_adjust;

  task automatic drive_codeword(input int gap_percent, input int stop_after);
    for (int c = 0; c < DATA_BEATS; c++) begin
      while (($urandom % 100) < gap_percent) begin
        beat_valid <= 1'b0;
        @(posedge clk);
      end
      if (c == stop_after) begin
        beat_valid <= 1'b0;
        return;
      end
      beat_valid  <= 1'b1;
      beat_first  <= (c == 0);
      beat_last   <= (c == DATA_BEATS - 1);
      beat_adjust <= part_adjust;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        beat_data[8*b+:8] <= info[c*BEAT_BYTES+b];
      end
      @(posedge clk);
    end
  endtask

  // An adjusted part is checked against its CRC plus that of a zero part.
  // Its stored field either carries that sum or the plain CRC.
  task automatic make_codeword(input int pattern, input bit corrupt, input bit adjust,
                               input bit stored_adjusted);
    logic [31:0] crc;
    logic [31:0] offset;
    info = new[INFO_BYTES];
    for (int i = 0; i < INFO_BYTES - CRC_BYTES; i++) begin
      case (pattern)
        0: info[i] = 8'h00;
        1: info[i] = 8'hFF;
        default: info[i] = 8'($urandom);
      endcase
    end
    crc = ref_crc(info, INFO_BYTES - CRC_BYTES) ^ (stored_adjusted ? zero_part_crc : '0);
    for (int i = 0; i < CRC_BYTES; i++) begin
      info[INFO_BYTES-CRC_BYTES+i] = crc[8*i+:8];
    end
    if (corrupt) begin
      int bit_index;
      bit_index = $urandom % (INFO_BYTES * 8);
      info[bit_index/8][bit_index%8] = !info[bit_index/8][bit_index%8];
    end
    crc = ref_crc(info, INFO_BYTES - CRC_BYTES);
    offset = adjust ? zero_part_crc : '0;
    part_adjust = adjust;
    expect_crc.push_back(crc);
    expect_match.push_back(
        (crc ^ offset) == {info[INFO_BYTES-1], info[INFO_BYTES-2],
                                              info[INFO_BYTES-3], info[INFO_BYTES-4]});
  endtask

  initial begin
    logic [7:0] check_string[];
    int seed;
    int mismatches;
    int adjusted;

    // a falling edge at time zero, so the asynchronous reset acts in every simulator
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    // reference known answer
    check_string = new[9];
    foreach (check_string[i]) check_string[i] = 8'h31 + 8'(i);
    if (ref_crc(check_string, 9) !== 32'hE306_9283) begin
      $error("reference CRC of 123456789 is %08h", ref_crc(check_string, 9));
      $fatal(1, "reference broken");
    end

    // CRC of a zero part, from the reference
    info = new[INFO_BYTES - CRC_BYTES];
    foreach (info[i]) info[i] = 8'h00;
    zero_part_crc = ref_crc(info, INFO_BYTES - CRC_BYTES);

    beat_valid = 1'b0;
    beat_first = 1'b0;
    beat_last = 1'b0;
    beat_adjust = 1'b0;
    beat_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // fixed patterns, then random ones back to back and with gaps, a quarter
    // of them adjusted
    mismatches = 0;
    adjusted   = 0;
    for (int n = 0; n < CODEWORDS; n++) begin
      bit corrupt;
      bit adjust;
      bit stored_adjusted;
      corrupt = (n >= 4) && (($urandom % 3) == 0);
      adjust = (n >= 4) && (($urandom % 4) == 0);
      stored_adjusted = adjust ? (($urandom % 4) != 0) : (($urandom % 8) == 0);
      make_codeword((n < 2) ? n : 2, corrupt || (n == 3), adjust, stored_adjusted);
      if (adjust && expect_match[expect_match.size()-1]) adjusted++;
      if (!expect_match[expect_match.size()-1]) mismatches++;
      drive_codeword((n % 3 == 0) ? 0 : 30, -1);
    end

    // reset in mid codeword, then a clean codeword
    make_codeword(2, 1'b0, 1'b0, 1'b0);
    void'(expect_crc.pop_back());
    void'(expect_match.pop_back());
    drive_codeword(0, 70);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    make_codeword(2, 1'b0, 1'b0, 1'b0);
    drive_codeword(0, -1);

    beat_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (expect_crc.size() != 0 || checked != CODEWORDS + 1) begin
      $error("%0d results checked, %0d still expected", checked, expect_crc.size());
      $fatal(1, "missing results");
    end
    if (zero_part_crc !== CRC_ZERO_PART) begin
      $error("CRC of a zero part is %08h", zero_part_crc);
      $fatal(1, "zero part");
    end
    if (adjusted == 0) $fatal(1, "no adjusted part matched");
    $display("checked %0d codewords, %0d with a mismatch, %0d adjusted matches", checked,
             mismatches, adjusted);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// lsh_crc32c.sv : pipelined CRC-32C check of one information part
// =============================================================================

module lsh_crc32c
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              beat_valid,
    input  logic              beat_first,
    input  logic              beat_last,
    input  logic              beat_adjust,
    input  logic [DATA_W-1:0] beat_data,
    output logic              check_valid,
    output logic              check_match,
    output logic [ CRC_W-1:0] check_crc
);

  localparam int CHUNKS = DATA_W / CRC_W;
  localparam int HEAD_W = DATA_W - CRC_W;

  // ===========================================================================
  // Update matrices
  // ===========================================================================

  // One step of the reflected shift register with no input bit.
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC_POLY : '0);
  endfunction

  // Row o is the set of beat bits that reach CRC bit o after one beat. Bit j
  // enters as the polynomial at step j and then shifts for the rest of the beat.
  function automatic logic [CRC_W-1:0][DATA_W-1:0] data_matrix();
    logic [CRC_W-1:0][DATA_W-1:0] matrix;
    logic [CRC_W-1:0] column;
    column = CRC_POLY;
    for (int j = DATA_W - 1; j >= 0; j--) begin
      for (int o = 0; o < CRC_W; o++) begin
        matrix[o][j] = column[o];
      end
      column = crc_step(column);
    end
    return matrix;
  endfunction

  // Row o is the set of state bits that reach CRC bit o after one beat.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_matrix();
    logic [CRC_W-1:0][CRC_W-1:0] matrix;
    logic [CRC_W-1:0] column;
    for (int i = 0; i < CRC_W; i++) begin
      column = CRC_W'(1) << i;
      for (int step = 0; step < DATA_W; step++) begin
        column = crc_step(column);
      end
      for (int o = 0; o < CRC_W; o++) begin
        matrix[o][i] = column[o];
      end
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][DATA_W-1:0] DATA_MATRIX = data_matrix();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_MATRIX = state_matrix();

  // ===========================================================================
  // Stage 1: beat shift
  // ===========================================================================

  // The message is fed 32 bits late so that the stored CRC, the top word of
  // the last beat, falls out of the final beat. The leading zero word leaves a
  // zero state unchanged, and the preset is applied by inverting the first
  // message word, which is the same as starting from CRC_INIT.
  logic [CRC_W-1:0] carry_q;
  logic [DATA_W-1:0] shifted_s1;
  logic [CRC_W-1:0] stored_s1;
  logic adjust_s1;
  logic valid_s1;
  logic first_s1;
  logic last_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= beat_valid;
      first_s1 <= beat_valid && beat_first;
      last_s1  <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      carry_q   <= beat_data[DATA_W-1-:CRC_W];
      stored_s1 <= beat_data[DATA_W-1-:CRC_W];
      adjust_s1 <= beat_adjust;
      if (beat_first) begin
        shifted_s1 <= {beat_data[HEAD_W-1:0] ^ HEAD_W'(CRC_INIT), CRC_W'(0)};
      end else begin
        shifted_s1 <= {beat_data[HEAD_W-1:0], carry_q};
      end
    end
  end

  // ===========================================================================
  // Stage 2: partial products per word
  // ===========================================================================

  logic [CHUNKS-1:0][CRC_W-1:0] partial_s2;
  logic [CRC_W-1:0] stored_s2;
  logic adjust_s2;
  logic valid_s2;
  logic first_s2;
  logic last_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      stored_s2 <= stored_s1;
      adjust_s2 <= adjust_s1;
      for (int k = 0; k < CHUNKS; k++) begin
        for (int o = 0; o < CRC_W; o++) begin
          partial_s2[k][o] <= ^(shifted_s1[k*CRC_W+:CRC_W] & DATA_MATRIX[o][k*CRC_W+:CRC_W]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: state update
  // ===========================================================================

  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] state_term;
  logic [CRC_W-1:0] crc_s3;
  logic [CRC_W-1:0] stored_s3;
  logic adjust_s3;
  logic done_s3;

  always_comb begin
    data_term = '0;
    for (int k = 0; k < CHUNKS; k++) begin
      data_term = data_term ^ partial_s2[k];
    end
    for (int o = 0; o < CRC_W; o++) begin
      state_term[o] = ^(crc_s3 & STATE_MATRIX[o]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s3 <= 1'b0;
    end else begin
      done_s3 <= valid_s2 && last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      crc_s3 <= first_s2 ? data_term : state_term ^ data_term;
    end
    if (valid_s2 && last_s2) begin
      stored_s3 <= stored_s2;
      adjust_s3 <= adjust_s2;
    end
  end

  // ===========================================================================
  // Stage 4: compare
  // ===========================================================================

  logic valid_s4;
  logic match_s4;
  logic [CRC_W-1:0] crc_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= done_s3;
    end
  end

  // An adjusted part is compared after the CRC of a zero part is added
  always_ff @(posedge clk) begin
    if (done_s3) begin
      crc_s4   <= crc_s3 ^ CRC_XOROUT;
      match_s4 <= (crc_s3 ^ CRC_XOROUT ^ (adjust_s3 ? CRC_ZERO_PART : '0)) == stored_s3;
    end
  end

  assign check_valid = valid_s4;
  assign check_match = match_s4;
  assign check_crc   = crc_s4;

endmodule

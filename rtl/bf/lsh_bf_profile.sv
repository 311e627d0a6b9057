// =============================================================================
// lsh_bf_profile.sv : first-pass profile tables of both banks
// =============================================================================

module lsh_bf_profile
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,

    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,

    input  logic                            ctrl_profile_bank,
    input  logic            [PROFILE_W-1:0] ctrl_profile_index,
    output lsh_bf_profile_t                 profile_ctrl_entry
);

  localparam int NUM_BANKS = 2;
  localparam int WORD_W = $clog2(FP_PROFILE_WORDS);
  localparam int THETA_WORDS = MAX_ITER / THETA_FIELDS;

  logic                            write_profile;
  logic          [  PROFILE_W-1:0] write_index;
  logic          [     WORD_W-1:0] write_word;
  logic          [CAP_FIELD_W-1:0] cap_q         [NUM_BANKS][NUM_PROFILES];
  lsh_bf_theta_t                   theta_q       [NUM_BANKS][NUM_PROFILES];

  assign write_profile = regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_FP_PROFILE);
  assign write_word = regs_all_tbl_wr.index[WORD_W-1:0];
  assign write_index = regs_all_tbl_wr.index[WORD_W+:PROFILE_W];

  // Contents are not reset, as in the register map.
  always_ff @(posedge clk) begin
    if (write_profile) begin
      if (write_word == '0) begin
        cap_q[regs_all_tbl_wr.bank][write_index] <= regs_all_tbl_wr.data[CAP_FIELD_W-1:0];
      end
      for (int w = 0; w < THETA_WORDS; w++) begin
        if (int'(write_word) == w + 1) begin
          for (int k = 0; k < THETA_FIELDS; k++) begin
            theta_q[regs_all_tbl_wr.bank][write_index][w*THETA_FIELDS+k] <=
                regs_all_tbl_wr.data[k*THETA_STRIDE+:THETA_W];
          end
        end
      end
    end
  end

  assign profile_ctrl_entry.cap   = cap_q[ctrl_profile_bank][ctrl_profile_index];
  assign profile_ctrl_entry.theta = theta_q[ctrl_profile_bank][ctrl_profile_index];

endmodule

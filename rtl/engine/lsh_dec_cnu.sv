// =============================================================================
// lsh_dec_cnu.sv : variable-to-check values, check nodes, finalize
// =============================================================================

module lsh_dec_cnu
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z,
    localparam int LaneCountW = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic ctrl_dp_flush,

    input logic                                 q_valid,
    input lsh_dec_pair_t                        q_pair,
    input logic          [LANES-1:0][APP_W-1:0] q_app_a,
    input logic          [LANES-1:0][APP_W-1:0] q_app_b,
    input lsh_dec_rec_t  [LANES-1:0]            q_rec_old,
    input logic          [LANES-1:0]            q_qsign_a,
    input logic          [LANES-1:0]            q_qsign_b,

    input logic [  NORM_W-1:0] ctrl_dp_norm,
    input logic [OFFSET_W-1:0] ctrl_dp_offset,

    output logic                                    cnu_update_push_valid,
    output lsh_dec_wr_pair_t                        cnu_update_push_pair,
    output logic             [LANES-1:0][APP_W-1:0] cnu_update_push_q_a,
    output logic             [LANES-1:0][APP_W-1:0] cnu_update_push_q_b,
    output logic             [LANES-1:0]            cnu_update_push_read_sign_a,
    output logic             [LANES-1:0]            cnu_update_push_read_sign_b,

    output logic               cnu_qsign_wen,
    output logic [ PAIR_W-1:0] cnu_qsign_waddr,
    output logic [2*LANES-1:0] cnu_qsign_wdata,

    output logic                       cnu_rec_wen,
    output logic         [LAYER_W-1:0] cnu_rec_waddr,
    output lsh_dec_rec_t [  LANES-1:0] cnu_rec_wdata,

    output logic           cnu_update_layer_valid,
    output lsh_dec_layer_t cnu_update_layer,

    output logic           dp_ctrl_unsat_valid,
    output lsh_dec_unsat_t dp_ctrl_unsat
);

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  function automatic logic [APP_W-1:0] sat_app(input logic signed [APP_W:0] value);
    if (value > (APP_W + 1)'(APP_MAX)) begin
      return APP_W'(APP_MAX);
    end else if (value < -(APP_W + 1)'(APP_MAX)) begin
      return APP_W'(-APP_MAX);
    end
    return value[APP_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic [APP_W-1:0] value);
    logic [MAG_W-1:0] negated;
    negated = -value[MAG_W-1:0];
    return value[APP_W-1] ? negated : value[MAG_W-1:0];
  endfunction

  // Q = sat(a - R_old), R_old rebuilt from the stored record and Q sign
  function automatic logic [APP_W-1:0] q_value(input logic [APP_W-1:0] app, input logic fresh,
                                               input lsh_dec_rec_t rec, input logic [POS_W-1:0] pos,
                                               input logic qsign_old);
    logic [MAG_W-1:0] mag;
    logic signed [APP_W:0] wide_app;
    logic signed [APP_W:0] wide_mag;
    if (fresh) begin
      return app;
    end
    mag = (pos == rec.index) ? rec.min2 : rec.min1;
    wide_app = (APP_W + 1)'(signed'(app));
    wide_mag = (APP_W + 1)'(mag);
    return sat_app((rec.sign ^ qsign_old) ? wide_app + wide_mag : wide_app - wide_mag);
  endfunction

  // Two inputs per cycle, ties to the lowest position
  function automatic lsh_dec_rec_t cnu_merge(
      input lsh_dec_rec_t acc, input logic valid_a, input logic [APP_W-1:0] q_a,
      input logic valid_b, input logic [APP_W-1:0] q_b, input logic [POS_W-1:0] pos_a);
    lsh_dec_rec_t             merged;
    logic         [MAG_W-1:0] mag_a;
    logic         [MAG_W-1:0] mag_b;
    logic                     low_valid;
    logic         [MAG_W-1:0] low;
    logic         [MAG_W-1:0] high;
    logic         [POS_W-1:0] low_pos;
    mag_a = magnitude(q_a);
    mag_b = magnitude(q_b);
    low_valid = valid_a || valid_b;
    if (valid_a && (!valid_b || (mag_a <= mag_b))) begin
      low     = mag_a;
      low_pos = pos_a;
      high    = valid_b ? mag_b : MAG_W'(MAG_MAX);
    end else begin
      low     = mag_b;
      low_pos = pos_a | POS_W'(1);
      high    = valid_a ? mag_a : MAG_W'(MAG_MAX);
    end
    merged = acc;
    if (low_valid && (low < acc.min1)) begin
      merged.min1  = low;
      merged.index = low_pos;
      merged.min2  = (high < acc.min1) ? high : acc.min1;
    end else if (low_valid && (low < acc.min2)) begin
      merged.min2 = low;
    end
    merged.sign = acc.sign ^ (valid_a && q_a[APP_W-1]) ^ (valid_b && q_b[APP_W-1]);
    return merged;
  endfunction

  function automatic logic [MAG_W-1:0] scale(input logic [MAG_W-1:0] mag,
                                             input logic [NORM_W-1:0] norm,
                                             input logic [OFFSET_W-1:0] offset);
    logic [MAG_W+4-1:0] product;
    logic [  MAG_W-1:0] scaled;
    product = (MAG_W + 4)'(mag) * (MAG_W + 4)'(norm);
    scaled  = MAG_W'(product >> 4);
    return (scaled > MAG_W'(offset)) ? scaled - MAG_W'(offset) : '0;
  endfunction

  // ===========================================================================
  // Q stage
  // ===========================================================================

  logic [LANES-1:0][APP_W-1:0] q_a;
  logic [LANES-1:0][APP_W-1:0] q_b;
  logic                        q_fresh;
  logic [POS_W-1:0]            q_pos_a;

  always_comb begin
    q_fresh = (q_pair.iter == ITER_W'(1));
    q_pos_a = {q_pair.pos, 1'b0};
    for (int lane = 0; lane < LANES; lane++) begin
      q_a[lane] = q_value(q_app_a[lane], q_fresh, q_rec_old[lane], q_pos_a, q_qsign_a[lane]);
      q_b[lane] =
          q_value(q_app_b[lane], q_fresh, q_rec_old[lane], q_pos_a | POS_W'(1), q_qsign_b[lane]);
    end
  end

  logic                                 c_valid;
  lsh_dec_pair_t                        c_pair;
  logic          [LANES-1:0][APP_W-1:0] c_q_a;
  logic          [LANES-1:0][APP_W-1:0] c_q_b;
  logic          [LANES-1:0]            c_read_sign_a;
  logic          [LANES-1:0]            c_read_sign_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= q_valid && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid) begin
      c_pair <= q_pair;
      c_q_a  <= q_a;
      c_q_b  <= q_b;
      for (int lane = 0; lane < LANES; lane++) begin
        c_read_sign_a[lane] <= q_app_a[lane][APP_W-1];
        c_read_sign_b[lane] <= q_app_b[lane][APP_W-1];
      end
    end
  end

  // ===========================================================================
  // Check-node stage
  // ===========================================================================

  lsh_dec_rec_t [LANES-1:0] acc;
  lsh_dec_rec_t [LANES-1:0] acc_next;
  logic         [LANES-1:0] parity;
  logic         [LANES-1:0] parity_next;
  logic         [LANES-1:0] c_qsign_a;
  logic         [LANES-1:0] c_qsign_b;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lsh_dec_rec_t base;
      logic         base_parity;
      if (c_pair.first) begin
        base.min1   = MAG_W'(MAG_MAX);
        base.min2   = MAG_W'(MAG_MAX);
        base.index  = '0;
        base.sign   = 1'b0;
        base_parity = 1'b0;
      end else begin
        base        = acc[lane];
        base_parity = parity[lane];
      end
      acc_next[lane] = cnu_merge(base, c_pair.a_valid, c_q_a[lane], c_pair.b_valid, c_q_b[lane],
                                 {c_pair.pos, 1'b0});
      parity_next[lane] = base_parity ^ (c_pair.a_valid && c_read_sign_a[lane])
          ^ (c_pair.b_valid && c_read_sign_b[lane]);
      c_qsign_a[lane] = c_q_a[lane][APP_W-1];
      c_qsign_b[lane] = c_q_b[lane][APP_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      acc    <= acc_next;
      parity <= parity_next;
    end
  end

  assign cnu_update_push_valid = c_valid;
  always_comb begin
    cnu_update_push_pair.a_valid = c_pair.a_valid;
    cnu_update_push_pair.a_col   = c_pair.a_col;
    cnu_update_push_pair.a_shift = c_pair.a_shift;
    cnu_update_push_pair.b_valid = c_pair.b_valid;
    cnu_update_push_pair.b_col   = c_pair.b_col;
    cnu_update_push_pair.b_shift = c_pair.b_shift;
    cnu_update_push_pair.pos     = c_pair.pos;
  end
  assign cnu_update_push_q_a         = c_q_a;
  assign cnu_update_push_q_b         = c_q_b;
  assign cnu_update_push_read_sign_a = c_read_sign_a;
  assign cnu_update_push_read_sign_b = c_read_sign_b;

  assign cnu_qsign_wen               = c_valid;
  assign cnu_qsign_waddr             = c_pair.pair;
  assign cnu_qsign_wdata             = {c_qsign_b, c_qsign_a};

  // ===========================================================================
  // Finalize stage
  // ===========================================================================

  logic                    f_valid;
  logic [     LAYER_W-1:0] f_layer;
  logic [      ITER_W-1:0] f_iter;
  logic [LAYER_PAIR_W-1:0] f_pairs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= c_valid && c_pair.last && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid && c_pair.last) begin
      f_layer <= c_pair.layer;
      f_iter  <= c_pair.iter;
      f_pairs <= LAYER_PAIR_W'(c_pair.pos) + LAYER_PAIR_W'(1);
    end
  end

  lsh_dec_rec_t [LANES-1:0] rec_final;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rec_final[lane].min1  = scale(acc[lane].min1, ctrl_dp_norm, ctrl_dp_offset);
      rec_final[lane].min2  = scale(acc[lane].min2, ctrl_dp_norm, ctrl_dp_offset);
      rec_final[lane].index = acc[lane].index;
      rec_final[lane].sign  = acc[lane].sign;
    end
  end

  // ===========================================================================
  // Record write stage
  // ===========================================================================

  logic                       w_valid;
  lsh_dec_layer_t             w_layer;
  lsh_dec_rec_t   [LANES-1:0] w_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= f_valid && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid) begin
      w_layer.layer        <= f_layer;
      w_layer.iter         <= f_iter;
      w_layer.pairs        <= f_pairs;
      w_layer.parity_clean <= ~|parity;
      w_rec                <= rec_final;
    end
  end

  assign cnu_rec_wen            = w_valid;
  assign cnu_rec_waddr          = w_layer.layer;
  assign cnu_rec_wdata          = w_rec;

  assign cnu_update_layer_valid = w_valid;
  assign cnu_update_layer       = w_layer;

  // ===========================================================================
  // Unsatisfied count
  // ===========================================================================

  logic                  p1_valid;
  logic                  p2_valid;
  logic [   LAYER_W-1:0] p1_layer;
  logic [   LAYER_W-1:0] p2_layer;
  logic [    ITER_W-1:0] p1_iter;
  logic [    ITER_W-1:0] p2_iter;
  logic [LaneCountW-1:0] unsat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= f_valid && !ctrl_dp_flush;
      p2_valid <= p1_valid && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (f_valid) begin
      p1_layer <= f_layer;
      p1_iter  <= f_iter;
    end
    if (p1_valid) begin
      p2_layer <= p1_layer;
      p2_iter  <= p1_iter;
    end
  end

  lsh_dec_popcount #(
      .WIDTH(LANES)
  ) u_unsat_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .stage1_enable(f_valid),
      .bits_in      (parity),
      .stage2_enable(p1_valid),
      .count_out    (unsat_count)
  );

  assign dp_ctrl_unsat_valid = p2_valid;
  assign dp_ctrl_unsat.layer = p2_layer;
  assign dp_ctrl_unsat.iter  = p2_iter;
  assign dp_ctrl_unsat.count = LAYER_UNSAT_W'(unsat_count);

endmodule

// =============================================================================
// lsh_bf_datapath.sv : syndrome, energy and flip pipeline
// =============================================================================

module lsh_bf_datapath
  import lsh_pkg::*;
  import lsh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      decode_dp_clear,
    input lsh_bf_tag_t               decode_dp_tag,
    input logic        [THETA_W-1:0] decode_dp_theta,

    input lsh_bf_view_t         walk_dp_view,
    input logic         [Z-1:0] bank_dp_x,
    input logic         [Z-1:0] bank_dp_y,

    output lsh_bf_tag_t         dp_decode_tag,
    output logic                dp_decode_zero,
    output logic        [Z-1:0] dp_decode_x,
    output logic                dp_decode_busy
);

  // ===========================================================================
  // Stage 1: syndrome row select
  // ===========================================================================

  // Stage n is the cycle after the column issue plus n - 1. The syndrome is
  // read in stage 1 and written at the end of stage 4, so the column four
  // slots later is the first that sees the flips.
  localparam int UpdateDepth = 4;

  if (UpdateDepth != FP_VISIBLE) begin : g_depth_check
    $error(
        "lsh_bf_datapath: update loop of %0d stages, FP_VISIBLE is %0d", UpdateDepth, FP_VISIBLE
    );
  end

  logic         [           Z-1:0] syndrome_q[    BASE_ROWS];
  lsh_bf_tag_t                     tag1_q;
  logic         [     THETA_W-1:0] theta1_q;
  logic         [    WEIGHT_W-1:0] weight1;
  logic         [FLIP_LIMIT_W-1:0] limit1;

  lsh_bf_tag_t                     tag2_q;
  lsh_bf_view_t                    view2_q;
  logic         [FLIP_LIMIT_W-1:0] limit2_q;
  logic         [           Z-1:0] row2_q    [FP_COL_WEIGHT];
  logic         [           Z-1:0] x2_q;
  logic         [           Z-1:0] y2_q;

  always_ff @(posedge clk) begin
    theta1_q <= decode_dp_theta;
  end

  // A bit flips when 1 + w - 2u <= -theta, with w check terms of which u are
  // unsatisfied, so the limit on u is ceil((1 + w + theta) / 2).
  always_comb begin
    weight1 = '0;
    for (int k = 0; k < FP_COL_WEIGHT; k++) begin
      weight1 = weight1 + WEIGHT_W'(walk_dp_view[k].valid);
    end
    limit1 = FLIP_LIMIT_W'((FLIP_SUM_W'(weight1) + FLIP_SUM_W'(theta1_q) + FLIP_SUM_W'(2)) >> 1);
  end

  always_ff @(posedge clk) begin
    view2_q  <= walk_dp_view;
    limit2_q <= limit1;
    x2_q     <= bank_dp_x;
    y2_q     <= bank_dp_y;
    for (int k = 0; k < FP_COL_WEIGHT; k++) begin
      row2_q[k] <= syndrome_q[walk_dp_view[k].layer];
    end
  end

  // ===========================================================================
  // Stage 2: rotation into the column frame
  // ===========================================================================

  lsh_bf_tag_t                     tag3_q;
  lsh_bf_view_t                    view3_q;
  logic         [FLIP_LIMIT_W-1:0] limit3_q;
  logic         [           Z-1:0] rotated2  [FP_COL_WEIGHT];
  logic         [           Z-1:0] rotated3_q[FP_COL_WEIGHT];
  logic         [           Z-1:0] x3_q;
  logic         [           Z-1:0] y3_q;

  for (genvar k = 0; k < FP_COL_WEIGHT; k++) begin : g_to_column
    lsh_bf_rotate #(
        .UP(1'b1)
    ) u_rotate (
        .data_in (row2_q[k]),
        .shift   (view2_q[k].shift),
        .data_out(rotated2[k])
    );
  end

  always_ff @(posedge clk) begin
    view3_q  <= view2_q;
    limit3_q <= limit2_q;
    x3_q     <= x2_q;
    y3_q     <= y2_q;
    for (int k = 0; k < FP_COL_WEIGHT; k++) begin
      rotated3_q[k] <= view2_q[k].valid ? rotated2[k] : '0;
    end
  end

  // ===========================================================================
  // Stage 3: energy, flip and first half of the rotation back
  // ===========================================================================

  localparam int LowLevels = SHIFT_W / 2;

  lsh_bf_tag_t                         tag4_q;
  logic        [    FP_COL_WEIGHT-1:0] row_hit4_q   [    BASE_ROWS];
  logic        [SHIFT_W-LowLevels-1:0] shift_high4_q[FP_COL_WEIGHT];
  logic        [     UNSAT_TERM_W-1:0] unsat3       [            Z];
  logic        [                Z-1:0] flip3;
  logic        [                Z-1:0] half3        [FP_COL_WEIGHT];
  logic        [                Z-1:0] half4_q      [FP_COL_WEIGHT];
  logic        [                Z-1:0] x4_q;

  always_comb begin
    for (int z = 0; z < Z; z++) begin
      unsat3[z] = UNSAT_TERM_W'(x3_q[z] ^ y3_q[z]);
      for (int k = 0; k < FP_COL_WEIGHT; k++) begin
        unsat3[z] = unsat3[z] + UNSAT_TERM_W'(rotated3_q[k][z]);
      end
      // The syndrome pass adds the hard decisions themselves.
      flip3[z] = tag3_q.syndrome ? y3_q[z] : (FLIP_LIMIT_W'(unsat3[z]) >= limit3_q);
    end
  end

  // The rotation back is split over stages 3 and 4, four levels each,
  // and the row each circulant updates is decoded in stage 3, to keep
  // stage 4 short.
  for (genvar k = 0; k < FP_COL_WEIGHT; k++) begin : g_to_check_low
    lsh_bf_rotate #(
        .UP         (1'b0),
        .FIRST_LEVEL(0),
        .LEVELS     (LowLevels)
    ) u_rotate (
        .data_in (flip3),
        .shift   (view3_q[k].shift[LowLevels-1:0]),
        .data_out(half3[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < BASE_ROWS; l++) begin
      for (int k = 0; k < FP_COL_WEIGHT; k++) begin
        row_hit4_q[l][k] <= view3_q[k].valid && (int'(view3_q[k].layer) == l);
      end
    end
    for (int k = 0; k < FP_COL_WEIGHT; k++) begin
      shift_high4_q[k] <= view3_q[k].shift[SHIFT_W-1:LowLevels];
    end
    half4_q <= half3;
    x4_q    <= x3_q ^ (tag3_q.syndrome ? '0 : flip3);
  end

  // ===========================================================================
  // Stage 4: rest of the rotation back and syndrome update
  // ===========================================================================

  lsh_bf_tag_t         tag5_q;
  logic        [Z-1:0] back4  [FP_COL_WEIGHT];
  logic        [Z-1:0] x5_q;

  for (genvar k = 0; k < FP_COL_WEIGHT; k++) begin : g_to_check_high
    lsh_bf_rotate #(
        .UP         (1'b0),
        .FIRST_LEVEL(LowLevels),
        .LEVELS     (SHIFT_W - LowLevels)
    ) u_rotate (
        .data_in (half4_q[k]),
        .shift   (shift_high4_q[k]),
        .data_out(back4[k])
    );
  end

  for (genvar l = 0; l < BASE_ROWS; l++) begin : g_row
    logic [Z-1:0] update;

    always_comb begin
      update = '0;
      for (int k = 0; k < FP_COL_WEIGHT; k++) begin
        if (row_hit4_q[l][k]) begin
          update = update ^ back4[k];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (decode_dp_clear) begin
        syndrome_q[l] <= '0;
      end else if (tag4_q.valid) begin
        syndrome_q[l] <= syndrome_q[l] ^ update;
      end
    end
  end

  always_ff @(posedge clk) begin
    x5_q <= x4_q;
  end

  // ===========================================================================
  // Stages 5 and 6: zero detect
  // ===========================================================================

  lsh_bf_tag_t                   tag6_q;
  logic        [BASE_ROWS*Z-1:0] syndrome_flat;
  logic        [ZERO_CHUNKS-1:0] chunk_any_q;
  logic        [          Z-1:0] x6_q;

  for (genvar l = 0; l < BASE_ROWS; l++) begin : g_flat
    assign syndrome_flat[l*Z+:Z] = syndrome_q[l];
  end

  always_ff @(posedge clk) begin
    x6_q <= x5_q;
    for (int n = 0; n < ZERO_CHUNKS; n++) begin
      chunk_any_q[n] <= |syndrome_flat[n*ZERO_CHUNK_W+:ZERO_CHUNK_W];
    end
  end

  // ===========================================================================
  // Slot tags
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q <= '0;
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
      tag5_q <= '0;
      tag6_q <= '0;
    end else begin
      tag1_q <= decode_dp_tag;
      tag2_q <= tag1_q;
      tag3_q <= tag2_q;
      tag4_q <= tag3_q;
      tag5_q <= tag4_q;
      tag6_q <= tag5_q;
    end
  end

  assign dp_decode_tag = tag6_q;
  assign dp_decode_zero = (chunk_any_q == '0);
  assign dp_decode_x = x6_q;
  assign dp_decode_busy = tag1_q.valid || tag2_q.valid || tag3_q.valid || tag4_q.valid
      || tag5_q.valid || tag6_q.valid;

endmodule

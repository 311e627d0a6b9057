// =============================================================================
// lsh_dec_update.sv : Q FIFO and APP write-back pipeline
// =============================================================================

module lsh_dec_update
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    input logic ctrl_dp_flush,
    input logic ctrl_dp_write_enable,

    input logic                                    cnu_update_push_valid,
    input lsh_dec_wr_pair_t                        cnu_update_push_pair,
    input logic             [LANES-1:0][APP_W-1:0] cnu_update_push_q_a,
    input logic             [LANES-1:0][APP_W-1:0] cnu_update_push_q_b,
    input logic             [LANES-1:0]            cnu_update_push_read_sign_a,
    input logic             [LANES-1:0]            cnu_update_push_read_sign_b,

    input logic           cnu_update_layer_valid,
    input lsh_dec_layer_t cnu_update_layer,

    input lsh_dec_rec_t [LANES-1:0] cnu_update_rec,

    output logic dp_lock_qfifo_pop,
    output logic dp_lock_layer_start,

    output logic                            update_app_wen_a,
    output logic [SET_COL_W-1:0]            update_app_waddr_a,
    output logic [  SHIFT_W-1:0]            update_app_rotation_a,
    output logic [    LANES-1:0][APP_W-1:0] update_app_wdata_a,
    output logic                            update_app_wen_b,
    output logic [SET_COL_W-1:0]            update_app_waddr_b,
    output logic [  SHIFT_W-1:0]            update_app_rotation_b,
    output logic [    LANES-1:0][APP_W-1:0] update_app_wdata_b,

    output logic          dp_lock_land_valid,
    output lsh_dec_land_t dp_lock_land,

    output logic          dp_ctrl_done_valid,
    output lsh_dec_done_t dp_ctrl_done,

    output logic dp_ctrl_qfifo_empty,
    output logic dp_ctrl_ptr_repaired,
    output logic dp_ctrl_ptr_fatal
);

  localparam int PairW = $bits(lsh_dec_wr_pair_t);
  localparam int WordW = PairW + 2 * LANES * (APP_W + 1);
  localparam int LayerDepth = LAYERS_OPEN_MAX;
  localparam int LayerPtrW = $clog2(LayerDepth);

  typedef struct packed {
    lsh_dec_wr_pair_t            pair;
    logic [LANES-1:0]            read_sign_b;
    logic [LANES-1:0]            read_sign_a;
    logic [LANES-1:0][APP_W-1:0] q_b;
    logic [LANES-1:0][APP_W-1:0] q_a;
  } qword_t;

  typedef struct packed {
    logic                 a_valid;
    logic [SET_COL_W-1:0] a_col;
    logic [SHIFT_W-1:0]   a_shift;
    logic                 b_valid;
    logic [SET_COL_W-1:0] b_col;
    logic [SHIFT_W-1:0]   b_shift;
  } columns_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0]  iter;
    logic               parity_clean;
  } layer_tag_t;

  function automatic logic [APP_W-1:0] sat_app(input logic signed [APP_W:0] value);
    if (value > (APP_W + 1)'(APP_MAX)) begin
      return APP_W'(APP_MAX);
    end else if (value < -(APP_W + 1)'(APP_MAX)) begin
      return APP_W'(-APP_MAX);
    end
    return value[APP_W-1:0];
  endfunction

  // APP = sat(Q + R_new), R_new from the finalized record
  function automatic logic [APP_W-1:0] app_value(input logic [APP_W-1:0] q, input lsh_dec_rec_t rec,
                                                 input logic [POS_W-1:0] pos);
    logic [MAG_W-1:0] mag;
    logic signed [APP_W:0] wide_q;
    logic signed [APP_W:0] wide_mag;
    mag = (pos == rec.index) ? rec.min2 : rec.min1;
    wide_q = (APP_W + 1)'(signed'(q));
    wide_mag = (APP_W + 1)'(mag);
    return sat_app((rec.sign ^ q[APP_W-1]) ? wide_q - wide_mag : wide_q + wide_mag);
  endfunction

  // ===========================================================================
  // Q FIFO
  // ===========================================================================

  logic   [QFIFO_PTR_W-1:0] qfifo_wr_ptr;
  logic   [QFIFO_PTR_W-1:0] qfifo_rd_ptr;
  logic                     qfifo_empty;
  logic                     qfifo_full;
  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [QFIFO_CNT_W-1:0] qfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     qfifo_push;
  qword_t                   qfifo_wdata;
  qword_t                   qfifo_rdata;
  logic                     qfifo_pop;
  logic                     qfifo_drain;

  always_comb begin
    qfifo_wdata.pair        = cnu_update_push_pair;
    qfifo_wdata.read_sign_b = cnu_update_push_read_sign_b;
    qfifo_wdata.read_sign_a = cnu_update_push_read_sign_a;
    qfifo_wdata.q_b         = cnu_update_push_q_b;
    qfifo_wdata.q_a         = cnu_update_push_q_a;
    qfifo_push              = cnu_update_push_valid && !ctrl_dp_flush && !qfifo_full;
    // Entries left at a decode end are popped and dropped, one per cycle.
    qfifo_drain             = ctrl_dp_flush && !qfifo_empty;
  end

  lsh_dup_ptrs #(
      .DEPTH(QFIFO_DEPTH)
  ) u_qfifo_ptrs (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (qfifo_push),
      .pop         (qfifo_pop || qfifo_drain),
      .wr_ptr      (qfifo_wr_ptr),
      .rd_ptr      (qfifo_rd_ptr),
      .count       (qfifo_count),
      .empty       (qfifo_empty),
      .full        (qfifo_full),
      .ptr_repaired(dp_ctrl_ptr_repaired),
      .ptr_fatal   (dp_ctrl_ptr_fatal)
  );

  assign dp_ctrl_qfifo_empty = qfifo_empty;

  lsh_ram_1r1w #(
      .DEPTH(QFIFO_DEPTH),
      .WIDTH(WordW)
  ) u_qfifo_ram (
      .clk  (clk),
      .ren  (qfifo_pop),
      .raddr(qfifo_rd_ptr),
      .rdata(qfifo_rdata),
      .wen  (qfifo_push),
      .waddr(qfifo_wr_ptr),
      .wdata(qfifo_wdata)
  );


  // ===========================================================================
  // Finalized layers waiting for write-back
  // ===========================================================================

  lsh_dec_layer_t                 layer_entry_q  [LayerDepth];
  logic           [LayerPtrW-1:0] layer_wr_ptr_q;
  logic           [LayerPtrW-1:0] layer_rd_ptr_q;
  logic           [  LayerPtrW:0] layer_count_q;
  logic                           layer_pop;
  lsh_dec_layer_t                 layer_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_wr_ptr_q <= '0;
      layer_rd_ptr_q <= '0;
      layer_count_q  <= '0;
    end else if (ctrl_dp_flush) begin
      layer_wr_ptr_q <= '0;
      layer_rd_ptr_q <= '0;
      layer_count_q  <= '0;
    end else begin
      if (cnu_update_layer_valid) begin
        layer_wr_ptr_q <= layer_wr_ptr_q + LayerPtrW'(1);
      end
      if (layer_pop) begin
        layer_rd_ptr_q <= layer_rd_ptr_q + LayerPtrW'(1);
      end
      layer_count_q <= layer_count_q + (LayerPtrW + 1)'(cnu_update_layer_valid)
          - (LayerPtrW + 1)'(layer_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < LayerDepth; entry++) begin
      if (cnu_update_layer_valid && (int'(layer_wr_ptr_q) == entry)) begin
        layer_entry_q[entry] <= cnu_update_layer;
      end
    end
  end

  assign layer_head = layer_entry_q[layer_rd_ptr_q];

  // ===========================================================================
  // Pop stage
  // ===========================================================================

  logic       [LAYER_PAIR_W-1:0] remaining_q;
  logic                          layer_begin;
  logic                          layer_continue;
  logic                          u1_valid;
  logic                          u1_first;
  logic                          u1_last;
  layer_tag_t                    current_layer_q;

  always_comb begin
    layer_begin = ctrl_dp_write_enable && !ctrl_dp_flush && (remaining_q == '0)
        && (layer_count_q != '0) && !qfifo_empty;
    layer_continue = ctrl_dp_write_enable && !ctrl_dp_flush && (remaining_q != '0) && !qfifo_empty;
    layer_pop = layer_begin;
    qfifo_pop = layer_begin || layer_continue;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      u1_valid    <= 1'b0;
      u1_first    <= 1'b0;
      u1_last     <= 1'b0;
    end else if (ctrl_dp_flush) begin
      remaining_q <= '0;
      u1_valid    <= 1'b0;
      u1_first    <= 1'b0;
      u1_last     <= 1'b0;
    end else begin
      if (layer_begin) begin
        remaining_q <= layer_head.pairs - LAYER_PAIR_W'(1);
      end else if (layer_continue) begin
        remaining_q <= remaining_q - LAYER_PAIR_W'(1);
      end
      u1_valid <= qfifo_pop;
      u1_first <= layer_begin;
      u1_last <= layer_begin ? (layer_head.pairs == LAYER_PAIR_W'(1))
          : (remaining_q == LAYER_PAIR_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (layer_begin) begin
      current_layer_q <= '{
          layer: layer_head.layer,
          iter: layer_head.iter,
          parity_clean: layer_head.parity_clean
      };
    end
  end

  assign dp_lock_qfifo_pop   = qfifo_pop;
  assign dp_lock_layer_start = layer_begin;

  // ===========================================================================
  // Read data stage
  // ===========================================================================

  // The layer's record is taken from the check-node stage, which holds it
  // until the next layer finalizes. The interlock keeps the next layer's last
  // pair back until this layer has begun here.

  lsh_dec_rec_t [LANES-1:0] rec_q;
  logic                     u2_valid;
  logic                     u2_last;
  qword_t                   u2_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
      u2_last  <= 1'b0;
    end else begin
      u2_valid <= u1_valid && !ctrl_dp_flush;
      u2_last  <= u1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_valid && u1_first) begin
      rec_q <= cnu_update_rec;
    end
    if (u1_valid) begin
      u2_word <= qfifo_rdata;
    end
  end

  // ===========================================================================
  // APP update stage
  // ===========================================================================

  logic [LANES-1:0][APP_W-1:0] new_a;
  logic [LANES-1:0][APP_W-1:0] new_b;
  logic [LANES-1:0]            flip_a;
  logic [LANES-1:0]            flip_b;
  logic [POS_W-1:0]            u2_pos_a;

  always_comb begin
    u2_pos_a = {u2_word.pair.pos, 1'b0};
    for (int lane = 0; lane < LANES; lane++) begin
      new_a[lane]  = app_value(u2_word.q_a[lane], rec_q[lane], u2_pos_a);
      new_b[lane]  = app_value(u2_word.q_b[lane], rec_q[lane], u2_pos_a | POS_W'(1));
      flip_a[lane] = u2_word.pair.a_valid && (new_a[lane][APP_W-1] != u2_word.read_sign_a[lane]);
      flip_b[lane] = u2_word.pair.b_valid && (new_b[lane][APP_W-1] != u2_word.read_sign_b[lane]);
    end
  end

  logic                              u3_valid;
  logic                              u3_last;
  columns_t                          u3_pair;
  logic     [  LANES-1:0][APP_W-1:0] u3_new_a;
  logic     [  LANES-1:0][APP_W-1:0] u3_new_b;
  logic     [2*LANES-1:0]            u3_flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_valid <= 1'b0;
      u3_last  <= 1'b0;
    end else begin
      u3_valid <= u2_valid && !ctrl_dp_flush;
      u3_last  <= u2_last;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_valid) begin
      u3_pair <= '{
          a_valid: u2_word.pair.a_valid,
          a_col: u2_word.pair.a_col,
          a_shift: u2_word.pair.a_shift,
          b_valid: u2_word.pair.b_valid,
          b_col: u2_word.pair.b_col,
          b_shift: u2_word.pair.b_shift
      };
      u3_new_a <= new_a;
      u3_new_b <= new_b;
      u3_flip <= {flip_b, flip_a};
    end
  end

  // ===========================================================================
  // Write delay stage
  // ===========================================================================

  logic                            u4_valid;
  logic                            u4_last;
  columns_t                        u4_pair;
  logic     [LANES-1:0][APP_W-1:0] u4_new_a;
  logic     [LANES-1:0][APP_W-1:0] u4_new_b;
  logic                            u4_flip;
  logic                            layer_flip_q;
  logic                            u4_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u4_valid <= 1'b0;
      u4_last  <= 1'b0;
    end else begin
      u4_valid <= u3_valid && !ctrl_dp_flush;
      u4_last  <= u3_last;
    end
  end

  always_ff @(posedge clk) begin
    if (u3_valid) begin
      u4_pair  <= u3_pair;
      u4_new_a <= u3_new_a;
      u4_new_b <= u3_new_b;
      u4_flip  <= |u3_flip;
    end
  end

  // layer tag
  layer_tag_t u4_layer_q;
  layer_tag_t u3_layer_q;
  layer_tag_t u2_layer_q;

  always_ff @(posedge clk) begin
    if (u1_valid) begin
      u2_layer_q <= current_layer_q;
    end
    if (u2_valid) begin
      u3_layer_q <= u2_layer_q;
    end
    if (u3_valid) begin
      u4_layer_q <= u3_layer_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_flip_q <= 1'b0;
    end else if (ctrl_dp_flush) begin
      layer_flip_q <= 1'b0;
    end else if (u4_valid) begin
      layer_flip_q <= u4_last ? 1'b0 : (layer_flip_q || u4_flip);
    end
  end

  // ===========================================================================
  // Write-back and layer status
  // ===========================================================================

  // The layer status is settled while the next layer's first pair is still one
  // stage short of the RAM, so a stop squashes that write without a bubble.

  assign u4_write              = u4_valid && ctrl_dp_write_enable && !ctrl_dp_flush;

  assign update_app_wen_a      = u4_write && u4_pair.a_valid;
  assign update_app_waddr_a    = u4_pair.a_col;
  assign update_app_rotation_a = u4_pair.a_shift;
  assign update_app_wdata_a    = u4_new_a;
  assign update_app_wen_b      = u4_write && u4_pair.b_valid;
  assign update_app_waddr_b    = u4_pair.b_col;
  assign update_app_rotation_b = u4_pair.b_shift;
  assign update_app_wdata_b    = u4_new_b;

  assign dp_lock_land_valid    = u4_write;
  assign dp_lock_land.a_valid  = u4_pair.a_valid;
  assign dp_lock_land.a_col    = u4_pair.a_col;
  assign dp_lock_land.b_valid  = u4_pair.b_valid;
  assign dp_lock_land.b_col    = u4_pair.b_col;

  assign dp_ctrl_done_valid    = u4_write && u4_last;
  assign dp_ctrl_done.layer    = u4_layer_q.layer;
  assign dp_ctrl_done.iter     = u4_layer_q.iter;
  assign dp_ctrl_done.clean    = u4_layer_q.parity_clean && !layer_flip_q && !u4_flip;

endmodule

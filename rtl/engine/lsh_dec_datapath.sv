// =============================================================================
// lsh_dec_datapath.sv : APP banks, read pipeline and message memories
// =============================================================================

module lsh_dec_datapath
  import lsh_pkg::*;
  import lsh_dec_pkg::*;
#(
    parameter int LANES = Z
) (
    input logic clk,
    input logic rst_n,

    input logic                ctrl_dp_flush,
    input logic                ctrl_dp_write_enable,
    input logic                ctrl_dp_dec_bank,
    input logic [  NORM_W-1:0] ctrl_dp_norm,
    input logic [OFFSET_W-1:0] ctrl_dp_offset,

    input logic          lock_dp_pair_valid,
    input lsh_dec_pair_t lock_dp_pair,

    output logic          dp_lock_land_valid,
    output lsh_dec_land_t dp_lock_land,
    output logic          dp_lock_qfifo_pop,
    output logic          dp_lock_layer_start,

    output logic           dp_ctrl_unsat_valid,
    output lsh_dec_unsat_t dp_ctrl_unsat,
    output logic           dp_ctrl_done_valid,
    output lsh_dec_done_t  dp_ctrl_done,
    output logic           dp_ctrl_qfifo_empty,
    output logic           dp_ctrl_ptr_repaired,
    output logic           dp_ctrl_ptr_fatal,
    output logic           dp_lock_rec_ready,

    input logic                        llrmap_dp_wr_valid,
    input logic                        llrmap_dp_wr_bank,
    input logic [ROW_W-1:0]            llrmap_dp_wr_row,
    input logic [LANES-1:0][APP_W-1:0] llrmap_dp_wr_data,
    input logic                        llrmap_dp_rot_clear_valid,
    input logic                        llrmap_dp_rot_clear_bank,

    input  logic               unload_dp_rd_valid,
    input  logic               unload_dp_rd_bank,
    input  logic [  COL_W-1:0] unload_dp_rd_col,
    output logic [  LANES-1:0] dp_unload_rd_signs,
    output logic [SHIFT_W-1:0] dp_unload_rd_rotation
);

  localparam int AppWordW = LANES * APP_W;
  localparam int SetAddrW = $clog2(SET_COLS);
  localparam int LaneShiftW = $clog2(LANES);

  // ===========================================================================
  // Column rotations
  // ===========================================================================

  logic [  SHIFT_W-1:0]            rotation_q            [2][2][SET_COLS];

  logic                            update_app_wen_a;
  logic [SET_COL_W-1:0]            update_app_waddr_a;
  logic [  SHIFT_W-1:0]            update_app_rotation_a;
  logic [    LANES-1:0][APP_W-1:0] update_app_wdata_a;
  logic                            update_app_wen_b;
  logic [SET_COL_W-1:0]            update_app_waddr_b;
  logic [  SHIFT_W-1:0]            update_app_rotation_b;
  logic [    LANES-1:0][APP_W-1:0] update_app_wdata_b;

  // A bank is zeroed as its load begins and then follows every landed write.
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int col = 0; col < SET_COLS; col++) begin
        if (llrmap_dp_rot_clear_valid && (int'(llrmap_dp_rot_clear_bank) == bank)) begin
          rotation_q[bank][0][col] <= '0;
          rotation_q[bank][1][col] <= '0;
        end else if (int'(ctrl_dp_dec_bank) == bank) begin
          if (update_app_wen_a && (int'(update_app_waddr_a) == col)) begin
            rotation_q[bank][0][col] <= update_app_rotation_a;
          end
          if (update_app_wen_b && (int'(update_app_waddr_b) == col)) begin
            rotation_q[bank][1][col] <= update_app_rotation_b;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Release stage: rotation lookup and APP read
  // ===========================================================================

  logic [LaneShiftW-1:0] delta_a;
  logic [LaneShiftW-1:0] delta_b;

  always_comb begin
    delta_a = LaneShiftW'(lock_dp_pair.a_shift - rotation_q[ctrl_dp_dec_bank][0][lock_dp_pair.a_col]);
    delta_b = LaneShiftW'(lock_dp_pair.b_shift - rotation_q[ctrl_dp_dec_bank][1][lock_dp_pair.b_col]);
  end

  logic                        a_valid;
  lsh_dec_pair_t               a_pair;
  logic          [LaneShiftW-1:0] a_delta_a;
  logic          [LaneShiftW-1:0] a_delta_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= lock_dp_pair_valid && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (lock_dp_pair_valid) begin
      a_pair    <= lock_dp_pair;
      a_delta_a <= delta_a;
      a_delta_b <= delta_b;
    end
  end

  // ===========================================================================
  // APP memories
  // ===========================================================================

  logic                app_ren       [2][2];
  logic [SetAddrW-1:0] app_raddr     [2][2];
  logic [AppWordW-1:0] app_rdata     [2][2];
  logic                app_wen       [2][2];
  logic [SetAddrW-1:0] app_waddr     [2][2];
  logic [AppWordW-1:0] app_wdata     [2][2];
  logic                unload_set_q;
  logic                unload_bank_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int set = 0; set < 2; set++) begin
        logic dec_read;
        logic dec_write;
        logic unload_read;
        logic load_write;
        dec_read = lock_dp_pair_valid && (int'(ctrl_dp_dec_bank) == bank)
            && ((set == 0) ? lock_dp_pair.a_valid : lock_dp_pair.b_valid);
        unload_read = unload_dp_rd_valid && (int'(unload_dp_rd_bank) == bank)
            && (int'(unload_dp_rd_col[0]) == set);
        load_write = llrmap_dp_wr_valid && (int'(llrmap_dp_wr_bank) == bank)
            && (int'(llrmap_dp_wr_row[0]) == set);
        dec_write = (int'(ctrl_dp_dec_bank) == bank)
            && ((set == 0) ? update_app_wen_a : update_app_wen_b);
        app_ren[bank][set] = dec_read || unload_read;
        if (unload_read) begin
          app_raddr[bank][set] = SetAddrW'(unload_dp_rd_col[COL_W-1:1]);
        end else begin
          app_raddr[bank][set] = (set == 0) ? lock_dp_pair.a_col : lock_dp_pair.b_col;
        end
        app_wen[bank][set] = load_write || dec_write;
        if (load_write) begin
          app_waddr[bank][set] = SetAddrW'(llrmap_dp_wr_row[ROW_W-1:1]);
          app_wdata[bank][set] = llrmap_dp_wr_data;
        end else begin
          app_waddr[bank][set] = (set == 0) ? update_app_waddr_a : update_app_waddr_b;
          app_wdata[bank][set] = (set == 0) ? update_app_wdata_a : update_app_wdata_b;
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar set = 0; set < 2; set++) begin : g_set
      lsh_ram_1r1w #(
          .DEPTH(SET_COLS),
          .WIDTH(AppWordW)
      ) u_app_ram (
          .clk  (clk),
          .ren  (app_ren[bank][set]),
          .raddr(app_raddr[bank][set]),
          .rdata(app_rdata[bank][set]),
          .wen  (app_wen[bank][set]),
          .waddr(app_waddr[bank][set]),
          .wdata(app_wdata[bank][set])
      );
    end
  end

  // ===========================================================================
  // Unload read port
  // ===========================================================================

  logic [SHIFT_W-1:0] unload_rotation_q;

  always_ff @(posedge clk) begin
    if (unload_dp_rd_valid) begin
      unload_bank_q <= unload_dp_rd_bank;
      unload_set_q <= unload_dp_rd_col[0];
      unload_rotation_q <=
          rotation_q[unload_dp_rd_bank][unload_dp_rd_col[0]][unload_dp_rd_col[COL_W-1:1]];
    end
  end

  always_comb begin
    logic [AppWordW-1:0] word;
    word = app_rdata[unload_bank_q][unload_set_q];
    for (int lane = 0; lane < LANES; lane++) begin
      dp_unload_rd_signs[lane] = word[lane*APP_W+APP_W-1];
    end
  end

  assign dp_unload_rd_rotation = unload_rotation_q;

  // ===========================================================================
  // Shift stages
  // ===========================================================================

  logic                                 s_valid;
  lsh_dec_pair_t                        s_pair;
  logic                                 q_valid;
  lsh_dec_pair_t                        q_pair;
  logic          [LANES-1:0][APP_W-1:0] q_app_a;
  logic          [LANES-1:0][APP_W-1:0] q_app_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      q_valid <= 1'b0;
    end else begin
      s_valid <= a_valid && !ctrl_dp_flush;
      q_valid <= s_valid && !ctrl_dp_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      s_pair <= a_pair;
    end
    if (s_valid) begin
      q_pair <= s_pair;
    end
  end

  lsh_dec_shifter #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_shifter_a (
      .clk          (clk),
      .stage1_enable(a_valid),
      .data_in      (app_rdata[ctrl_dp_dec_bank][0]),
      .shift_in     (a_delta_a),
      .stage2_enable(s_valid),
      .data_out     (q_app_a)
  );

  lsh_dec_shifter #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_shifter_b (
      .clk          (clk),
      .stage1_enable(a_valid),
      .data_in      (app_rdata[ctrl_dp_dec_bank][1]),
      .shift_in     (a_delta_b),
      .stage2_enable(s_valid),
      .data_out     (q_app_b)
  );

  // ===========================================================================
  // Old check messages: record and Q-sign reads
  // ===========================================================================

  logic                       a_fresh;
  lsh_dec_rec_t [  LANES-1:0] rec_next;
  lsh_dec_rec_t [  LANES-1:0] rec_old_q;
  logic                       cnu_rec_wen;
  logic         [LAYER_W-1:0] cnu_rec_waddr;
  lsh_dec_rec_t [  LANES-1:0] cnu_rec_wdata;

  logic         [2*LANES-1:0] qsign_rdata;
  logic         [2*LANES-1:0] qsign_q;
  logic                       cnu_qsign_wen;
  logic         [ PAIR_W-1:0] cnu_qsign_waddr;
  logic         [2*LANES-1:0] cnu_qsign_wdata;

  assign a_fresh = (a_pair.iter == ITER_W'(1));

  lsh_dec_records #(
      .LANES(LANES)
  ) u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_dp_flush     (ctrl_dp_flush),
      .lock_dp_pair_valid(lock_dp_pair_valid),
      .lock_dp_pair_first(lock_dp_pair.first),
      .cnu_rec_wen       (cnu_rec_wen),
      .cnu_rec_waddr     (cnu_rec_waddr),
      .cnu_rec_wdata     (cnu_rec_wdata),
      .dp_lock_rec_ready (dp_lock_rec_ready),
      .records_dp_next   (rec_next)
  );

  lsh_ram_1r1w #(
      .DEPTH(MAX_PAIRS),
      .WIDTH(2 * LANES)
  ) u_qsign_ram (
      .clk  (clk),
      .ren  (a_valid && !a_fresh),
      .raddr(a_pair.pair),
      .rdata(qsign_rdata),
      .wen  (cnu_qsign_wen),
      .waddr(cnu_qsign_waddr),
      .wdata(cnu_qsign_wdata)
  );

  always_ff @(posedge clk) begin
    if (s_valid && s_pair.first && (s_pair.iter != ITER_W'(1))) begin
      rec_old_q <= rec_next;
    end
    if (s_valid && (s_pair.iter != ITER_W'(1))) begin
      qsign_q <= qsign_rdata;
    end
  end

  // ===========================================================================
  // Check nodes and write-back
  // ===========================================================================

  logic                                    push_valid;
  lsh_dec_wr_pair_t                        push_pair;
  logic             [LANES-1:0][APP_W-1:0] push_q_a;
  logic             [LANES-1:0][APP_W-1:0] push_q_b;
  logic             [LANES-1:0]            push_read_sign_a;
  logic             [LANES-1:0]            push_read_sign_b;
  logic                                    layer_valid;
  lsh_dec_layer_t                          layer_info;

  lsh_dec_cnu #(
      .LANES(LANES)
  ) u_cnu (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_dp_flush              (ctrl_dp_flush),
      .q_valid                    (q_valid),
      .q_pair                     (q_pair),
      .q_app_a                    (q_app_a),
      .q_app_b                    (q_app_b),
      .q_rec_old                  (rec_old_q),
      .q_qsign_a                  (qsign_q[LANES-1:0]),
      .q_qsign_b                  (qsign_q[2*LANES-1:LANES]),
      .ctrl_dp_norm               (ctrl_dp_norm),
      .ctrl_dp_offset             (ctrl_dp_offset),
      .cnu_update_push_valid      (push_valid),
      .cnu_update_push_pair       (push_pair),
      .cnu_update_push_q_a        (push_q_a),
      .cnu_update_push_q_b        (push_q_b),
      .cnu_update_push_read_sign_a(push_read_sign_a),
      .cnu_update_push_read_sign_b(push_read_sign_b),
      .cnu_qsign_wen              (cnu_qsign_wen),
      .cnu_qsign_waddr            (cnu_qsign_waddr),
      .cnu_qsign_wdata            (cnu_qsign_wdata),
      .cnu_rec_wen                (cnu_rec_wen),
      .cnu_rec_waddr              (cnu_rec_waddr),
      .cnu_rec_wdata              (cnu_rec_wdata),
      .cnu_update_layer_valid     (layer_valid),
      .cnu_update_layer           (layer_info),
      .dp_ctrl_unsat_valid        (dp_ctrl_unsat_valid),
      .dp_ctrl_unsat              (dp_ctrl_unsat)
  );

  lsh_dec_update #(
      .LANES(LANES)
  ) u_update (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctrl_dp_flush              (ctrl_dp_flush),
      .ctrl_dp_write_enable       (ctrl_dp_write_enable),
      .cnu_update_push_valid      (push_valid),
      .cnu_update_push_pair       (push_pair),
      .cnu_update_push_q_a        (push_q_a),
      .cnu_update_push_q_b        (push_q_b),
      .cnu_update_push_read_sign_a(push_read_sign_a),
      .cnu_update_push_read_sign_b(push_read_sign_b),
      .cnu_update_layer_valid     (layer_valid),
      .cnu_update_layer           (layer_info),
      .cnu_update_rec             (cnu_rec_wdata),
      .dp_lock_qfifo_pop          (dp_lock_qfifo_pop),
      .dp_lock_layer_start        (dp_lock_layer_start),
      .update_app_wen_a           (update_app_wen_a),
      .update_app_waddr_a         (update_app_waddr_a),
      .update_app_rotation_a      (update_app_rotation_a),
      .update_app_wdata_a         (update_app_wdata_a),
      .update_app_wen_b           (update_app_wen_b),
      .update_app_waddr_b         (update_app_waddr_b),
      .update_app_rotation_b      (update_app_rotation_b),
      .update_app_wdata_b         (update_app_wdata_b),
      .dp_lock_land_valid         (dp_lock_land_valid),
      .dp_lock_land               (dp_lock_land),
      .dp_ctrl_done_valid         (dp_ctrl_done_valid),
      .dp_ctrl_done               (dp_ctrl_done),
      .dp_ctrl_qfifo_empty        (dp_ctrl_qfifo_empty),
      .dp_ctrl_ptr_repaired       (dp_ctrl_ptr_repaired),
      .dp_ctrl_ptr_fatal          (dp_ctrl_ptr_fatal)
  );

endmodule

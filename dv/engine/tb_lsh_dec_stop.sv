// =============================================================================
// tb_lsh_dec_stop.sv : stop decision against the model's cases
// =============================================================================

module tb_lsh_dec_stop;
  import lsh_pkg::*;
  import lsh_dec_pkg::*;

  // ===========================================================================
  // Sizes and codes
  // ===========================================================================

  localparam int MAX_LAYERS = MAX_ITER * BASE_ROWS + CLEAN_RUN;
  localparam int CASE_CYCLE_LIMIT = 200_000;

  localparam int END_FAILED = 0;
  localparam int END_CONVERGED = 1;
  localparam int END_STALLED = 2;

  // ===========================================================================
  // Clock and stop decision
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;

  logic                                ctrl_stop_start;
  logic           [        ITER_W-1:0] ctrl_stop_cap;
  logic           [STALL_WINDOW_W-1:0] ctrl_stop_window;
  logic           [STALL_MARGIN_W-1:0] ctrl_stop_margin;
  logic                                ctrl_stop_run;
  logic                                dp_stop_unsat_valid;
  lsh_dec_unsat_t                      dp_stop_unsat;
  logic                                dp_stop_done_valid;
  lsh_dec_done_t                       dp_stop_done;
  logic           [        ITER_W-1:0] stop_ctrl_cap;
  logic                                stop_ctrl_sum_valid;
  logic           [       UNSAT_W-1:0] stop_ctrl_sum;
  logic           [        ITER_W-1:0] stop_ctrl_sum_iter;
  logic                                stop_ctrl_converged;
  logic                                stop_ctrl_cap_end;
  logic                                stop_ctrl_stall;

  lsh_dec_stop u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_stop_start    (ctrl_stop_start),
      .ctrl_stop_cap      (ctrl_stop_cap),
      .ctrl_stop_window   (ctrl_stop_window),
      .ctrl_stop_margin   (ctrl_stop_margin),
      .ctrl_stop_run      (ctrl_stop_run),
      .dp_stop_unsat_valid(dp_stop_unsat_valid),
      .dp_stop_unsat      (dp_stop_unsat),
      .dp_stop_done_valid (dp_stop_done_valid),
      .dp_stop_done       (dp_stop_done),
      .stop_ctrl_cap      (stop_ctrl_cap),
      .stop_ctrl_sum_valid(stop_ctrl_sum_valid),
      .stop_ctrl_sum      (stop_ctrl_sum),
      .stop_ctrl_sum_iter (stop_ctrl_sum_iter),
      .stop_ctrl_converged(stop_ctrl_converged),
      .stop_ctrl_cap_end  (stop_ctrl_cap_end),
      .stop_ctrl_stall    (stop_ctrl_stall)
  );

  logic decode_end;

  assign decode_end = ctrl_stop_run
      && (stop_ctrl_converged || stop_ctrl_cap_end || stop_ctrl_stall);

  // The engine's cover points of the stall rule. The others are left idle,
  // and the cap of the engine's own points is held at 0 so that this
  // testbench never hits them.
  lsh_engine_cover u_cover (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_read_valid    (1'b0),
      .sched_read_address  ('0),
      .decode_end          (decode_end),
      .decode_converged    (stop_ctrl_converged),
      .decode_abort        (1'b0),
      .decode_iteration    (dp_stop_done.iter),
      .decode_cap          ('0),
      .lock_run            (1'b0),
      .lock_flush          (1'b0),
      .lock_pair_valid     (1'b0),
      .lock_hazard_a       (1'b0),
      .lock_hazard_b       (1'b0),
      .load_done_valid     (1'b0),
      .load_llr            ('0),
      .load_histogram      ('0),
      .revoke_ack_valid    (1'b0),
      .revoke_ack_hit      (1'b0),
      .stall_rule_valid    (u_dut.rule_valid_q),
      .stall_rule_first    (u_dut.rule_first_q),
      .stall_rule_zero     (u_dut.rule_zero_q),
      .stall_rule_progress (u_dut.rule_progress_q),
      .stall_rule_iteration(u_dut.unsat_done_iter_q),
      .stall_cap           (stop_ctrl_cap),
      .stall_count_next    (u_dut.count_next),
      .stall_found_next    (u_dut.found_next),
      .stall_window        (u_dut.window_q),
      .stall_pending       (u_dut.pending_q),
      .stall_end           (stop_ctrl_stall)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Case and its layer timing
  // ===========================================================================

  int          case_cap;
  int          case_window;
  int          case_margin;
  int          case_layers;
  int          expect_kind;
  int          expect_iteration;
  int          expect_layer;
  int          layer_unsat      [MAX_LAYERS];
  bit          layer_clean      [MAX_LAYERS];
  int          unsat_cycle      [MAX_LAYERS];
  int          done_cycle       [MAX_LAYERS];

  int          cycle;
  int          errors;
  int unsigned seed;
  int          ends             [         3];
  int          deferred_ends;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle of each layer's count and status, relative to the decode start. A
  // layer finalizes once its pairs have passed the check nodes and its count
  // follows two cycles later. Its write-back begins at the earliest two
  // cycles after it finalizes and after the previous layer's last write, and
  // its status comes with its last write, four cycles after that write left
  // the Q FIFO. The interlock keeps a layer's last pair back until the
  // previous layer has begun its write-back.
  task automatic plan_layers();
    int finalize;
    int begin_write;
    int previous_begin;
    int previous_pairs;
    finalize       = 4 + int'($urandom_range(0, 12));
    previous_begin = -1000;
    previous_pairs = 0;
    for (int layer = 0; layer < case_layers; layer++) begin
      int pairs;
      int roll;
      roll = int'($urandom_range(0, 99));
      if (roll < 15) pairs = int'($urandom_range(1, 3));
      else if (roll < 25) pairs = int'($urandom_range(4, 16));
      else pairs = int'($urandom_range(17, 20));
      if (layer > 0) begin
        finalize += pairs;
        if ($urandom_range(0, 99) < 20) finalize += int'($urandom_range(1, 40));
        if (finalize < previous_begin + 3) finalize = previous_begin + 3;
      end
      begin_write = finalize + 2;
      if (begin_write < previous_begin + previous_pairs) begin
        begin_write = previous_begin + previous_pairs;
      end
      unsat_cycle[layer] = finalize + 2;
      done_cycle[layer]  = begin_write + pairs + 3;
      previous_begin     = begin_write;
      previous_pairs     = pairs;
    end
  endtask

  // ===========================================================================
  // Case reader
  // ===========================================================================

  int fd;

  task automatic fail(string message);
    errors++;
    $display("%0d: error: %s", cycle, message);
  endtask

  function automatic int read_item(string keyword);
    string word;
    if ($fscanf(fd, "%s", word) != 1 || word != keyword) begin
      $fatal(1, "cases file: '%s' expected, '%s' found", keyword, word);
    end
    return 0;
  endfunction

  function automatic int read_value();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "cases file: number expected");
    return value;
  endfunction

  task automatic read_case();
    void'(read_item("case"));
    case_cap    = read_value();
    case_window = read_value();
    case_margin = read_value();
    case_layers = read_value();
    if (case_layers < 1 || case_layers > MAX_LAYERS) begin
      $fatal(1, "cases file: %0d layers in a case", case_layers);
    end
    for (int layer = 0; layer < case_layers; layer++) begin
      void'(read_item("layer"));
      layer_unsat[layer] = read_value();
      layer_clean[layer] = read_value() != 0;
    end
    void'(read_item("expect"));
    expect_kind      = read_value();
    expect_iteration = read_value();
    expect_layer     = read_value();
  endtask

  // ===========================================================================
  // Case driver
  // ===========================================================================

  task automatic idle_inputs();
    ctrl_stop_start     <= 1'b0;
    ctrl_stop_cap       <= ITER_W'($urandom);
    ctrl_stop_window    <= STALL_WINDOW_W'($urandom);
    ctrl_stop_margin    <= STALL_MARGIN_W'($urandom);
    dp_stop_unsat_valid <= 1'b0;
    dp_stop_unsat       <= $bits(lsh_dec_unsat_t)'($urandom);
    dp_stop_done_valid  <= 1'b0;
    dp_stop_done        <= $bits(lsh_dec_done_t)'($urandom);
  endtask

  // Each iteration's sum, which also picks the band, in iteration order
  task automatic check_sum(int index, inout int sums);
    int expected;
    expected = 0;
    for (int layer = sums * BASE_ROWS; layer < (sums + 1) * BASE_ROWS; layer++) begin
      expected += layer_unsat[layer];
    end
    sums++;
    if (int'(stop_ctrl_sum_iter) != sums || int'(stop_ctrl_sum) != expected) begin
      fail($sformatf(
           "case %0d: sum %0d of iteration %0d, expected %0d of iteration %0d",
           index,
           stop_ctrl_sum,
           stop_ctrl_sum_iter,
           expected,
           sums
           ));
    end
  endtask

  // The decode starts, runs from the next cycle and ends at the first status
  // that the stop decision takes as an end. Statuses planned after it are
  // never driven, as the engine flushes them.
  task automatic run_case(int index);
    int start;
    int next_unsat;
    int next_done;
    int end_layer;
    int end_kind;
    int end_iteration;
    int sums;
    bit deferred;

    @(posedge clk);
    ctrl_stop_start  <= 1'b1;
    ctrl_stop_cap    <= ITER_W'(case_cap);
    ctrl_stop_window <= STALL_WINDOW_W'(case_window);
    ctrl_stop_margin <= STALL_MARGIN_W'(case_margin);
    @(posedge clk);
    idle_inputs();
    ctrl_stop_run <= 1'b1;
    start      = cycle;
    next_unsat = 0;
    next_done  = 0;
    end_layer  = -1;
    end_kind   = -1;
    sums       = 0;
    deferred   = 1'b0;

    while (end_layer < 0) begin
      int now;
      now = cycle - start;
      if (now > CASE_CYCLE_LIMIT) $fatal(1, "case %0d: no end", index);
      if (next_done >= case_layers) begin
        fail($sformatf("case %0d: no end after all %0d layers", index, case_layers));
        break;
      end
      dp_stop_unsat_valid <= 1'b0;
      dp_stop_done_valid  <= 1'b0;
      if (next_unsat < case_layers && unsat_cycle[next_unsat] == now) begin
        dp_stop_unsat_valid <= 1'b1;
        dp_stop_unsat.layer <= LAYER_W'(next_unsat % BASE_ROWS);
        dp_stop_unsat.iter  <= ITER_W'(next_unsat / BASE_ROWS + 1);
        dp_stop_unsat.count <= LAYER_UNSAT_W'(layer_unsat[next_unsat]);
        next_unsat++;
      end
      if (done_cycle[next_done] == now) begin
        dp_stop_done_valid <= 1'b1;
        dp_stop_done.layer <= LAYER_W'(next_done % BASE_ROWS);
        dp_stop_done.iter  <= ITER_W'(next_done / BASE_ROWS + 1);
        dp_stop_done.clean <= layer_clean[next_done];
        next_done++;
      end
      @(negedge clk);
      if (stop_ctrl_sum_valid) check_sum(index, sums);
      if (!dp_stop_done_valid && (stop_ctrl_converged || stop_ctrl_cap_end || stop_ctrl_stall)) begin
        fail($sformatf("case %0d: end flag without a layer status", index));
      end
      if (decode_end) begin
        end_layer     = next_done - 1;
        end_iteration = int'(dp_stop_done.iter);
        deferred      = u_dut.pending_q;
        if (stop_ctrl_converged) end_kind = END_CONVERGED;
        else if (stop_ctrl_stall) end_kind = END_STALLED;
        else end_kind = END_FAILED;
      end
      @(posedge clk);
    end

    // drain and report, as the engine spends them
    idle_inputs();
    ctrl_stop_run <= 1'b0;
    repeat (3 + int'($urandom_range(
        0, 6
    ))) begin
      @(negedge clk);
      if (stop_ctrl_sum_valid) check_sum(index, sums);
      @(posedge clk);
    end
    if (sums != next_unsat / BASE_ROWS) begin
      fail($sformatf(
           "case %0d: %0d iteration sums for %0d iterations", index, sums, next_unsat / BASE_ROWS));
    end

    if (end_kind != expect_kind || end_iteration != expect_iteration
        || end_layer != expect_layer) begin
      fail($sformatf(
           "case %0d (cap %0d W %0d M %0d): end kind %0d iteration %0d layer %0d, model %0d %0d %0d",
           index,
           case_cap,
           case_window,
           case_margin,
           end_kind,
           end_iteration,
           end_layer,
           expect_kind,
           expect_iteration,
           expect_layer
           ));
    end
    if (end_kind >= 0) begin
      ends[end_kind]++;
      if (deferred) deferred_ends++;
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string vector_dir;
    int num_cases;
    cycle         = 0;
    errors        = 0;
    deferred_ends = 0;
    ends          = '{0, 0, 0};
    rst_n         = 1'b0;
    ctrl_stop_run = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors/stall/stall_rows";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    idle_inputs();

    fd = $fopen({vector_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "no cases file in %s", vector_dir);
    void'(read_item("cases"));
    num_cases = read_value();
    if (num_cases < 1) $fatal(1, "no cases in %s", vector_dir);
    $display("cases %s: %0d cases, seed %0d", vector_dir, num_cases, seed);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int index = 0; index < num_cases; index++) begin
      read_case();
      plan_layers();
      run_case(index);
    end
    $fclose(fd);

    $display("%0d cases: %0d failed at the cap, %0d converged, %0d stalled, %0d deferred ends",
             num_cases, ends[END_FAILED], ends[END_CONVERGED], ends[END_STALLED], deferred_ends);
    $display("%0d cycles", cycle);
    if (errors != 0) $fatal(1, "%0d cases differ from the model", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

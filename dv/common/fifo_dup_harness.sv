// =============================================================================
// fifo_dup_harness.sv : traffic and pointer upsets for one FIFO
// =============================================================================

module fifo_dup_harness #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 4000
) (
    input  logic        clk,
    input  logic [31:0] seed,
    input  logic        start,
    output logic        done
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int LAP = 2 * DEPTH;
  localparam int PTR_W = $clog2(LAP);
  localparam int PHASE_CYCLES = (2 * DEPTH > 300) ? 2 * DEPTH : 300;
  localparam int UPSET_GAP = 40;

  // upset kinds
  localparam int UPSET_WR_A = 0;
  localparam int UPSET_WR_B = 1;
  localparam int UPSET_RD_A = 2;
  localparam int UPSET_RD_B = 3;
  localparam int UPSET_COUNT = 4;
  localparam int UPSET_BOTH = 5;
  localparam int NUM_UPSETS = 6;

  // ways to change a value
  localparam int FLIP_ONE = 0;
  localparam int FLIP_TWO = 1;
  localparam int RANDOM_VALUE = 2;
  localparam int OUT_OF_RANGE = 3;
  localparam bit LAP_IS_POW2 = (LAP & (LAP - 1)) == 0;

  // upsets of one cycle
  localparam int MODE_NONE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_RD_LAP = 2;
  localparam int MODE_WR_LAP = 3;
  localparam int MODE_FATAL = 4;

  /* verilator lint_off SYNCASYNCNET */
  // the checkers sample the reset that the FIFO takes asynchronously
  logic             rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             ptr_repaired;
  logic             ptr_fatal;

  lsh_fifo_dup #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .pop_valid   (pop_valid),
      .pop_ready   (pop_ready),
      .pop_data    (pop_data),
      .count       (count),
      .ptr_repaired(ptr_repaired),
      .ptr_fatal   (ptr_fatal)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [WIDTH-1:0] model_q[$];
  int unsigned model_wr;
  int unsigned model_rd;
  logic [31:0] random_state;
  int push_percent;
  int pop_percent;
  int upsets_done;
  int repairs_seen;
  int pops_checked;
  int full_cycles;
  int empty_cycles;
  int phase_offset;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % limit);
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] data;
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        word = next_random();
      end
      data[i] = word[i%32];
    end
    return data;
  endfunction

  function automatic int lap_distance(int unsigned wr, int unsigned rd);
    return int'((wr + LAP - rd) % LAP);
  endfunction

  // a changed value of a register of the given width
  function automatic int unsigned upset_value(int unsigned value, int width, int how);
    int unsigned result;
    int bit_one;
    int bit_two;
    bit_one = random_below(width);
    bit_two = (bit_one + 1 + random_below(width - 1)) % width;
    case (how)
      FLIP_ONE: result = value ^ (1 << bit_one);
      FLIP_TWO: result = value ^ (1 << bit_one) ^ (1 << bit_two);
      OUT_OF_RANGE: begin
        result = LAP + ((random_below(2) == 0) ? 0 : random_below((1 << PTR_W) - LAP));
      end
      default: begin
        result = value;
        while (result == value) begin
          result = next_random() & ((1 << width) - 1);
        end
      end
    endcase
    return result;
  endfunction

  function automatic bit fits(int unsigned wr, int unsigned rd, int unsigned occupancy);
    return (wr < LAP) && (rd < LAP) && (occupancy <= DEPTH) &&
        (lap_distance(wr, rd) == int'(occupancy));
  endfunction

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // A force and its release stand in for a deposit, and the value is held in
  // a static variable because a force may not name an automatic one.
  logic [PTR_W-1:0] deposit_ptr;
  logic [CNT_W-1:0] deposit_count;

  task automatic set_wr_a(logic [PTR_W-1:0] value);
    deposit_ptr = value;
    force dut.u_ptrs.wr_ptr_copy_a_q = deposit_ptr;
    release dut.u_ptrs.wr_ptr_copy_a_q;
  endtask

  task automatic set_wr_b(logic [PTR_W-1:0] value);
    deposit_ptr = value;
    force dut.u_ptrs.wr_ptr_copy_b_q = deposit_ptr;
    release dut.u_ptrs.wr_ptr_copy_b_q;
  endtask

  task automatic set_rd_a(logic [PTR_W-1:0] value);
    deposit_ptr = value;
    force dut.u_ptrs.rd_ptr_copy_a_q = deposit_ptr;
    release dut.u_ptrs.rd_ptr_copy_a_q;
  endtask

  task automatic set_rd_b(logic [PTR_W-1:0] value);
    deposit_ptr = value;
    force dut.u_ptrs.rd_ptr_copy_b_q = deposit_ptr;
    release dut.u_ptrs.rd_ptr_copy_b_q;
  endtask

  task automatic set_count(logic [CNT_W-1:0] value);
    deposit_count = value;
    force dut.u_ptrs.count_q = deposit_count;
    release dut.u_ptrs.count_q;
  endtask

  task automatic check_copies();
    if ((int'(dut.u_ptrs.wr_ptr_copy_a_q) != int'(model_wr)) ||
        (int'(dut.u_ptrs.wr_ptr_copy_b_q) != int'(model_wr)) ||
        (int'(dut.u_ptrs.rd_ptr_copy_a_q) != int'(model_rd)) ||
        (int'(dut.u_ptrs.rd_ptr_copy_b_q) != int'(model_rd)) ||
        (int'(dut.u_ptrs.count_q) != model_q.size())) begin
      $error("DEPTH %0d: copies differ from the model before an upset", DEPTH);
      $fatal(1, "pointer copies wrong");
    end
  endtask

  // one repairable upset, chosen at random
  task automatic apply_upset();
    int kind;
    int how;
    int unsigned wr_bad;
    int unsigned rd_bad;
    check_copies();
    kind = random_below(NUM_UPSETS);
    how  = random_below(3);

    // a pointer copy beyond the last lap value, where that can be held
    if (!LAP_IS_POW2 && (kind != UPSET_COUNT) && (random_below(4) == 0)) begin
      how = OUT_OF_RANGE;
    end
    case (kind)
      UPSET_WR_A: set_wr_a(PTR_W'(upset_value(model_wr, PTR_W, how)));
      UPSET_WR_B: set_wr_b(PTR_W'(upset_value(model_wr, PTR_W, how)));
      UPSET_RD_A: set_rd_a(PTR_W'(upset_value(model_rd, PTR_W, how)));
      UPSET_RD_B: set_rd_b(PTR_W'(upset_value(model_rd, PTR_W, how)));
      UPSET_COUNT: set_count(CNT_W'(upset_value(model_q.size(), CNT_W, how)));
      UPSET_BOTH: begin
        // one copy of each pointer hit, redrawn until the count settles it
        wr_bad = upset_value(model_wr, PTR_W, how);
        rd_bad = upset_value(model_rd, PTR_W, how);
        while (fits(
            wr_bad, rd_bad, model_q.size()
        )) begin
          rd_bad = upset_value(model_rd, PTR_W, RANDOM_VALUE);
        end
        if (random_below(2) == 0) begin
          set_wr_a(PTR_W'(wr_bad));
        end else begin
          set_wr_b(PTR_W'(wr_bad));
        end
        if (random_below(2) == 0) begin
          set_rd_a(PTR_W'(rd_bad));
        end else begin
          set_rd_b(PTR_W'(rd_bad));
        end
      end
      default: ;
    endcase
    upsets_done++;
  endtask

  // A copy set to the lap length aliases a pointer of zero in the distance, so
  // only the range check tells it apart.
  task automatic apply_lap_upset(bit write_side);
    check_copies();
    if (write_side && random_below(2) == 0) begin
      set_wr_a(PTR_W'(LAP));
    end else if (write_side) begin
      set_wr_b(PTR_W'(LAP));
    end else if (random_below(2) == 0) begin
      set_rd_a(PTR_W'(LAP));
    end else begin
      set_rd_b(PTR_W'(LAP));
    end
    upsets_done++;
  endtask

  // both write copies split and the count wrong, which no rule can settle
  task automatic apply_fatal_upset();
    int unsigned wr_a;
    int unsigned wr_b;
    int unsigned bad_count;
    check_copies();
    wr_a = upset_value(model_wr, PTR_W, FLIP_ONE);
    wr_b = wr_a;
    while ((wr_b == wr_a) || (wr_b == model_wr)) begin
      wr_b = upset_value(model_wr, PTR_W, FLIP_TWO);
    end
    bad_count = model_q.size();
    while ((bad_count == model_q.size()) || fits(
        wr_a, model_rd, bad_count
    ) || fits(
        wr_b, model_rd, bad_count
    )) begin
      bad_count = random_below(DEPTH + 1);
    end
    set_wr_a(PTR_W'(wr_a));
    set_wr_b(PTR_W'(wr_b));
    set_count(CNT_W'(bad_count));
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================

  // Inputs change and upsets land after the falling edge, outputs are
  // compared with the model, and the model takes the transfers of the next
  // rising edge.
  task automatic cycle(bit allow_push, bit allow_pop, int upset_mode);
    bit push_fire;
    bit pop_fire;
    bit upset;
    bit fatal_upset;
    @(negedge clk);
    push_valid = allow_push && (random_below(100) < push_percent);
    push_data = random_data();
    pop_ready = allow_pop && (random_below(100) < pop_percent);
    upset = (upset_mode != MODE_NONE) && (upset_mode != MODE_FATAL);
    fatal_upset = upset_mode == MODE_FATAL;
    case (upset_mode)
      MODE_RANDOM: apply_upset();
      MODE_RD_LAP: apply_lap_upset(1'b0);
      MODE_WR_LAP: apply_lap_upset(1'b1);
      MODE_FATAL:  apply_fatal_upset();
      default:     ;
    endcase
    #1;

    if (fatal_upset) begin
      if (!ptr_fatal || ptr_repaired || pop_valid || push_ready) begin
        $error("DEPTH %0d: fatal upset not flagged (fatal %0b repaired %0b)", DEPTH, ptr_fatal,
               ptr_repaired);
        $fatal(1, "fatal upset");
      end
      model_q.delete();
      model_wr = 0;
      model_rd = 0;
      return;
    end

    if (ptr_fatal || (ptr_repaired != upset)) begin
      $error("DEPTH %0d: repaired %0b fatal %0b after upset %0b", DEPTH, ptr_repaired, ptr_fatal,
             upset);
      $fatal(1, "repair flag");
    end
    repairs_seen += int'(ptr_repaired);
    full_cycles += int'(model_q.size() == DEPTH);
    empty_cycles += int'(model_q.size() == 0);
    if ((int'(count) != model_q.size()) || (pop_valid != (model_q.size() != 0)) ||
        (push_ready != (model_q.size() < DEPTH))) begin
      $error("DEPTH %0d: count %0d pop_valid %0b push_ready %0b, model holds %0d", DEPTH, count,
             pop_valid, push_ready, model_q.size());
      $fatal(1, "occupancy");
    end

    push_fire = push_valid && push_ready;
    pop_fire  = pop_valid && pop_ready;
    if (pop_fire) begin
      if (pop_data !== model_q[0]) begin
        $error("DEPTH %0d: popped %h, expected %h", DEPTH, pop_data, model_q[0]);
        $fatal(1, "data order");
      end
      void'(model_q.pop_front());
      model_rd = (model_rd + 1) % LAP;
      pops_checked++;
    end
    if (push_fire) begin
      model_q.push_back(push_data);
      model_wr = (model_wr + 1) % LAP;
    end
  endtask

  // outputs of an empty FIFO, during reset and after it
  task automatic check_idle(string where);
    if ((count != '0) || pop_valid || ptr_repaired || ptr_fatal) begin
      $error("DEPTH %0d: %s count %0d pop_valid %0b repaired %0b fatal %0b", DEPTH, where, count,
             pop_valid, ptr_repaired, ptr_fatal);
      $fatal(1, "reset state");
    end
  endtask

  // reset in mid-traffic, and a push in the first cycle after it
  task automatic reset_under_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    #1;
    check_idle("in reset");
    model_q.delete();
    model_wr = 0;
    model_rd = 0;
    @(negedge clk);
    check_idle("in reset");
    rst_n = 1'b1;
    #1;
    check_idle("at reset release");
    push_percent = 100;
    pop_percent  = 100;
    repeat (2) cycle(1'b1, 1'b1, MODE_NONE);
  endtask

  task automatic drain();
    push_percent = 0;
    pop_percent  = 100;
    while (model_q.size() != 0) begin
      cycle(1'b0, 1'b1, MODE_NONE);
    end
    cycle(1'b0, 1'b1, MODE_NONE);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    model_wr = 0;
    model_rd = 0;
    upsets_done = 0;
    repairs_seen = 0;
    pops_checked = 0;
    full_cycles = 0;
    empty_cycles = 0;
    wait (start);
    random_state = seed;
    phase_offset = random_below(9);
    repeat (3) @(negedge clk);
    check_idle("in reset");
    rst_n = 1'b1;
    #1;
    check_idle("at reset release");

    // lap-length copies while a pointer is zero, where the range check matters
    if (!LAP_IS_POW2) begin
      push_percent = 100;
      pop_percent  = 0;
      repeat (3) cycle(1'b1, 1'b0, MODE_NONE);
      cycle(1'b0, 1'b0, MODE_RD_LAP);
      push_percent = 50;
      pop_percent  = 50;
      while ((model_wr != 0) || (model_q.size() == 0)) begin
        cycle(1'b1, 1'b1, MODE_NONE);
      end
      cycle(1'b0, 1'b0, MODE_WR_LAP);
    end

    // traffic with upsets, every mix of push and pop rates in turn
    for (int i = 0; i < CYCLES; i++) begin
      if (i == CYCLES / 2) begin
        reset_under_traffic();
      end
      if (i % PHASE_CYCLES == 0) begin
        push_percent = 10 + 40 * ((i / PHASE_CYCLES + phase_offset) % 3);
        pop_percent  = 10 + 40 * (((i / PHASE_CYCLES + phase_offset) / 3) % 3);
      end
      cycle(1'b1, 1'b1, ((i % UPSET_GAP) == UPSET_GAP - 1) ? MODE_RANDOM : MODE_NONE);
    end
    drain();

    // unsettleable upset with entries held
    push_percent = 100;
    pop_percent  = 0;
    repeat (3) cycle(1'b1, 1'b0, MODE_NONE);
    cycle(1'b0, 1'b0, MODE_FATAL);
    push_percent = 50;
    pop_percent  = 50;
    repeat (200) cycle(1'b1, 1'b1, MODE_NONE);
    drain();

    if ((repairs_seen != upsets_done) || (upsets_done == 0)) begin
      $error("DEPTH %0d: %0d upsets but %0d repairs", DEPTH, upsets_done, repairs_seen);
      $fatal(1, "repair count");
    end
    if ((full_cycles == 0) || (empty_cycles == 0)) begin
      $error("DEPTH %0d: full for %0d cycles and empty for %0d", DEPTH, full_cycles, empty_cycles);
      $fatal(1, "occupancy range");
    end
    $display("fifo DEPTH %0d WIDTH %0d: %0d pops checked, %0d upsets repaired, %0d cycles full",
             DEPTH, WIDTH, pops_checked, repairs_seen, full_cycles);
    done = 1'b1;
  end

endmodule

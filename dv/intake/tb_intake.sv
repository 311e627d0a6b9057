// =============================================================================
// tb_intake.sv : intake queues, rejects, ring and recovery
// =============================================================================

`timescale 1ns / 1ps

module tb_intake;
  import lsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TEST_QUEUES = 8;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic        [    DESC_W-1:0] s_axis_desc_tdata = '0;
  logic                         s_axis_desc_tvalid = 1'b0;
  logic                         s_axis_desc_tready;
  logic                         regs_all_enable = 1'b0;
  logic        [NUM_QUEUES-1:0] regs_intake_queue_enable = '0;
  logic        [    ADDR_W-1:0] regs_intake_ring_base = '0;
  logic        [           3:0] regs_intake_ring_size = '0;
  logic        [          15:0] regs_intake_ring_cons = '0;
  logic                         regs_intake_ring_clear = 1'b0;
  logic        [          31:0] regs_intake_coalesce = 32'h1;
  logic        [          15:0] intake_regs_ring_prod;
  logic                         intake_regs_irq_completion;
  logic                         intake_regs_busy;
  logic                         intake_regs_event_valid;
  lsh_event_t                   intake_regs_event;
  logic        [NUM_QUEUES-1:0] intake_sched_nonempty;
  logic                         sched_intake_peek_valid = 1'b0;
  logic        [   QUEUE_W-1:0] sched_intake_peek_queue = '0;
  logic                         intake_sched_peek_ready;
  logic                         intake_sched_head_valid;
  lsh_desc_t                    intake_sched_head;
  logic                         sched_intake_pop = 1'b0;
  logic                         intake_output_reject_valid;
  logic                         intake_output_reject_ready = 1'b0;
  lsh_reject_t                  intake_output_reject;
  logic        [    ADDR_W-1:0] intake_output_ring_addr;
  logic                         intake_output_ring_phase;
  logic                         intake_output_ring_space;
  logic                         output_intake_ring_advance = 1'b0;

  lsh_intake u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_desc_tdata         (s_axis_desc_tdata),
      .s_axis_desc_tvalid        (s_axis_desc_tvalid),
      .s_axis_desc_tready        (s_axis_desc_tready),
      .regs_all_enable           (regs_all_enable),
      .regs_intake_queue_enable  (regs_intake_queue_enable),
      .regs_intake_ring_base     (regs_intake_ring_base),
      .regs_intake_ring_size     (regs_intake_ring_size),
      .regs_intake_ring_cons     (regs_intake_ring_cons),
      .regs_intake_ring_clear    (regs_intake_ring_clear),
      .regs_intake_coalesce      (regs_intake_coalesce),
      .intake_regs_ring_prod     (intake_regs_ring_prod),
      .intake_regs_irq_completion(intake_regs_irq_completion),
      .intake_regs_busy          (intake_regs_busy),
      .intake_regs_event_valid   (intake_regs_event_valid),
      .intake_regs_event         (intake_regs_event),
      .intake_sched_nonempty     (intake_sched_nonempty),
      .sched_intake_peek_valid   (sched_intake_peek_valid),
      .sched_intake_peek_queue   (sched_intake_peek_queue),
      .intake_sched_peek_ready   (intake_sched_peek_ready),
      .intake_sched_head_valid   (intake_sched_head_valid),
      .intake_sched_head         (intake_sched_head),
      .sched_intake_pop          (sched_intake_pop),
      .intake_output_reject_valid(intake_output_reject_valid),
      .intake_output_reject_ready(intake_output_reject_ready),
      .intake_output_reject      (intake_output_reject),
      .intake_output_ring_addr   (intake_output_ring_addr),
      .intake_output_ring_phase  (intake_output_ring_phase),
      .intake_output_ring_space  (intake_output_ring_space),
      .output_intake_ring_advance(output_intake_ring_advance)
  );

  always #1 clk = !clk;

  // ===========================================================================
  // Watchdog and failure
  // ===========================================================================

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  task automatic fail(input string message);
    $error("%s", message);
    $fatal(1, "FAILED: %s", message);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Inputs change at the falling edge and outputs are sampled half a phase
  // later, so no sample races the flops at the rising edge.
  task automatic sample_point();
    @(negedge clk);
    #0.5;
  endtask

  // wait until valid meets ready, returning just after that rising edge
  task automatic wait_desc_ready();
    #0.5;
    while (!s_axis_desc_tready) sample_point();
    @(posedge clk);
  endtask

  task automatic wait_peek_ready();
    #0.5;
    while (!intake_sched_peek_ready) sample_point();
    @(posedge clk);
  endtask

  // Corruptions are forced for a moment and released, so the register keeps
  // the bad value until its next clock edge.
  logic        [4:0] ptr_corrupt;
  logic        [2:0] state_corrupt;

  // ===========================================================================
  // Reference queues
  // ===========================================================================

  lsh_desc_t         model_queue        [NUM_QUEUES] [$];
  lsh_reject_t       model_reject       [         $];
  int                rejects_seen = 0;
  int                heads_checked = 0;
  int                accepted = 0;

  // ===========================================================================
  // Descriptor source
  // ===========================================================================

  bit                allow_full = 1'b1;
  bit                source_gaps = 1'b1;

  function automatic lsh_desc_t random_desc(input int queue, input int bad_kind);
    lsh_desc_t desc;
    int reserved_bit;
    desc = lsh_desc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    desc.opcode = DESC_OP_RECOVER;
    desc.queue = QUEUE_W'(queue);
    desc.rebuild = '0;
    desc.stripe_map = '0;
    desc.reserved_hi = '0;
    desc.dest_addr[4:0] = '0;
    unique case (bad_kind)
      1: desc.opcode = 4'($urandom_range(3, 15));
      2: desc.stripe_map = STRIPE_MAP_W'($urandom_range(1, NUM_STRIPE_MAPS - 1));
      3: begin
        reserved_bit = $urandom_range(0, 13);
        desc.reserved_hi[reserved_bit] = 1'b1;
      end
      4: desc.dest_addr[$urandom_range(0, 4)] = 1'b1;
      default: ;
    endcase
    return desc;
  endfunction

  // classifies a descriptor at its acceptance, in the order of the checks
  task automatic model_accept(input lsh_desc_t desc, input int bad_kind);
    lsh_reject_t reject;
    reject.tag   = desc.tag;
    reject.queue = desc.queue;
    if (bad_kind != 0) begin
      reject.status = ST_BAD_DESCRIPTOR;
      model_reject.push_back(reject);
    end else if (!regs_intake_queue_enable[desc.queue]) begin
      reject.status = ST_QUEUE_DISABLED;
      model_reject.push_back(reject);
    end else if (model_queue[desc.queue].size() == QUEUE_DEPTH) begin
      reject.status = ST_QUEUE_FULL;
      model_reject.push_back(reject);
    end else begin
      model_queue[desc.queue].push_back(desc);
      accepted++;
    end
  endtask

  task automatic send_desc(input int queue, input int bad_kind);
    lsh_desc_t desc;
    desc = random_desc(queue, bad_kind);
    @(negedge clk);
    s_axis_desc_tdata  = desc;
    s_axis_desc_tvalid = 1'b1;
    wait_desc_ready();
    model_accept(desc, bad_kind);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;
    s_axis_desc_tdata  = '0;
  endtask

  // Bit 14 (noagg) is legal, and bit 15 (rebuild) makes a stripe map in bits
  // 73:72 legal. The bits are set in the raw beat, so that the package's field
  // positions are checked as well.
  int noagg_heads;
  int rebuild_heads;

  task automatic send_low_bits(input int queue, input bit noagg, input bit rebuild,
                               input logic [1:0] stripe_map);
    logic [DESC_W-1:0] raw;
    raw = random_desc(queue, 0);
    raw[14] = noagg;
    raw[15] = rebuild;
    raw[73:72] = stripe_map;
    @(negedge clk);
    s_axis_desc_tdata  = raw;
    s_axis_desc_tvalid = 1'b1;
    wait_desc_ready();
    model_accept(lsh_desc_t'(raw), (!rebuild && (stripe_map != '0)) ? 2 : 0);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;
    s_axis_desc_tdata  = '0;
  endtask

  // one descriptor of a given opcode, refused unless the opcode is legal
  task automatic send_opcode(input int queue, input logic [3:0] opcode);
    lsh_desc_t desc;
    desc = random_desc(queue, 0);
    desc.opcode = opcode;
    @(negedge clk);
    s_axis_desc_tdata  = desc;
    s_axis_desc_tvalid = 1'b1;
    wait_desc_ready();
    model_accept(desc, (opcode inside {DESC_OP_RECOVER, DESC_OP_FIRST_PASS}) ? 0 : 1);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;
    s_axis_desc_tdata  = '0;
  endtask

  task automatic send_random(input int count);
    for (int n = 0; n < count; n++) begin
      int queue;
      int bad_kind;
      queue = $urandom_range(0, TEST_QUEUES - 1);
      bad_kind = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 4) : 0;
      if (!allow_full && (model_queue[queue].size() == QUEUE_DEPTH) && (bad_kind == 0) &&
          regs_intake_queue_enable[queue]) begin
        bad_kind = $urandom_range(1, 4);
      end
      send_desc(queue, bad_kind);
      if (source_gaps && ($urandom_range(0, 3) == 0)) wait_cycles($urandom_range(1, 4));
    end
  endtask

  // ===========================================================================
  // Reject consumer
  // ===========================================================================

  bit reject_stall = 1'b0;

  always begin
    @(negedge clk);
    intake_output_reject_ready = !reject_stall && ($urandom_range(0, 2) != 0);
    #0.5;
    if (rst_n && intake_output_reject_valid && intake_output_reject_ready) begin
      lsh_reject_t expected;
      if (model_reject.size() == 0)
        fail($sformatf(
             "unexpected reject tag %h queue %0d status %0d",
             intake_output_reject.tag,
             intake_output_reject.queue,
             intake_output_reject.status
             ));
      expected = model_reject.pop_front();
      if (intake_output_reject !== expected) begin
        fail($sformatf(
             "reject tag %h queue %0d status %0d, expected tag %h queue %0d status %0d",
             intake_output_reject.tag,
             intake_output_reject.queue,
             intake_output_reject.status,
             expected.tag,
             expected.queue,
             expected.status
             ));
      end
      rejects_seen++;
    end
  end

  // ===========================================================================
  // Scheduler model
  // ===========================================================================

  bit sched_run = 1'b0;
  bit sched_idle = 1'b1;

  task automatic peek_queue(input int queue, output lsh_desc_t head);
    @(negedge clk);
    sched_intake_peek_valid = 1'b1;
    sched_intake_peek_queue = QUEUE_W'(queue);
    wait_peek_ready();
    @(negedge clk);
    sched_intake_peek_valid = 1'b0;
    #0.5;
    while (!intake_sched_head_valid) sample_point();
    head = intake_sched_head;
  endtask

  task automatic pop_queue(input int queue);
    @(negedge clk);
    sched_intake_pop = 1'b1;
    void'(model_queue[queue].pop_front());
    @(negedge clk);
    sched_intake_pop = 1'b0;
  endtask

  initial begin
    forever begin
      sample_point();
      if (sched_run && (intake_sched_nonempty != '0)) begin
        int queue;
        lsh_desc_t head;
        sched_idle = 1'b0;
        do queue = $urandom_range(0, NUM_QUEUES - 1); while (!intake_sched_nonempty[queue]);
        peek_queue(queue, head);
        if (model_queue[queue].size() == 0) fail($sformatf("head from empty queue %0d", queue));
        if (head !== model_queue[queue][0]) begin
          fail($sformatf(
               "queue %0d head tag %h, expected %h", queue, head.tag, model_queue[queue][0].tag));
        end
        heads_checked++;
        if (head.no_aggressor) noagg_heads++;
        if (head.rebuild) rebuild_heads++;
        if ($urandom_range(0, 3) != 0) begin
          wait_cycles($urandom_range(0, 2));
          pop_queue(queue);
        end
        sched_idle = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Event monitor
  // ===========================================================================

  lsh_event_t events_seen[$];

  always begin
    sample_point();
    if (rst_n && intake_regs_event_valid) events_seen.push_back(intake_regs_event);
  end

  task automatic expect_event(input lsh_event_e code, input int slot);
    lsh_event_t ev;
    if (events_seen.size() == 0) fail($sformatf("no event, expected code %0d", code));
    ev = events_seen.pop_front();
    if ((ev.unit != UNIT_INTAKE) || (ev.code != code) || (ev.slot != SLOT_W'(slot))) begin
      fail($sformatf(
           "event unit %0d slot %0d code %0d, expected slot %0d code %0d",
           ev.unit,
           ev.slot,
           ev.code,
           slot,
           code
           ));
    end
  endtask

  // ===========================================================================
  // Drain
  // ===========================================================================

  task automatic drain();
    int total;
    sched_run = 1'b1;
    do begin
      wait_cycles(20);
      total = 0;
      for (int q = 0; q < NUM_QUEUES; q++) total += model_queue[q].size();
    end while ((total != 0) || (model_reject.size() != 0) || !sched_idle);
    wait_cycles(5);
    if (intake_sched_nonempty != '0) fail("queues not empty after drain");
    if (intake_regs_busy) fail("busy after drain");
  endtask

  // ===========================================================================
  // Ring model
  // ===========================================================================

  int irq_pulses = 0;

  always begin
    sample_point();
    if (rst_n && intake_regs_irq_completion) irq_pulses++;
  end

  task automatic ring_check(input int prod, input int phase, input logic [ADDR_W-1:0] base,
                            input int size_log2, input int cons);
    logic [ADDR_W-1:0] addr;
    bit space;
    addr  = base + ADDR_W'(32 * prod);
    space = (((prod + 1) % (1 << size_log2)) != cons);
    if ((intake_regs_ring_prod !== 16'(prod)) || (intake_output_ring_phase !== 1'(phase)) ||
        (intake_output_ring_addr !== addr) || (intake_output_ring_space !== space)) begin
      fail($sformatf(
           "ring prod %0d phase %0d addr %h space %0d, expected %0d %0d %h %0d",
           intake_regs_ring_prod,
           intake_output_ring_phase,
           intake_output_ring_addr,
           intake_output_ring_space,
           prod,
           phase,
           addr,
           space
           ));
    end
  endtask

  task automatic ring_advance();
    @(negedge clk);
    output_intake_ring_advance = 1'b1;
    @(negedge clk);
    output_intake_ring_advance = 1'b0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    if (s_axis_desc_tready) fail("ready while disabled");

    // fill with no pops: full, disabled and bad descriptors
    regs_intake_queue_enable = 32'hFFFF_FF9F;
    regs_all_enable = 1'b1;
    @(posedge clk);
    send_random(200);
    for (int n = 0; n < 20; n++) send_desc(0, 0);
    wait_cycles(10);
    if (model_reject.size() != 0) fail("rejects left after fill");
    for (int q = 0; q < TEST_QUEUES; q++) begin
      if (intake_sched_nonempty[q] != (model_queue[q].size() != 0)) begin
        fail($sformatf("queue %0d nonempty flag", q));
      end
    end
    drain();
    $display("fill and drain: ok, %0d accepted, %0d rejected", accepted, rejects_seen);

    // tready stays low while a reject waits
    reject_stall = 1'b1;
    send_desc(1, 2);
    wait_cycles(2);
    @(negedge clk);
    s_axis_desc_tdata  = random_desc(1, 0);
    s_axis_desc_tvalid = 1'b1;
    repeat (10) begin
      sample_point();
      if (s_axis_desc_tready) fail("ready while a reject waits");
    end
    reject_stall = 1'b0;
    wait_desc_ready();
    model_accept(s_axis_desc_tdata, 0);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;

    // traffic with peeks and pops, then a pause of the enable
    allow_full = 1'b0;
    sched_run = 1'b1;
    send_random(600);
    regs_all_enable = 1'b0;
    @(negedge clk);
    s_axis_desc_tdata  = random_desc(2, 0);
    s_axis_desc_tvalid = 1'b1;
    repeat (20) begin
      sample_point();
      if (s_axis_desc_tready) fail("ready while disabled");
    end
    @(negedge clk);
    regs_all_enable = 1'b1;
    wait_desc_ready();
    model_accept(s_axis_desc_tdata, 0);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;

    // back-to-back descriptors
    source_gaps = 1'b0;
    send_random(300);
    source_gaps = 1'b1;
    drain();
    $display("traffic: ok, %0d accepted, %0d rejected, %0d heads", accepted, rejects_seen,
             heads_checked);

    // no-aggressor descriptors
    noagg_heads = 0;
    for (int n = 0; n < 16; n++) send_low_bits(n % 4, n[0], 1'b0, 2'd0);
    drain();
    if (noagg_heads < 8) fail($sformatf("%0d no-aggressor heads, expected 8 or more", noagg_heads));
    $display("no-aggressor bit: ok");

    // rebuild with every stripe map, and a stripe map without rebuild
    begin
      int rejects_before;
      int accepted_before;
      rejects_before  = rejects_seen;
      accepted_before = accepted;
      rebuild_heads   = 0;
      for (int n = 0; n < 8; n++) send_low_bits(n % 4, n[2], 1'b1, 2'(n));
      for (int n = 1; n < 4; n++) send_low_bits(n, n[0], 1'b0, 2'(n));
      wait_cycles(10);
      if (accepted != accepted_before + 8) fail("rebuild descriptors not admitted");
      drain();
      if (rejects_seen != rejects_before + 3) fail("stripe maps without rebuild not refused");
      if (rebuild_heads < 8)
        fail($sformatf("%0d rebuild heads, expected 8 or more", rebuild_heads));
    end
    $display("rebuild bit and stripe map: ok");

    // pointer copies corrupted under traffic
    sched_run = 1'b0;
    wait_cycles(5);
    for (int n = 0; n < 6; n++) send_desc(3, 0);
    wait_cycles(5);
    events_seen.delete();
    @(negedge clk);
    ptr_corrupt = u_dut.g_queue[3].u_ptrs.wr_ptr_copy_a_q ^ 5'b00110;
    force u_dut.g_queue[3].u_ptrs.wr_ptr_copy_a_q = ptr_corrupt;
    #0.2 release u_dut.g_queue[3].u_ptrs.wr_ptr_copy_a_q;
    wait_cycles(3);
    expect_event(EV_PTR_REPAIRED, 3);
    @(negedge clk);
    ptr_corrupt = u_dut.g_queue[3].u_ptrs.rd_ptr_copy_b_q ^ 5'b00001;
    force u_dut.g_queue[3].u_ptrs.rd_ptr_copy_b_q = ptr_corrupt;
    #0.2 release u_dut.g_queue[3].u_ptrs.rd_ptr_copy_b_q;
    wait_cycles(3);
    expect_event(EV_PTR_REPAIRED, 3);
    send_random(100);
    drain();
    $display("pointer repair: ok");

    // peek state forced illegal, idle and with a peek in hand
    sched_run = 1'b0;
    wait_cycles(5);
    for (int n = 0; n < 4; n++) send_desc(4, 0);
    wait_cycles(5);
    events_seen.delete();
    @(negedge clk);
    state_corrupt = 3'b011;
    force u_dut.peek_state_q = state_corrupt;
    #0.2 release u_dut.peek_state_q;
    wait_cycles(3);
    expect_event(EV_FSM_ILLEGAL, 0);
    begin
      lsh_desc_t head;
      @(negedge clk);
      sched_intake_peek_valid = 1'b1;
      sched_intake_peek_queue = QUEUE_W'(4);
      wait_peek_ready();
      @(negedge clk);
      sched_intake_peek_valid = 1'b0;
      state_corrupt = 3'b000;
      force u_dut.peek_state_q = state_corrupt;
      #0.2 release u_dut.peek_state_q;
      #0.3;
      while (!intake_sched_head_valid) sample_point();
      head = intake_sched_head;
      if (head !== model_queue[4][0]) fail("replayed head");
      pop_queue(4);
    end
    expect_event(EV_FSM_ILLEGAL, 4);

    // upset in the delivery cycle: the head is read again and given once
    begin
      lsh_desc_t head;
      int        heads;
      @(negedge clk);
      sched_intake_peek_valid = 1'b1;
      sched_intake_peek_queue = QUEUE_W'(4);
      wait_peek_ready();
      @(negedge clk);
      sched_intake_peek_valid = 1'b0;
      @(negedge clk);
      if (u_dut.peek_state_q != 3'b100) fail("peek not in its delivery cycle");
      state_corrupt = 3'b110;
      force u_dut.peek_state_q = state_corrupt;
      #0.2 release u_dut.peek_state_q;
      heads = 0;
      for (int n = 0; n < 8; n++) begin
        sample_point();
        if (intake_sched_head_valid) begin
          heads++;
          head = intake_sched_head;
        end
      end
      if (heads != 1) fail($sformatf("%0d heads after an upset delivery", heads));
      if (head !== model_queue[4][0]) fail("head after an upset delivery");
      pop_queue(4);
    end
    expect_event(EV_FSM_ILLEGAL, 4);
    drain();
    $display("peek recovery: ok");

    // completion ring
    sched_run = 1'b0;
    begin
      logic [ADDR_W-1:0] base;
      int prod;
      int phase;
      int cons;
      base = 40'h12_3456_7800;
      regs_intake_ring_base = base;
      regs_intake_ring_size = 4'd3;
      regs_intake_ring_cons = '0;
      @(negedge clk);
      regs_intake_ring_clear = 1'b1;
      @(negedge clk);
      regs_intake_ring_clear = 1'b0;
      prod = 0;
      phase = 1;
      cons = 0;
      for (int n = 0; n < 60; n++) begin
        ring_check(prod, phase, base, 3, cons);
        if (intake_output_ring_space && ($urandom_range(0, 2) != 0)) begin
          ring_advance();
          prod = (prod + 1) % 8;
          if (prod == 0) phase = 1 - phase;
        end else if (cons != prod) begin
          @(negedge clk);
          cons = (cons + 1) % 8;
          regs_intake_ring_cons = 16'(cons);
        end
        @(negedge clk);
      end
      $display("ring indices: ok");

      // coalescing by count, then by timer
      regs_intake_coalesce = 32'h0000_0003;
      @(negedge clk);
      regs_intake_ring_clear = 1'b1;
      regs_intake_ring_cons  = '0;
      @(negedge clk);
      regs_intake_ring_clear = 1'b0;
      wait_cycles(2);
      irq_pulses = 0;
      for (int n = 0; n < 7; n++) ring_advance();
      wait_cycles(3);
      if (irq_pulses != 2) fail($sformatf("count coalescing gave %0d pulses", irq_pulses));
      regs_intake_coalesce = {24'd40, 8'd100};
      wait_cycles(20);
      if (irq_pulses != 2) fail("timer fired early");
      wait_cycles(30);
      if (irq_pulses != 3) fail($sformatf("timer coalescing gave %0d pulses", irq_pulses));
      wait_cycles(100);
      if (irq_pulses != 3) fail("timer fired twice");
      $display("coalescing: ok");
    end

    // reset with descriptors queued, a reject waiting and one in flight
    sched_run = 1'b0;
    reject_stall = 1'b1;
    for (int n = 0; n < 5; n++) send_desc(2, 0);
    send_desc(2, 3);
    wait_cycles(2);
    @(negedge clk);
    s_axis_desc_tdata  = random_desc(2, 0);
    s_axis_desc_tvalid = 1'b1;
    if (intake_regs_ring_prod == '0) fail("ring index should be nonzero before reset");
    @(negedge clk);
    rst_n = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) model_queue[q].delete();
    model_reject.delete();
    repeat (3) begin
      sample_point();
      if (s_axis_desc_tready || intake_sched_peek_ready || intake_output_reject_valid ||
          intake_sched_head_valid || intake_regs_event_valid) begin
        fail("port active in reset");
      end
    end
    reject_stall = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    if (!s_axis_desc_tready || !intake_sched_peek_ready) fail("port closed after reset");
    if ((intake_sched_nonempty != '0) || intake_regs_busy) fail("state left after reset");
    if ((intake_regs_ring_prod != '0) || !intake_output_ring_phase) fail("ring after reset");
    @(posedge clk);
    model_accept(s_axis_desc_tdata, 0);
    @(negedge clk);
    s_axis_desc_tvalid = 1'b0;
    send_random(100);
    drain();
    $display("reset under traffic: ok");

    // first-pass opcode is taken and delivered as sent, opcode 3 is refused
    sched_run = 1'b0;
    wait_cycles(5);
    begin
      int rejects_before;
      int accepted_before;
      rejects_before  = rejects_seen;
      accepted_before = accepted;
      send_opcode(1, DESC_OP_FIRST_PASS);
      send_opcode(1, 4'h3);
      send_opcode(2, DESC_OP_FIRST_PASS);
      send_opcode(1, DESC_OP_RECOVER);
      wait_cycles(10);
      if (accepted != accepted_before + 3) fail("first-pass descriptors not admitted");
      drain();
      if (rejects_seen != rejects_before + 1) fail("opcode 3 not refused once");
    end
    $display("first-pass opcode: ok");

    if (model_reject.size() != 0) fail("rejects missing");
    $display("TEST PASSED");
    $finish;
  end

endmodule

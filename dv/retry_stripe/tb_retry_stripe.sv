// =============================================================================
// tb_retry_stripe.sv : stripe map check and accumulator grant
// =============================================================================

`timescale 1ns / 1ps

module tb_retry_stripe;
  import lsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_BANKS = 2;
  localparam int POOL_CHANNELS = 3;
  localparam int POOL_DIES = 2;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b0;
  logic                                                regs_all_tbl_wr_valid = 1'b0;
  lsh_tbl_wr_t                                         regs_all_tbl_wr = '0;
  logic                                                check_valid = 1'b0;
  logic              [        SLOT_W-1:0]              check_slot = '0;
  logic                                                check_bank = 1'b0;
  logic              [  STRIPE_MAP_W-1:0]              check_map = '0;
  logic              [               3:0]              check_channel = '0;
  logic              [               3:0]              check_die = '0;
  logic                                                check_done_valid;
  logic              [        SLOT_W-1:0]              check_done_slot;
  logic                                                check_done_usable;
  logic              [STRIPE_ENTRIES-1:0]              check_done_members;
  logic                                                check_done_even;
  logic                                                entry_bank = 1'b0;
  logic              [  STRIPE_MAP_W-1:0]              entry_map = '0;
  logic              [STRIPE_ENTRY_W-1:0]              entry_index = '0;
  lsh_stripe_entry_t                                   entry;
  logic              [     NUM_SLOTS-1:0]              wait_mask = '0;
  logic              [     NUM_SLOTS-1:0][QUEUE_W-1:0] slot_queue = '0;
  logic                                                grant_valid;
  logic              [        SLOT_W-1:0]              grant_slot;
  logic                                                grant_take = 1'b0;

  lsh_retry_stripe u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
      .regs_all_tbl_wr      (regs_all_tbl_wr),
      .check_valid          (check_valid),
      .check_slot           (check_slot),
      .check_bank           (check_bank),
      .check_map            (check_map),
      .check_channel        (check_channel),
      .check_die            (check_die),
      .check_done_valid     (check_done_valid),
      .check_done_slot      (check_done_slot),
      .check_done_usable    (check_done_usable),
      .check_done_members   (check_done_members),
      .check_done_even      (check_done_even),
      .entry_bank           (entry_bank),
      .entry_map            (entry_map),
      .entry_index          (entry_index),
      .entry                (entry),
      .wait_mask            (wait_mask),
      .slot_queue           (slot_queue),
      .grant_valid          (grant_valid),
      .grant_slot           (grant_slot),
      .grant_take           (grant_take)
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
    repeat (count) @(negedge clk);
  endtask

  // The answer delay and the grant's view of wait_mask are fixed by the
  // module, and 1 to 3 cycles is the allowed answer delay.
  int                check_latency;
  int                grant_latency;

  // ===========================================================================
  // Reference maps
  // ===========================================================================

  lsh_stripe_entry_t ref_map       [NUM_BANKS][NUM_STRIPE_MAPS][STRIPE_ENTRIES];
  bit                ref_written   [NUM_BANKS][NUM_STRIPE_MAPS][STRIPE_ENTRIES];

  // A STRIPE write names entry e of map m as index 16m + e and carries the
  // entry in data bits 9:0.
  always @(posedge clk) begin
    if (rst_n && regs_all_tbl_wr_valid && (regs_all_tbl_wr.table_id == TBL_STRIPE)) begin
      int map;
      int index;
      map = int'(regs_all_tbl_wr.index) / STRIPE_ENTRIES;
      index = int'(regs_all_tbl_wr.index) % STRIPE_ENTRIES;
      ref_map[regs_all_tbl_wr.bank][map][index] = regs_all_tbl_wr.data[9:0];
      ref_written[regs_all_tbl_wr.bank][map][index] = 1'b1;
    end
  end

  // ===========================================================================
  // Reference map check
  // ===========================================================================

  typedef struct {
    bit distinct;
    bit one_parity;
    bit own_data;
    bit other_data;
  } rules_t;

  typedef struct {
    int                        stamp;
    int                        slot;
    bit                        usable;
    logic [STRIPE_ENTRIES-1:0] members;
    bit                        even;
    rules_t                    rules;
  } answer_t;

  function automatic bit same_die(input lsh_stripe_entry_t a, input int channel, input int die);
    return (int'(a.channel) == channel) && (int'(a.die) == die);
  endfunction

  // The four rules, the members (valid entries other than the job's own) and
  // the parity of N (valid entries without the parity bit)
  function automatic answer_t ref_check(input lsh_stripe_entry_t map[STRIPE_ENTRIES],
                                        input int channel, input int die);
    answer_t answer;
    int      parity_entries;
    int      own_data_entries;
    int      other_data_entries;
    int      data_entries;
    parity_entries = 0;
    own_data_entries = 0;
    other_data_entries = 0;
    data_entries = 0;
    answer.rules.distinct = 1'b1;
    answer.members = '0;
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      int named;
      if (!map[e].valid) continue;
      named = 0;
      for (int f = 0; f < STRIPE_ENTRIES; f++) begin
        if (map[f].valid && same_die(map[f], map[e].channel, map[e].die)) named++;
      end
      if (named > 1) answer.rules.distinct = 1'b0;
      if (!same_die(map[e], channel, die)) answer.members[e] = 1'b1;
      if (map[e].parity) begin
        parity_entries++;
      end else begin
        data_entries++;
        if (same_die(map[e], channel, die)) own_data_entries++;
        else other_data_entries++;
      end
    end
    answer.rules.one_parity = (parity_entries == 1);
    answer.rules.own_data = (own_data_entries >= 1);
    answer.rules.other_data = (other_data_entries >= 1);
    answer.usable = answer.rules.distinct && answer.rules.one_parity && answer.rules.own_data &&
        answer.rules.other_data;
    answer.even = (data_entries % 2 == 0);
    return answer;
  endfunction

  // ===========================================================================
  // Map check driver and monitor
  // ===========================================================================

  answer_t expected_answers    [$];
  int      answers_checked = 0;
  int      usable_seen = 0;
  int      rule_alone_failed   [4] = '{0, 0, 0, 0};
  int      even_seen           [2] = '{0, 0};

  // Drives one table write and one request for the next rising edge. The
  // request is answered from the map as it stands before that write.
  task automatic drive_cycle(input bit write_valid, input lsh_tbl_wr_t write, input bit request,
                             input int slot, input int bank, input int map, input int channel,
                             input int die);
    @(negedge clk);
    regs_all_tbl_wr_valid = write_valid;
    regs_all_tbl_wr       = write;
    check_valid           = request;
    check_slot            = SLOT_W'(slot);
    check_bank            = 1'(bank);
    check_map             = STRIPE_MAP_W'(map);
    check_channel         = 4'(channel);
    check_die             = 4'(die);
    if (request) begin
      answer_t answer;
      answer       = ref_check(ref_map[bank][map], channel, die);
      answer.stamp = cycle;
      answer.slot  = slot;
      expected_answers.push_back(answer);
    end
  endtask

  task automatic idle_cycle();
    drive_cycle(1'b0, '0, 1'b0, 0, 0, 0, 0, 0);
  endtask

  function automatic lsh_tbl_wr_t stripe_write(input int bank, input int map, input int index,
                                               input lsh_stripe_entry_t value);
    lsh_tbl_wr_t write;
    write.table_id = TBL_STRIPE;
    write.bank = 1'(bank);
    write.index = 10'(STRIPE_ENTRIES * map + index);
    write.data = 32'(value);
    return write;
  endfunction

  task automatic write_map(input int bank, input int map,
                           input lsh_stripe_entry_t value[STRIPE_ENTRIES]);
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      drive_cycle(1'b1, stripe_write(bank, map, e, value[e]), 1'b0, 0, 0, 0, 0, 0);
    end
  endtask

  task automatic request(input int slot, input int bank, input int map, input int channel,
                         input int die);
    drive_cycle(1'b0, '0, 1'b1, slot, bank, map, channel, die);
  endtask

  task automatic drain_answers();
    idle_cycle();
    for (int n = 0; (n < 10) && (expected_answers.size() != 0); n++) idle_cycle();
    if (expected_answers.size() != 0) fail("map check answers missing");
  endtask

  always begin
    @(negedge clk);
    #0.5;
    if (rst_n) begin
      if ((expected_answers.size() != 0) && (expected_answers[0].stamp + check_latency < cycle)) begin
        fail($sformatf("no answer for the request of cycle %0d", expected_answers[0].stamp));
      end
      if (check_done_valid) begin
        answer_t expected;
        if (expected_answers.size() == 0) fail("answer without a request");
        expected = expected_answers.pop_front();
        if (expected.stamp + check_latency != cycle) begin
          fail($sformatf("answer for cycle %0d in cycle %0d", expected.stamp, cycle));
        end
        if ((int'(check_done_slot) != expected.slot) || (check_done_usable !== expected.usable) ||
            (check_done_members !== expected.members) || (check_done_even !== expected.even)) begin
          fail($sformatf(
               "slot %0d: usable %b members %h even %b, expected slot %0d usable %b members %h even %b",
               check_done_slot,
               check_done_usable,
               check_done_members,
               check_done_even,
               expected.slot,
               expected.usable,
               expected.members,
               expected.even
               ));
        end
        answers_checked++;
        if (expected.usable) usable_seen++;
        even_seen[expected.even]++;
        if (!expected.rules.distinct && expected.rules.one_parity && expected.rules.own_data &&
            expected.rules.other_data)
          rule_alone_failed[0]++;
        if (expected.rules.distinct && !expected.rules.one_parity && expected.rules.own_data &&
            expected.rules.other_data)
          rule_alone_failed[1]++;
        if (expected.rules.distinct && expected.rules.one_parity && !expected.rules.own_data &&
            expected.rules.other_data)
          rule_alone_failed[2]++;
        if (expected.rules.distinct && expected.rules.one_parity && expected.rules.own_data &&
            !expected.rules.other_data)
          rule_alone_failed[3]++;
      end
      if (ref_written[entry_bank][entry_map][entry_index] &&
          (entry !== ref_map[entry_bank][entry_map][entry_index])) begin
        fail($sformatf(
             "entry %0d of map %0d bank %0d reads %h, expected %h",
             entry_index,
             entry_map,
             entry_bank,
             entry,
             ref_map[entry_bank][entry_map][entry_index]
             ));
      end
    end
  end

  // ===========================================================================
  // Maps
  // ===========================================================================

  typedef lsh_stripe_entry_t map_t[STRIPE_ENTRIES];

  function automatic lsh_stripe_entry_t make_entry(input bit valid, input bit parity,
                                                   input int channel, input int die);
    lsh_stripe_entry_t value;
    value.valid   = valid;
    value.parity  = parity;
    value.channel = 4'(channel);
    value.die     = 4'(die);
    return value;
  endfunction

  // Invalid entries carry random fields, which must not count.
  function automatic map_t empty_map();
    map_t map;
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      map[e] =
          make_entry(1'b0, 1'($urandom_range(0, 1)), $urandom_range(0, 15), $urandom_range(0, 15));
    end
    return map;
  endfunction

  // Entries drawn from a few dies, so that repeats and the job's own die are
  // frequent
  function automatic map_t random_map();
    map_t map;
    for (int e = 0; e < STRIPE_ENTRIES; e++) begin
      map[e] = make_entry(
          ($urandom_range(
              0, 9
          ) < 4),
          ($urandom_range(
              0, 9
          ) < 2),
          $urandom_range(
              0, POOL_CHANNELS - 1
          ),
          $urandom_range(
              0, POOL_DIES - 1)
      );
    end
    return map;
  endfunction

  // A usable map of distinct dies with one parity entry, or one rule broken
  function automatic map_t shaped_map(input int own_channel, input int own_die, input int broken);
    map_t map;
    int   used    [int];
    int   entries;
    int   slots   [$];
    map = empty_map();
    entries = $urandom_range(3, STRIPE_ENTRIES);
    for (int e = 0; e < STRIPE_ENTRIES; e++) slots.push_back(e);
    slots.shuffle();
    used[16*own_channel+own_die] = 1;
    map[slots[0]] = make_entry(1'b1, 1'b0, own_channel, own_die);
    for (int n = 1; n < entries; n++) begin
      int key;
      do key = $urandom_range(0, 255); while (used.exists(key));
      used[key] = 1;
      map[slots[n]] = make_entry(1'b1, (n == 1), key / 16, key % 16);
    end
    unique case (broken)
      1: map[slots[entries-1]] = make_entry(1'b1, 1'b0, map[slots[1]].channel, map[slots[1]].die);
      2: map[slots[1]].parity = ($urandom_range(0, 1) == 0) ? 1'b0 : 1'b1;
      3: map[slots[0]].valid = 1'b0;
      4: begin
        for (int n = 2; n < entries; n++) map[slots[n]].valid = 1'b0;
      end
      default: ;
    endcase
    // a second parity entry where the first was kept
    if ((broken == 2) && map[slots[1]].parity) map[slots[2]].parity = 1'b1;
    return map;
  endfunction

  // ===========================================================================
  // Directed maps
  // ===========================================================================

  task automatic directed_map(input string name, input map_t map, input int channel, input int die,
                              input bit usable, input logic [STRIPE_ENTRIES-1:0] members,
                              input bit even);
    answer_t reference;
    int      bank;
    int      index;
    bank = $urandom_range(0, NUM_BANKS - 1);
    index = $urandom_range(0, NUM_STRIPE_MAPS - 1);
    reference = ref_check(map, channel, die);
    if ((reference.usable != usable) || (reference.members !== members) ||
        (reference.even != even)) begin
      fail($sformatf("%s: the reference disagrees with the map's stated answer", name));
    end
    write_map(bank, index, map);
    request($urandom_range(0, NUM_SLOTS - 1), bank, index, channel, die);
    drain_answers();
    $display("map %s: ok", name);
  endtask

  task automatic directed_maps();
    map_t map;

    // data (0,0) and (1,0), parity (2,1): usable, N = 2
    map = empty_map();
    map[0] = make_entry(1'b1, 1'b0, 0, 0);
    map[1] = make_entry(1'b1, 1'b0, 1, 0);
    map[2] = make_entry(1'b1, 1'b1, 2, 1);
    directed_map("usable", map, 0, 0, 1'b1, 16'h0006, 1'b1);

    // an invalid entry repeating a die does not count
    map[7] = make_entry(1'b0, 1'b0, 1, 0);
    directed_map("invalid repeat", map, 0, 0, 1'b1, 16'h0006, 1'b1);

    // rule 1: a valid entry repeats a data die, then the parity die
    map[7] = make_entry(1'b1, 1'b0, 1, 0);
    directed_map("repeated data die", map, 0, 0, 1'b0, 16'h0086, 1'b0);
    map[7] = make_entry(1'b1, 1'b0, 2, 1);
    directed_map("repeated parity die", map, 0, 0, 1'b0, 16'h0086, 1'b0);
    map[7] = make_entry(1'b1, 1'b0, 0, 0);
    directed_map("repeated own die", map, 0, 0, 1'b0, 16'h0006, 1'b0);
    map[7] = make_entry(1'b1, 1'b0, 0, 1);
    directed_map("same channel, other die", map, 0, 0, 1'b1, 16'h0086, 1'b0);

    // rule 2: no parity entry, two of them, a parity bit on an invalid entry
    map = empty_map();
    map[3] = make_entry(1'b1, 1'b0, 5, 2);
    map[9] = make_entry(1'b1, 1'b0, 6, 2);
    map[12] = make_entry(1'b1, 1'b0, 7, 2);
    directed_map("no parity", map, 5, 2, 1'b0, 16'h1200, 1'b0);
    map[9].parity  = 1'b1;
    map[12].parity = 1'b1;
    directed_map("two parity", map, 5, 2, 1'b0, 16'h1200, 1'b0);
    map[12].parity = 1'b0;
    map[14]        = make_entry(1'b0, 1'b1, 8, 2);
    directed_map("invalid parity", map, 5, 2, 1'b1, 16'h1200, 1'b1);

    // rule 3: the job's die is missing, is the parity entry, or is invalid
    directed_map("own missing", map, 5, 3, 1'b0, 16'h1208, 1'b1);
    directed_map("own is parity", map, 6, 2, 1'b0, 16'h1008, 1'b1);
    map[3].valid = 1'b0;
    directed_map("own invalid", map, 5, 2, 1'b0, 16'h1200, 1'b0);

    // rule 4: only the job's entry and the parity entry
    map = empty_map();
    map[15] = make_entry(1'b1, 1'b0, 15, 15);
    map[0] = make_entry(1'b1, 1'b1, 0, 15);
    directed_map("no other data", map, 15, 15, 1'b0, 16'h0001, 1'b0);

    // every entry valid, N = 15
    map = empty_map();
    for (int e = 0; e < STRIPE_ENTRIES; e++) map[e] = make_entry(1'b1, (e == 4), e, 15 - e);
    directed_map("full", map, 9, 6, 1'b1, 16'hFDFF, 1'b0);
    directed_map("full, parity own", map, 4, 11, 1'b0, 16'hFFEF, 1'b0);
  endtask

  // ===========================================================================
  // Random maps under table writes
  // ===========================================================================

  map_t random_maps[NUM_BANKS][NUM_STRIPE_MAPS];

  // Requests in most cycles, each beside a possible write of the map it
  // checks, and entry reads in every cycle
  task automatic random_checks(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      bit          write_valid;
      lsh_tbl_wr_t write;
      bit          check;
      int          bank;
      int          map;
      int          own_channel;
      int          own_die;
      write_valid = ($urandom_range(0, 3) == 0);
      write = '0;
      if (write_valid) begin
        int kind;
        kind = $urandom_range(0, 9);
        bank = $urandom_range(0, NUM_BANKS - 1);
        map  = $urandom_range(0, NUM_STRIPE_MAPS - 1);
        if (kind < 7) begin
          write = stripe_write(
              bank,
              map,
              $urandom_range(
                  0, STRIPE_ENTRIES - 1
              ),
              make_entry(
                  ($urandom_range(
                      0, 9
                  ) < 4),
                  ($urandom_range(
                      0, 9
                  ) < 2),
                  $urandom_range(
                      0, POOL_CHANNELS - 1
                  ),
                  $urandom_range(
                      0, POOL_DIES - 1))
          );
        end else begin
          // other tables at the same index leave the maps alone
          write          = stripe_write(bank, map, $urandom_range(0, STRIPE_ENTRIES - 1), '1);
          write.table_id = (kind == 7) ? TBL_NEIGHBOR : (kind == 8) ? TBL_RETRY : TBL_LLR;
        end
      end
      check = ($urandom_range(0, 9) < 7);
      bank  = $urandom_range(0, NUM_BANKS - 1);
      map   = $urandom_range(0, NUM_STRIPE_MAPS - 1);
      if ($urandom_range(0, 1) == 0) begin
        int e;
        e = $urandom_range(0, STRIPE_ENTRIES - 1);
        own_channel = ref_map[bank][map][e].channel;
        own_die = ref_map[bank][map][e].die;
      end else begin
        own_channel = $urandom_range(0, POOL_CHANNELS - 1);
        own_die = $urandom_range(0, POOL_DIES - 1);
      end
      entry_bank  = 1'($urandom_range(0, 1));
      entry_map   = STRIPE_MAP_W'($urandom_range(0, NUM_STRIPE_MAPS - 1));
      entry_index = STRIPE_ENTRY_W'($urandom_range(0, STRIPE_ENTRIES - 1));
      drive_cycle(write_valid, write, check, $urandom_range(0, NUM_SLOTS - 1), bank, map,
                  own_channel, own_die);
    end
    drain_answers();
  endtask

  // Whole maps of each shape, checked back to back while other maps change
  task automatic shaped_checks(input int rounds);
    for (int n = 0; n < rounds; n++) begin
      map_t shape;
      int   bank;
      int   map;
      int   own_channel;
      int   own_die;
      int   broken;
      bank = $urandom_range(0, NUM_BANKS - 1);
      map = $urandom_range(0, NUM_STRIPE_MAPS - 1);
      own_channel = $urandom_range(0, 15);
      own_die = $urandom_range(0, 15);
      broken = n % 5;
      shape = (n % 7 == 6) ? random_map() : shaped_map(own_channel, own_die, broken);
      write_map(bank, map, shape);
      for (int k = 0; k < 3; k++) begin
        request($urandom_range(0, NUM_SLOTS - 1), bank, map, own_channel, own_die);
      end
      request($urandom_range(0, NUM_SLOTS - 1), 1 - bank, map, own_channel, own_die);
    end
    drain_answers();
  endtask

  // ===========================================================================
  // Reference grant
  // ===========================================================================

  int ref_last_queue;
  int ref_last_slot  [NUM_QUEUES];

  // Round robin over queues from the one after the queue granted last, and
  // in that queue over its slots from the one after the slot it was last
  // granted
  function automatic int ref_grant(input logic [NUM_SLOTS-1:0] waiting,
                                   input logic [NUM_SLOTS-1:0][QUEUE_W-1:0] queue_of);
    for (int k = 1; k <= NUM_QUEUES; k++) begin
      int queue;
      queue = (ref_last_queue + k) % NUM_QUEUES;
      for (int j = 1; j <= NUM_SLOTS; j++) begin
        int slot;
        slot = (ref_last_slot[queue] + j) % NUM_SLOTS;
        if (waiting[slot] && (int'(queue_of[slot]) == queue)) return slot;
      end
    end
    return -1;
  endfunction

  task automatic ref_grant_reset();
    ref_last_queue = NUM_QUEUES - 1;
    for (int q = 0; q < NUM_QUEUES; q++) ref_last_slot[q] = NUM_SLOTS - 1;
  endtask

  // ===========================================================================
  // Grant driver
  // ===========================================================================

  // Waiting jobs of the model: queue of each slot, -1 when the slot does not wait
  int                                waiter_queue    [NUM_SLOTS];
  logic [NUM_SLOTS-1:0]              mask_history    [        $];
  logic [NUM_SLOTS-1:0][QUEUE_W-1:0] queue_history   [        $];
  int                                take_history    [        $];
  int                                busy_left = 0;
  int                                granted         [        $];
  int                                takes = 0;
  int                                takes_with_peers[        4] = '{0, 0, 0, 0};
  int                                idle_shown = 0;

  // One cycle of the caller: wait_mask and slot_queue of the waiters, the
  // queues of other slots at random, and a take while the accumulator is free
  task automatic grant_cycle(input bit random_exits);
    logic [NUM_SLOTS-1:0]              mask;
    logic [NUM_SLOTS-1:0][QUEUE_W-1:0] queues;
    bit                                take;
    @(negedge clk);
    if (random_exits) begin
      // a waiting job aborted before its grant
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if ((waiter_queue[s] >= 0) && ($urandom_range(0, 299) == 0)) waiter_queue[s] = -1;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      mask[s]   = (waiter_queue[s] >= 0);
      queues[s] = mask[s] ? QUEUE_W'(waiter_queue[s]) : QUEUE_W'($urandom());
    end
    wait_mask  = mask;
    slot_queue = queues;
    grant_take = (busy_left == 0);
    mask_history.push_front(mask);
    queue_history.push_front(queues);
    if (mask_history.size() > 8) begin
      void'(mask_history.pop_back());
      void'(queue_history.pop_back());
    end
    #0.2;
    if (grant_valid && !mask[grant_slot])
      fail($sformatf("grant to slot %0d, not waiting", grant_slot));
    take = grant_valid && grant_take;
    take_history.push_front(take);
    if (take_history.size() > 8) void'(take_history.pop_back());

    // A stable view of the waiters must show its grant.
    if (mask_history.size() > grant_latency) begin
      bit stable;
      stable = 1'b1;
      for (int k = 1; k <= grant_latency; k++) begin
        if (mask_history[k] !== mask) stable = 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (mask[s] && (queue_history[k][s] !== queues[s])) stable = 1'b0;
        end
        if (take_history[k]) stable = 1'b0;
      end
      if (stable && (mask != '0)) begin
        int expected;
        expected = ref_grant(mask, queues);
        if (!grant_valid) begin
          fail($sformatf("no grant after %0d stable cycles", grant_latency));
        end else if (int'(grant_slot) != expected) begin
          fail($sformatf("grant shows slot %0d, expected %0d", grant_slot, expected));
        end
        idle_shown++;
      end
    end

    if (take) begin
      int expected;
      int peers;
      expected = ref_grant(mask_history[grant_latency], queue_history[grant_latency]);
      if (int'(grant_slot) != expected) begin
        fail($sformatf("grant to slot %0d, expected slot %0d", grant_slot, expected));
      end
      peers = 0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (mask_history[grant_latency][s] &&
            (queue_history[grant_latency][s] == queue_history[grant_latency][grant_slot]))
          peers++;
      end
      takes_with_peers[(peers>3)?3 : peers]++;
      ref_last_queue = int'(queue_history[grant_latency][grant_slot]);
      ref_last_slot[ref_last_queue] = int'(grant_slot);
      granted.push_back(int'(grant_slot));
      waiter_queue[grant_slot] = -1;
      busy_left = $urandom_range(1, 12);
      takes++;
    end else if (busy_left > 0) begin
      busy_left--;
    end
  endtask

  task automatic add_waiter(input int slot, input int queue);
    if (waiter_queue[slot] >= 0) fail($sformatf("slot %0d waits already", slot));
    waiter_queue[slot] = queue;
  endtask

  // Waiters are added, then grants are taken until the expected order is
  // complete, with the accumulator busy for a few cycles after each.
  task automatic grant_order(input string name, input int expected[$]);
    int limit;
    granted.delete();
    limit = 0;
    while ((granted.size() < expected.size()) && (limit < 2000)) begin
      grant_cycle(1'b0);
      limit++;
    end
    if (granted.size() != expected.size()) fail($sformatf("%s: %0d grants", name, granted.size()));
    foreach (expected[i]) begin
      if (granted[i] != expected[i]) begin
        fail($sformatf(
             "%s: grant %0d to slot %0d, expected slot %0d", name, i, granted[i], expected[i]));
      end
    end
    for (int n = 0; n < 10; n++) grant_cycle(1'b0);
    if (granted.size() != expected.size()) fail($sformatf("%s: grant past the waiters", name));
    $display("grant %s: ok", name);
  endtask

  task automatic directed_grants();
    int expected[$];

    // two waiters of queue 4 beside one in queues 9 and 20
    busy_left = 6;
    add_waiter(6, 4);
    add_waiter(17, 4);
    add_waiter(2, 9);
    add_waiter(25, 20);
    expected = '{6, 2, 25, 17};
    grant_order("two of one queue", expected);

    // three waiters of queue 9 beside queues 4, 12 and 31, each queue
    // starting after its own last slot
    busy_left = 6;
    add_waiter(1, 9);
    add_waiter(3, 9);
    add_waiter(30, 9);
    add_waiter(10, 4);
    add_waiter(5, 12);
    add_waiter(0, 31);
    expected = '{3, 5, 0, 10, 30, 1};
    grant_order("three of one queue", expected);

    // a waiter of queue 15 joins while queue 2 holds the accumulator
    busy_left = 6;
    add_waiter(7, 9);
    add_waiter(8, 9);
    add_waiter(20, 2);
    granted.delete();
    while (granted.size() == 0) grant_cycle(1'b0);
    if (granted[0] != 20) fail($sformatf("late waiter: first grant to slot %0d", granted[0]));
    busy_left = 8;
    add_waiter(11, 15);
    expected = '{7, 11, 8};
    grant_order("late waiter", expected);
  endtask

  // Waiters of a few queues come and go at random.
  task automatic random_grants(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 5) == 0) begin
        int slot;
        slot = $urandom_range(0, NUM_SLOTS - 1);
        if (waiter_queue[slot] < 0) begin
          waiter_queue[slot] = ($urandom_range(0, 2) == 0) ? $urandom_range(0, NUM_QUEUES - 1) :
              $urandom_range(0, 3);
        end
      end
      grant_cycle(1'b1);
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_latency = u_dut.CHECK_LATENCY;
    grant_latency = u_dut.GRANT_LATENCY;
    if ((check_latency < 1) || (check_latency > 3)) begin
      fail($sformatf("answer delay of %0d cycles", check_latency));
    end
    for (int s = 0; s < NUM_SLOTS; s++) waiter_queue[s] = -1;
    ref_grant_reset();

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    if (check_done_valid || grant_valid) fail("output valid after reset");

    // every entry of both banks
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < NUM_STRIPE_MAPS; m++) begin
        random_maps[b][m] = random_map();
        write_map(b, m, random_maps[b][m]);
      end
    end
    idle_cycle();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < NUM_STRIPE_MAPS; m++) begin
        for (int e = 0; e < STRIPE_ENTRIES; e++) begin
          entry_bank  = 1'(b);
          entry_map   = STRIPE_MAP_W'(m);
          entry_index = STRIPE_ENTRY_W'(e);
          idle_cycle();
        end
      end
    end
    $display("map writes and entry reads: ok");

    directed_maps();
    shaped_checks(400);
    $display("shaped maps: ok, %0d answers, %0d usable", answers_checked, usable_seen);
    random_checks(6000);
    $display("random maps: ok, %0d answers, %0d usable", answers_checked, usable_seen);
    for (int r = 0; r < 4; r++) begin
      if (rule_alone_failed[r] < 10) begin
        fail($sformatf("rule %0d failed alone %0d times", r + 1, rule_alone_failed[r]));
      end
    end
    if ((usable_seen < 100) || (even_seen[0] < 100) || (even_seen[1] < 100)) begin
      fail("too few usable maps or maps of either parity of N");
    end

    directed_grants();
    random_grants(20000);
    $display(
        "random grants: ok, %0d taken, %0d alone in their queue, %0d beside one more, %0d beside two or more, %0d stable views",
        takes, takes_with_peers[1], takes_with_peers[2], takes_with_peers[3], idle_shown);
    if ((takes_with_peers[2] < 20) || (takes_with_peers[3] < 20)) begin
      fail("too few grants among two or three waiters of one queue");
    end

    // reset clears the pointers
    @(negedge clk);
    rst_n = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) waiter_queue[s] = -1;
    wait_mask = '0;
    mask_history.delete();
    queue_history.delete();
    take_history.delete();
    busy_left = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    ref_grant_reset();
    busy_left = 6;
    add_waiter(31, 3);
    add_waiter(4, 3);
    add_waiter(9, 0);
    grant_order("after reset", '{9, 4, 31});

    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_lsh_cwbuf.sv : codeword buffer unit testbench
// =============================================================================

module tb_lsh_cwbuf;
  import lsh_pkg::*;

  localparam int ENGINES = 2;
  localparam int PORTS = ENGINES + 2;
  localparam int FIRST_PORT = ENGINES + 1;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int STREAM_SLACK = 16;
  localparam int WRITE_LAG = 3;

  // Port timing of the buffer. An assembler read returns RSP_LATENCY cycles
  // after it was accepted, and an engine read from ENGINE_RSP_MIN to
  // ENGINE_RSP_MAX cycles after. A response in cycle r carries every write
  // accepted up to cycle r - WRITE_SEEN.
  localparam int RSP_LATENCY = 3;
  localparam int ENGINE_RSP_MIN = 3;
  localparam int ENGINE_RSP_MAX = 28;
  localparam int WRITE_SEEN = 3;

  // Random traffic: every other window of the random phase aims the read
  // lane at one bank, as short packets do, so engine reads reach the hold
  localparam int HOT_WINDOW = 1000;
  localparam int HOT_PERCENT = 90;
  localparam int MERGE_WRITE_PERCENT = 90;
  localparam int PLAIN_WRITE_PERCENT = 50;
  localparam int ENGINE_HOLD_CYCLES = 8;
  localparam int ENGINE_WAIT_BOUND = 12;

  // Layout of a bank in the macro models: rows of 256-word tiles, data in
  // 256-bit tile columns and the parity word in one tile column
  localparam int NUM_BANKS = 4;
  localparam int ROWS_PER_BANK = BASE_COLS / NUM_BANKS;
  localparam int TILE_WORDS = 256;
  localparam int TILE_ROWS = (NUM_SLOTS * ROWS_PER_BANK + TILE_WORDS - 1) / TILE_WORDS;
  localparam int DATA_TILE_BITS = 256;
  localparam int DATA_TILE_COLS = SENSE_ROW_W / DATA_TILE_BITS;
  localparam int PARITY_BITS = 32;

  // A fault's read is answered within ENGINE_RSP_MAX cycles and its event
  // follows within EVENT_WAIT. The counts are checked again FAULT_SETTLE
  // cycles later, so a second event is caught.
  localparam int EVENT_WAIT = 4;
  localparam int FAULT_WAIT = 1 + ENGINE_RSP_MAX + EVENT_WAIT;
  localparam int FAULT_SETTLE = 4;

  // First-pass lane tests, chosen by +first=N. Mode 0 leaves the lane idle
  // and runs the sequence of the release before it unchanged.
  localparam int FIRST_NONE = 0;
  localparam int FIRST_ALONE = 1;
  localparam int FIRST_STARVED = 2;
  localparam int FIRST_PARITY = 3;
  localparam int FIRST_PERCENT = 70;
  localparam int FIRST_LOAD_SLOT = 6;
  localparam int FIRST_RSP_TIMEOUT = 4000;
  localparam int FIRST_FAULTS = 96;

  // Hold FSM upsets in the random phase, chosen by +upset=1. Each engine
  // lane's FSM is upset in each of its states in turn, UPSET_GAP cycles
  // apart, and must log one FSM_ILLEGAL event within UPSET_EVENT_WAIT cycles.
  localparam int HOLD_STATES = 3;
  localparam int UPSET_GAP = 200;
  localparam int UPSET_EVENT_WAIT = 4;

  typedef enum int {
    PHASE_FILL,
    PHASE_RANDOM,
    PHASE_DRAIN,
    PHASE_STREAM,
    PHASE_FAULT,
    PHASE_FIRST_ALONE,
    PHASE_DONE
  } phase_e;

  // ===========================================================================
  // Clock, reset and the buffer
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic              assembler_cwbuf_req_valid;
  logic              cwbuf_assembler_req_ready;
  lsh_buf_req_t      assembler_cwbuf_req;
  logic              assembler_cwbuf_wr_valid;
  lsh_buf_req_t      assembler_cwbuf_wr;
  logic              assembler_cwbuf_wr_poison;
  logic              cwbuf_assembler_rsp_valid;
  lsh_buf_rsp_t      cwbuf_assembler_rsp;
  logic              engine_cwbuf_req_valid    [ENGINES];
  logic              cwbuf_engine_req_ready    [ENGINES];
  lsh_buf_req_t      engine_cwbuf_req          [ENGINES];
  logic              cwbuf_engine_rsp_valid    [ENGINES];
  lsh_buf_rsp_t      cwbuf_engine_rsp          [ENGINES];
  logic              bf_cwbuf_req_valid;
  logic              cwbuf_bf_req_ready;
  lsh_buf_req_t      bf_cwbuf_req;
  logic              cwbuf_bf_rsp_valid;
  lsh_buf_hard_rsp_t cwbuf_bf_rsp;
  logic              cwbuf_regs_event_valid;
  lsh_event_t        cwbuf_regs_event;

  lsh_cwbuf #(
      .NUM_ENGINES(ENGINES)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .assembler_cwbuf_req_valid(assembler_cwbuf_req_valid),
      .cwbuf_assembler_req_ready(cwbuf_assembler_req_ready),
      .assembler_cwbuf_req      (assembler_cwbuf_req),
      .assembler_cwbuf_wr_valid (assembler_cwbuf_wr_valid),
      .assembler_cwbuf_wr       (assembler_cwbuf_wr),
      .assembler_cwbuf_wr_poison(assembler_cwbuf_wr_poison),
      .cwbuf_assembler_rsp_valid(cwbuf_assembler_rsp_valid),
      .cwbuf_assembler_rsp      (cwbuf_assembler_rsp),
      .engine_cwbuf_req_valid   (engine_cwbuf_req_valid),
      .cwbuf_engine_req_ready   (cwbuf_engine_req_ready),
      .engine_cwbuf_req         (engine_cwbuf_req),
      .cwbuf_engine_rsp_valid   (cwbuf_engine_rsp_valid),
      .cwbuf_engine_rsp         (cwbuf_engine_rsp),
      .bf_cwbuf_req_valid       (bf_cwbuf_req_valid),
      .cwbuf_bf_req_ready       (cwbuf_bf_req_ready),
      .bf_cwbuf_req             (bf_cwbuf_req),
      .cwbuf_bf_rsp_valid       (cwbuf_bf_rsp_valid),
      .cwbuf_bf_rsp             (cwbuf_bf_rsp),
      .cwbuf_regs_event_valid   (cwbuf_regs_event_valid),
      .cwbuf_regs_event         (cwbuf_regs_event)
  );

  // ===========================================================================
  // Reference memory and expected responses
  // ===========================================================================

  // Reads wait for their response with the cycle they were accepted in, and
  // writes wait to reach the model until responses can see them
  typedef struct packed {
    logic [31:0]       cycle;
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
  } read_t;

  typedef struct packed {
    logic [31:0]            cycle;
    logic [SLOT_W-1:0]      slot;
    logic [ROW_W-1:0]       row;
    logic                   poison;
    logic [SENSE_ROW_W-1:0] data;
  } write_t;

  logic         [SENSE_ROW_W-1:0] model_data          [NUM_SLOTS] [  BASE_COLS];
  bit                             model_poison        [NUM_SLOTS] [  BASE_COLS];
  read_t                          expect_reads        [    PORTS] [          $];
  write_t                         write_queue         [        $];
  bit                             error_slot_seen     [NUM_SLOTS];
  bit                             engine_ready_last   [  ENGINES];
  bit                             engine_accept_last  [  ENGINES];

  phase_e                         phase;
  int                             cycle;
  int                             phase_cycle;
  int                             fill_index;
  int                             responses;
  int                             parity_errors;
  int                             parity_events;
  int                             stream_read_row;
  int                             stream_read_stalls;
  int                             stream_engine_row   [  ENGINES];
  int                             stream_engine_done  [  ENGINES];
  int                             stream_start;
  int                             seed;
  int                             faults_seen = 0;
  int                             fill_written;
  bit                             fill_present;
  int                             engine_wait         [  ENGINES];
  int                             engine_wait_longest;
  int                             engine_waits_held;
  int                             first_mode;
  int                             first_row;
  int                             first_start;
  int                             first_done;
  int                             first_accepts;
  int                             first_responses;
  int                             first_wait_cycles;
  int                             first_wait_longest;
  int                             first_wait;
  int                             first_parity_errors;
  int                             first_stream_waits;
  int                             fault_index;
  int                             fault_step;
  int                             upset_mode;
  bit                             upset_pending;
  int                             upset_engine;
  int                             upset_state;
  int                             upset_slot;
  int                             upset_cycle;
  int                             upsets_done;
  int                             upset_hits          [  ENGINES] [HOLD_STATES];
  int                             lane_last_slot      [  ENGINES];

  // Read lane as the buffer saw it in the last WRITE_LAG cycles, newest
  // first. A write may only take a row that was ready WRITE_LAG cycles
  // earlier, the rule the assembler keeps for merges and plain writes.
  logic                           lane_ready          [WRITE_LAG];
  logic                           lane_valid          [WRITE_LAG];
  lsh_buf_req_t                   lane_req            [WRITE_LAG];
  bit                             lane_fill           [WRITE_LAG];

  function automatic logic [SENSE_ROW_W-1:0] random_row_data();
    logic [SENSE_ROW_W-1:0] data;
    for (int word = 0; word < SENSE_ROW_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic lsh_buf_req_t random_read();
    lsh_buf_req_t req;
    req       = '0;
    req.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    req.row   = ROW_W'($urandom_range(BASE_COLS - 1));
    req.write = 1'b0;
    return req;
  endfunction

  function automatic bit hot_window();
    return ((phase_cycle / HOT_WINDOW) % 2) == 1;
  endfunction

  // Row on the read lane, in the hot bank for most requests of a hot window
  function automatic lsh_buf_req_t lane_read();
    lsh_buf_req_t req;
    int hot_bank;
    req = random_read();
    hot_bank = (phase_cycle / (2 * HOT_WINDOW)) % NUM_BANKS;
    if (hot_window() && ($urandom_range(99) < HOT_PERCENT)) begin
      req.row = ROW_W'(NUM_BANKS * $urandom_range(ROWS_PER_BANK - 1) + hot_bank);
    end
    return req;
  endfunction

  task automatic fail(input string message);
    $error("%s", message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  function automatic void expect_read(input int port, input lsh_buf_req_t req);
    expect_reads[port].push_back('{cycle: cycle, slot: req.slot, row: req.row});
  endfunction

  // Writes up to cycle - WRITE_SEEN, the ones a response of this cycle sees
  function automatic void apply_writes();
    while (write_queue.size() > 0 && int'(write_queue[0].cycle) <= cycle - WRITE_SEEN) begin
      write_t write;
      write = write_queue.pop_front();
      model_data[write.slot][write.row] = write.data;
      model_poison[write.slot][write.row] = write.poison;
    end
  endfunction

  // The first-pass lane returns the hard read of the row, 1 for a bin that
  // is not zero
  function automatic logic [Z-1:0] hard_decisions(input logic [SENSE_ROW_W-1:0] data);
    logic [Z-1:0] hard;
    for (int z = 0; z < Z; z++) begin
      hard[z] = (data[z*BIN_W+:BIN_W] != '0);
    end
    return hard;
  endfunction

  task automatic check_response(input int port, input lsh_buf_rsp_t rsp);
    logic [SENSE_ROW_W-1:0] data;
    bit parity;
    take_response(port, rsp.parity_error, data, parity);
    if (!parity && (rsp.data !== data)) begin
      fail($sformatf("port %0d returned wrong row data", port));
    end
  endtask

  task automatic check_first_response(input lsh_buf_hard_rsp_t rsp);
    logic [SENSE_ROW_W-1:0] data;
    bit parity;
    take_response(FIRST_PORT, rsp.parity_error, data, parity);
    if (!parity && (rsp.hard !== hard_decisions(data))) begin
      fail("first-pass lane returned wrong hard decisions");
    end
  endtask

  // Oldest read of the port, its latency and parity flag checked, and the
  // row it expects
  task automatic take_response(input int port, input logic parity_error,
                               output logic [SENSE_ROW_W-1:0] data, output bit parity);
    read_t read;
    int latency;
    if (expect_reads[port].size() == 0) begin
      fail($sformatf("port %0d returned data with no read outstanding", port));
    end
    read    = expect_reads[port].pop_front();
    data    = model_data[read.slot][read.row];
    parity  = model_poison[read.slot][read.row];
    latency = cycle - int'(read.cycle);
    if (port == 0 && latency != RSP_LATENCY) begin
      fail($sformatf("assembler read returned after %0d cycles", latency));
    end
    if (port != 0 && port != FIRST_PORT
        && (latency < ENGINE_RSP_MIN || latency > ENGINE_RSP_MAX)) begin
      fail($sformatf("engine %0d read returned after %0d cycles", port - 1, latency));
    end
    if (port == FIRST_PORT && (latency < RSP_LATENCY || latency > FIRST_RSP_TIMEOUT)) begin
      fail($sformatf("first-pass read returned after %0d cycles", latency));
    end
    if (parity_error !== parity) begin
      fail($sformatf("port %0d parity flag %b, expected %b", port, parity_error, parity));
    end
    responses++;
    if (port == FIRST_PORT) begin
      first_responses++;
    end
    if (parity) begin
      parity_errors++;
      error_slot_seen[read.slot] = 1'b1;
      if (port == FIRST_PORT) begin
        first_parity_errors++;
      end
    end
  endtask

  // Late reads, against the bound of the oldest outstanding read
  task automatic check_outstanding();
    if (expect_reads[0].size() > 0 && cycle - int'(expect_reads[0][0].cycle) > RSP_LATENCY) begin
      fail("assembler read not answered in time");
    end
    for (int port = 1; port <= ENGINES; port++) begin
      if (expect_reads[port].size() > 0
          && cycle - int'(expect_reads[port][0].cycle) > ENGINE_RSP_MAX) begin
        fail($sformatf("engine %0d read not answered in time", port - 1));
      end
    end
    if (expect_reads[FIRST_PORT].size() > 0
        && cycle - int'(expect_reads[FIRST_PORT][0].cycle) > FIRST_RSP_TIMEOUT) begin
      fail("first-pass read not answered in time");
    end
  endtask

  // ===========================================================================
  // Stimulus and checks, one pass per clock
  // ===========================================================================

  // The stimulus draws its numbers in this process, which the seed call of
  // the initial block does not reach in every simulator, so it is seeded here
  bit stimulus_seeded = 1'b0;

  always @(posedge clk) begin
    if (!stimulus_seeded) begin
      process::self().srandom(seed);
      stimulus_seeded = 1'b1;
    end
    if (rst_n) begin
      cycle++;
      phase_cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
      end

      // Writes that this cycle's responses see
      apply_writes();

      // Handshakes of this cycle
      if (assembler_cwbuf_req_valid && cwbuf_assembler_req_ready) begin
        expect_read(0, assembler_cwbuf_req);
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_cwbuf_req_valid[engine] && cwbuf_engine_req_ready[engine]) begin
          expect_read(engine + 1, engine_cwbuf_req[engine]);
        end
      end
      if (bf_cwbuf_req_valid && cwbuf_bf_req_ready) begin
        expect_read(FIRST_PORT, bf_cwbuf_req);
        first_accepts++;
      end
      if (assembler_cwbuf_wr_valid) begin
        write_queue.push_back('{cycle: cycle, slot: assembler_cwbuf_wr.slot,
                              row: assembler_cwbuf_wr.row, poison: assembler_cwbuf_wr_poison,
                              data: assembler_cwbuf_wr.data});
      end

      // Engine ready falls only in the cycle after its lane accepted a read
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (!cwbuf_engine_req_ready[engine] && engine_ready_last[engine]
            && !engine_accept_last[engine]) begin
          fail($sformatf("engine %0d ready fell with no read accepted", engine));
        end
        engine_ready_last[engine] = cwbuf_engine_req_ready[engine];
        engine_accept_last[engine] = engine_cwbuf_req_valid[engine]
                                     && cwbuf_engine_req_ready[engine];
      end

      // Responses
      if (cwbuf_assembler_rsp_valid) begin
        check_response(0, cwbuf_assembler_rsp);
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (cwbuf_engine_rsp_valid[engine]) begin
          check_response(engine + 1, cwbuf_engine_rsp[engine]);
        end
      end
      if (cwbuf_bf_rsp_valid) begin
        check_first_response(cwbuf_bf_rsp);
      end
      if (cwbuf_regs_event_valid && cwbuf_regs_event.code == EV_FSM_ILLEGAL) begin
        check_upset_event();
      end else if (cwbuf_regs_event_valid) begin
        parity_events++;
        if (cwbuf_regs_event.code != EV_BUF_PARITY || cwbuf_regs_event.unit != UNIT_CWBUF) begin
          fail("event with the wrong unit or code");
        end
        if (!error_slot_seen[cwbuf_regs_event.slot]) begin
          fail($sformatf("parity event for slot %0d without an error", cwbuf_regs_event.slot));
        end
      end
      check_outstanding();
      if (upset_pending && cycle - upset_cycle > UPSET_EVENT_WAIT) begin
        fail($sformatf(
             "engine %0d hold FSM upset in state %0d logged no event", upset_engine, upset_state));
      end

      // Slot on each engine lane's arbitration port, which a hold FSM fault names
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (u_dut.port_valid_s0[engine+1]) begin
          lane_last_slot[engine] = int'(u_dut.port_slot_s0[engine+1]);
        end
      end

      // Engine waits, bounded by the bank hold
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_cwbuf_req_valid[engine] && !cwbuf_engine_req_ready[engine]) begin
          engine_wait[engine]++;
          if (engine_wait[engine] > ENGINE_WAIT_BOUND) begin
            fail($sformatf("engine %0d waited %0d cycles", engine, engine_wait[engine]));
          end
          if (engine_wait[engine] == ENGINE_HOLD_CYCLES + 1) begin
            engine_waits_held++;
          end
          if (engine_wait[engine] > engine_wait_longest) begin
            engine_wait_longest = engine_wait[engine];
          end
        end else begin
          engine_wait[engine] = 0;
        end
      end

      // First-pass waits at the bank arbitration, which only the lane's
      // internal grant shows
      if (u_dut.port_valid_s0[FIRST_PORT] && !u_dut.port_grant_s0[FIRST_PORT]) begin
        first_wait_cycles++;
        if (phase == PHASE_STREAM) begin
          first_stream_waits++;
        end
        first_wait++;
        if (first_wait > first_wait_longest) begin
          first_wait_longest = first_wait;
        end
      end else begin
        first_wait = 0;
      end

      // Read lane history
      for (int age = WRITE_LAG - 1; age > 0; age--) begin
        lane_ready[age] = lane_ready[age-1];
        lane_valid[age] = lane_valid[age-1];
        lane_req[age]   = lane_req[age-1];
        lane_fill[age]  = lane_fill[age-1];
      end
      lane_ready[0] = cwbuf_assembler_req_ready;
      lane_valid[0] = assembler_cwbuf_req_valid;
      lane_req[0]   = assembler_cwbuf_req;
      lane_fill[0]  = fill_present;

      // Next requests
      case (phase)
        // Each row is shown on the idle read lane, then written as a plain
        // write WRITE_LAG cycles later
        PHASE_FILL: begin
          drive_fill();
          if (fill_written == NUM_SLOTS * BASE_COLS) begin
            phase <= (first_mode == FIRST_ALONE) ? PHASE_FIRST_ALONE
                     : (first_mode == FIRST_PARITY) ? PHASE_FAULT : PHASE_RANDOM;
            phase_cycle = 0;
            fault_index = 0;
            fault_step  = 0;
            first_row   = 0;
            first_start = cycle;
          end
        end

        PHASE_RANDOM: begin
          drive_random();
          if (phase_cycle >= RANDOM_CYCLES) begin
            drain_lanes();
            phase <= PHASE_DRAIN;
            phase_cycle = 0;
          end
        end

        PHASE_DRAIN: begin
          drain_lanes();
          if (phase_cycle > 8 && !assembler_cwbuf_req_valid && !bf_cwbuf_req_valid
              && !engine_cwbuf_req_valid[0] && !engine_cwbuf_req_valid[1]) begin
            phase <= PHASE_STREAM;
            phase_cycle = -1;
            stream_read_row = 0;
            stream_read_stalls = 0;
            stream_start = cycle;
            for (int engine = 0; engine < ENGINES; engine++) begin
              stream_engine_row[engine]  = 0;
              stream_engine_done[engine] = 0;
            end
            first_row  = 0;
            first_done = 0;
            drive_stream();
          end
        end

        PHASE_STREAM: begin
          drive_stream();
        end

        PHASE_FAULT: begin
          if (first_mode == FIRST_PARITY) begin
            assembler_cwbuf_req_valid <= 1'b0;
            assembler_cwbuf_wr_valid  <= 1'b0;
          end
          if (fault_index > 0 || fault_step > 0 || phase_cycle > ENGINE_RSP_MAX) begin
            drive_faults();
          end
        end

        PHASE_FIRST_ALONE: begin
          assembler_cwbuf_req_valid <= 1'b0;
          assembler_cwbuf_wr_valid  <= 1'b0;
          drive_first_load(FIRST_LOAD_SLOT);
          if (first_row == BASE_COLS && first_responses == BASE_COLS) begin
            first_done = cycle;
            phase <= PHASE_DONE;
          end
        end

        default: begin
        end
      endcase
    end
  end

  task automatic idle_all();
    assembler_cwbuf_req_valid <= 1'b0;
    assembler_cwbuf_wr_valid  <= 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_cwbuf_req_valid[engine] <= 1'b0;
    end
    bf_cwbuf_req_valid <= 1'b0;
  endtask

  // Requests still waiting are held until they are taken
  task automatic drain_lanes();
    if (cwbuf_assembler_req_ready) begin
      assembler_cwbuf_req_valid <= 1'b0;
    end
    assembler_cwbuf_wr_valid <= 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (cwbuf_engine_req_ready[engine]) begin
        engine_cwbuf_req_valid[engine] <= 1'b0;
      end
    end
    if (cwbuf_bf_req_ready) begin
      bf_cwbuf_req_valid <= 1'b0;
    end
  endtask

  // One row a cycle of a slot on the first-pass lane, each held until taken
  task automatic drive_first_load(input int slot);
    if (bf_cwbuf_req_valid && cwbuf_bf_req_ready) begin
      first_row++;
    end
    if (first_row < BASE_COLS) begin
      bf_cwbuf_req_valid <= 1'b1;
      bf_cwbuf_req <= '{slot: SLOT_W'(slot), row: ROW_W'(first_row), write: 1'b0, data: '0};
    end else begin
      bf_cwbuf_req_valid <= 1'b0;
    end
  endtask

  task automatic drive_fill();
    if (lane_fill[WRITE_LAG-1]) begin
      if (!lane_ready[WRITE_LAG-1]) begin
        fail("fill row not ready with no engine read");
      end
      assembler_cwbuf_wr_valid  <= 1'b1;
      assembler_cwbuf_wr        <= lane_req[WRITE_LAG-1];
      assembler_cwbuf_wr.write  <= 1'b1;
      assembler_cwbuf_wr.data   <= random_row_data();
      assembler_cwbuf_wr_poison <= 1'b0;
      fill_written++;
    end else begin
      assembler_cwbuf_wr_valid <= 1'b0;
    end
    if (fill_index < NUM_SLOTS * BASE_COLS) begin
      assembler_cwbuf_req <= '{
          slot: SLOT_W'(fill_index / BASE_COLS),
          row: ROW_W'(fill_index % BASE_COLS),
          write: 1'b0,
          data: '0
      };
      fill_present = 1'b1;
      fill_index++;
    end else begin
      fill_present = 1'b0;
    end
  endtask

  // Random reads and writes, a request held until it is taken. A write
  // follows a merge read or a plain-write row that the read lane showed
  // ready WRITE_LAG cycles earlier, in the same slot and row.
  task automatic drive_random();
    bit write;
    if (!assembler_cwbuf_req_valid || cwbuf_assembler_req_ready) begin
      assembler_cwbuf_req_valid <= ($urandom_range(99) < (hot_window() ? 90 : 60));
      assembler_cwbuf_req       <= lane_read();
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (!engine_cwbuf_req_valid[engine] || cwbuf_engine_req_ready[engine]) begin
        engine_cwbuf_req_valid[engine] <= ($urandom_range(99) < 70);
        engine_cwbuf_req[engine]       <= random_read();
      end
    end
    if (first_mode == FIRST_STARVED && (!bf_cwbuf_req_valid || cwbuf_bf_req_ready)) begin
      bf_cwbuf_req_valid <= ($urandom_range(99) < FIRST_PERCENT);
      bf_cwbuf_req       <= random_read();
    end

    write = 1'b0;
    if (lane_ready[WRITE_LAG-1]) begin
      write = $urandom_range(99) <
          (lane_valid[WRITE_LAG-1] ? MERGE_WRITE_PERCENT : PLAIN_WRITE_PERCENT);
    end
    assembler_cwbuf_wr_valid  <= write;
    assembler_cwbuf_wr        <= lane_req[WRITE_LAG-1];
    assembler_cwbuf_wr.write  <= 1'b1;
    assembler_cwbuf_wr.data   <= random_row_data();
    assembler_cwbuf_wr_poison <= ($urandom_range(99) < 5);
  endtask

  // A merge stream on the assembler lanes while both engines load, each
  // lane one row per cycle
  task automatic drive_stream();
    int done_count;
    if (assembler_cwbuf_req_valid && !cwbuf_assembler_req_ready) begin
      stream_read_stalls++;
    end else if (stream_read_row < BASE_COLS) begin
      assembler_cwbuf_req_valid <= 1'b1;
      assembler_cwbuf_req <= '{slot: 5'd1, row: ROW_W'(stream_read_row), write: 1'b0, data: '0};
      stream_read_row++;
    end else begin
      assembler_cwbuf_req_valid <= 1'b0;
    end

    if (phase_cycle >= WRITE_LAG - 1 && phase_cycle < BASE_COLS + WRITE_LAG - 1) begin
      assembler_cwbuf_wr_valid <= 1'b1;
      assembler_cwbuf_wr <= '{
          slot: 5'd2,
          row: ROW_W'(phase_cycle - WRITE_LAG + 1),
          write: 1'b1,
          data: random_row_data()
      };
      assembler_cwbuf_wr_poison <= 1'b0;
    end else begin
      assembler_cwbuf_wr_valid <= 1'b0;
    end

    if (first_mode == FIRST_STARVED) begin
      drive_first_load(FIRST_LOAD_SLOT);
      if (first_done == 0 && first_row == BASE_COLS && expect_reads[FIRST_PORT].size() == 0) begin
        first_done = cycle;
      end
    end

    done_count = 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (engine_cwbuf_req_valid[engine] && cwbuf_engine_req_ready[engine]) begin
        stream_engine_row[engine]++;
      end
      if (stream_engine_row[engine] < BASE_COLS) begin
        engine_cwbuf_req_valid[engine] <= 1'b1;
        engine_cwbuf_req[engine] <= '{
            slot: SLOT_W'(3 + engine),
            row: ROW_W'(stream_engine_row[engine]),
            write: 1'b0,
            data: '0
        };
      end else begin
        engine_cwbuf_req_valid[engine] <= 1'b0;
        if (stream_engine_done[engine] == 0) begin
          stream_engine_done[engine] = cycle;
        end
        done_count++;
      end
    end

    if (done_count == ENGINES && phase_cycle > BASE_COLS + WRITE_LAG
        && (first_mode != FIRST_STARVED || first_done != 0)) begin
      phase <= (first_mode == FIRST_STARVED) ? PHASE_DONE : PHASE_FAULT;
      phase_cycle = 0;
      fault_index = 0;
      fault_step  = 0;
    end
  endtask

  // ===========================================================================
  // Single-bit faults in the stored rows
  // ===========================================================================

  event fault_flip;
  int   fault_bank;
  int   fault_tile;
  int   fault_word;
  int   fault_bit;
  bit   fault_in_parity;
  int   fault_count;

  // One bit of a tile is inverted in the macro model, as an upset would
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_fault_bank
    for (genvar tile = 0; tile < TILE_ROWS; tile++) begin : g_fault_tile
      for (genvar column = 0; column < DATA_TILE_COLS; column++) begin : g_fault_data
        always @(fault_flip) begin
          if (!fault_in_parity && fault_bank == bank && fault_tile == tile
              && fault_bit / DATA_TILE_BITS == column) begin
            u_dut.g_bank[bank].u_data_ram.g_tiles.g_row[tile].g_col[column].g_macro.u_macro
                .mem_q[fault_word][fault_bit%DATA_TILE_BITS] ^= 1'b1;
            fault_count++;
          end
        end
      end
      always @(fault_flip) begin
        if (fault_in_parity && fault_bank == bank && fault_tile == tile) begin
          u_dut.g_bank[bank].u_parity_ram.g_tiles.g_row[tile].g_col[0].g_macro.u_macro
              .mem_q[fault_word][fault_bit] ^= 1'b1;
          fault_count++;
        end
      end
    end
  end

  task automatic flip_bit(input int slot, input int row, input int bit_index, input bit parity);
    int word;
    word = slot * ROWS_PER_BANK + row / NUM_BANKS;
    fault_bank = row % NUM_BANKS;
    fault_tile = word / TILE_WORDS;
    fault_word = word % TILE_WORDS;
    fault_bit = bit_index;
    fault_in_parity = parity;
    fault_count = 0;
    ->fault_flip;
    #0;
    if (fault_count != 1) begin
      fail($sformatf("fault deposit reached %0d tiles", fault_count));
    end
  endtask

  // Every data bit and every parity bit of a row is inverted in turn, each
  // in a random slot and row, and the engine read of that row must flag it
  // with one error and one event. The bit is then repaired. The first-pass
  // parity test reads FIRST_FAULTS rows with a random bit inverted through
  // its own lane instead.
  int fault_choice;
  int fault_slot;
  int fault_row;
  int fault_errors;
  int fault_events;
  int fault_settle;
  bit fault_flagged;

  task automatic drive_faults();
    bit parity;
    bit first_lane;
    int bit_index;
    first_lane = (first_mode == FIRST_PARITY);
    if (first_lane && fault_step == 0) begin
      fault_choice = $urandom_range(SENSE_ROW_W + PARITY_BITS - 1);
    end
    parity = first_lane ? (fault_choice >= SENSE_ROW_W) : (fault_index >= SENSE_ROW_W);
    bit_index = first_lane ? (parity ? fault_choice - SENSE_ROW_W : fault_choice)
                : (parity ? fault_index - SENSE_ROW_W : fault_index);
    engine_cwbuf_req_valid[0] <= 1'b0;
    bf_cwbuf_req_valid <= 1'b0;
    assembler_cwbuf_req_valid <= 1'b0;
    assembler_cwbuf_wr_valid <= 1'b0;
    if (fault_step == 0) begin
      if (write_queue.size() != 0) begin
        fail("fault deposit with writes in flight");
      end
      // a row stored poisoned already carries one fault
      do begin
        fault_slot = $urandom_range(NUM_SLOTS - 1);
        fault_row  = $urandom_range(BASE_COLS - 1);
      end while (model_poison[fault_slot][fault_row]);
      fault_errors  = parity_errors;
      fault_events  = parity_events;
      fault_flagged = 1'b0;
      fault_settle  = 0;
      flip_bit(fault_slot, fault_row, bit_index, parity);
      model_poison[fault_slot][fault_row] = 1'b1;
      if (first_lane) begin
        bf_cwbuf_req_valid <= 1'b1;
        bf_cwbuf_req <= '{
            slot: SLOT_W'(fault_slot),
            row: ROW_W'(fault_row),
            write: 1'b0,
            data: '0
        };
      end else begin
        engine_cwbuf_req_valid[0] <= 1'b1;
        engine_cwbuf_req[0] <= '{
            slot: SLOT_W'(fault_slot),
            row: ROW_W'(fault_row),
            write: 1'b0,
            data: '0
        };
      end
    end
    if (fault_step == 1 && !(first_lane ? cwbuf_bf_req_ready : cwbuf_engine_req_ready[0])) begin
      fail("fault read not taken");
    end
    if (!fault_flagged && parity_errors == fault_errors + 1 && parity_events == fault_events + 1)
    begin
      fault_flagged = 1'b1;
    end
    if (fault_flagged && fault_settle == FAULT_SETTLE) begin
      if (parity_errors != fault_errors + 1 || parity_events != fault_events + 1) begin
        fail($sformatf(
             "%s bit %0d of slot %0d row %0d: %0d errors, %0d events",
             parity ? "parity" : "data",
             bit_index,
             fault_slot,
             fault_row,
             parity_errors - fault_errors,
             parity_events - fault_events
             ));
      end
      flip_bit(fault_slot, fault_row, bit_index, parity);
      model_poison[fault_slot][fault_row] = 1'b0;
      faults_seen++;
      fault_index++;
      fault_step = 0;
      if (fault_index == (first_lane ? FIRST_FAULTS : SENSE_ROW_W + PARITY_BITS)) begin
        phase <= PHASE_DONE;
      end
    end else if (!fault_flagged && fault_step == FAULT_WAIT) begin
      fail($sformatf(
           "%s bit %0d of slot %0d row %0d: %0d errors, %0d events after %0d cycles",
           parity ? "parity" : "data",
           bit_index,
           fault_slot,
           fault_row,
           parity_errors - fault_errors,
           parity_events - fault_events,
           FAULT_WAIT
           ));
    end else begin
      fault_step++;
      if (fault_flagged) begin
        fault_settle++;
      end
    end
  endtask

  // ===========================================================================
  // Hold FSM upsets
  // ===========================================================================

  // An upset waits for its lane's FSM to hold the named state and writes,
  // at a falling edge, that state with the next higher bit also set, or all
  // zeros for the idle state. Every read stays checked against the model and
  // its latency bound, so a lost or late read fails the run.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_upset
    always @(negedge clk) begin
      logic [HOLD_STATES-1:0] wanted;
      logic [HOLD_STATES-1:0] value;
      int state;
      state  = (upsets_done / ENGINES) % HOLD_STATES;
      wanted = HOLD_STATES'(1) << state;
      if (rst_n && upset_mode != 0 && phase == PHASE_RANDOM && !upset_pending
          && upsets_done % ENGINES == engine && phase_cycle > UPSET_GAP * (upsets_done + 1)
          && HOLD_STATES'(u_dut.g_engine_hold[engine].u_hold.state_q) == wanted) begin
        value = (state == 0) ? '0 : (wanted | {wanted[HOLD_STATES-2:0], wanted[HOLD_STATES-1]});
        for (int b = 0; b < HOLD_STATES; b++) begin
          u_dut.g_engine_hold[engine].u_hold.state_q[b] = value[b];
        end
        upset_pending = 1'b1;
        upset_engine  = engine;
        upset_state   = state;
        upset_slot    = lane_last_slot[engine];
        upset_cycle   = cycle;
      end
    end
  end

  task automatic check_upset_event();
    if (!upset_pending) begin
      fail($sformatf("FSM_ILLEGAL event for slot %0d with no upset", cwbuf_regs_event.slot));
    end
    if (cwbuf_regs_event.unit != UNIT_CWBUF || int'(cwbuf_regs_event.slot) != upset_slot) begin
      fail($sformatf(
           "hold FSM upset of engine %0d named unit %0d slot %0d, expected slot %0d",
           upset_engine,
           cwbuf_regs_event.unit,
           cwbuf_regs_event.slot,
           upset_slot
           ));
    end
    upset_hits[upset_engine][upset_state]++;
    upsets_done++;
    upset_pending = 1'b0;
  endtask

  // ===========================================================================
  // First-pass lane results
  // ===========================================================================

  task automatic check_first();
    case (first_mode)
      FIRST_ALONE: begin
        if (first_wait_cycles != 0) begin
          fail($sformatf("first-pass lane waited %0d cycles on idle banks", first_wait_cycles));
        end
        if (first_done - first_start > BASE_COLS + RSP_LATENCY + 2) begin
          fail($sformatf("first-pass load alone took %0d cycles", first_done - first_start));
        end
        $display("first-pass load alone: %0d rows in %0d cycles", first_responses,
                 first_done - first_start);
      end
      FIRST_STARVED: begin
        if (first_done == 0) begin
          fail("first-pass load beside the engines never completed");
        end
        if (first_stream_waits == 0) begin
          fail("first-pass load never waited beside the engine loads and the merge stream");
        end
        $display("first-pass reads %0d, waits %0d cycles, longest %0d cycles", first_responses,
                 first_wait_cycles, first_wait_longest);
        $display("first-pass load beside the stream: %0d cycles, %0d of them waiting",
                 first_done - stream_start, first_stream_waits);
      end
      FIRST_PARITY: begin
        if (faults_seen != FIRST_FAULTS || first_parity_errors != FIRST_FAULTS) begin
          fail($sformatf(
               "%0d faults read, %0d flagged on the first-pass lane",
               faults_seen,
               first_parity_errors
               ));
        end
        $display("first-pass single-bit faults flagged: %0d, events %0d", first_parity_errors,
                 parity_events);
      end
      default: fail($sformatf("unknown first-pass mode %0d", first_mode));
    endcase
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("first=%d", first_mode)) begin
      first_mode = FIRST_NONE;
    end
    first_row = 0;
    first_start = 0;
    first_done = 0;
    first_accepts = 0;
    first_responses = 0;
    first_wait_cycles = 0;
    first_wait_longest = 0;
    first_wait = 0;
    first_parity_errors = 0;
    first_stream_waits = 0;
    if (!$value$plusargs("upset=%d", upset_mode)) begin
      upset_mode = 0;
    end
    upset_pending = 1'b0;
    upsets_done   = 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      lane_last_slot[engine] = 0;
      for (int state = 0; state < HOLD_STATES; state++) begin
        upset_hits[engine][state] = 0;
      end
    end
    void'($urandom(seed));
    phase = PHASE_FILL;
    cycle = 0;
    phase_cycle = 0;
    fill_index = 0;
    fill_written = 0;
    fill_present = 1'b0;
    engine_wait_longest = 0;
    engine_waits_held = 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_wait[engine] = 0;
      engine_ready_last[engine] = 1'b1;
      engine_accept_last[engine] = 1'b0;
    end
    for (int age = 0; age < WRITE_LAG; age++) begin
      lane_ready[age] = 1'b0;
      lane_valid[age] = 1'b0;
      lane_req[age]   = '0;
      lane_fill[age]  = 1'b0;
    end
    responses = 0;
    parity_errors = 0;
    parity_events = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      error_slot_seen[slot] = 1'b0;
    end
    idle_all();
    assembler_cwbuf_req       = '0;
    assembler_cwbuf_wr        = '0;
    assembler_cwbuf_wr_poison = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_cwbuf_req[engine] = '0;
    end
    bf_cwbuf_req = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (phase == PHASE_DONE);
    repeat (ENGINE_RSP_MAX) @(posedge clk);

    for (int port = 0; port < PORTS; port++) begin
      if (expect_reads[port].size() != 0) begin
        fail($sformatf("port %0d has %0d reads unanswered", port, expect_reads[port].size()));
      end
    end
    if (first_accepts != first_responses) begin
      fail($sformatf(
           "first-pass lane took %0d reads and gave %0d responses", first_accepts, first_responses
           ));
    end
    if (first_mode != FIRST_NONE) begin
      check_first();
    end
    if (stream_read_stalls != 0) begin
      fail($sformatf("merge stream stalled %0d cycles", stream_read_stalls));
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (stream_engine_done[engine] - stream_start > BASE_COLS + STREAM_SLACK) begin
        fail($sformatf(
             "engine %0d load took %0d cycles", engine, stream_engine_done[engine] - stream_start));
      end
    end
    if (first_mode != FIRST_ALONE
        && (parity_errors == 0 || parity_events == 0 || parity_events > parity_errors)) begin
      fail($sformatf("%0d parity errors gave %0d events", parity_errors, parity_events));
    end
    if ((first_mode == FIRST_NONE || first_mode == FIRST_STARVED) && engine_waits_held == 0) begin
      fail("no engine read waited long enough to hold its bank");
    end
    if (first_mode == FIRST_NONE || first_mode == FIRST_STARVED) begin
      $display("responses %0d, parity errors %0d, events %0d, engine loads %0d and %0d cycles",
               responses, parity_errors, parity_events, stream_engine_done[0] - stream_start,
               stream_engine_done[1] - stream_start);
      $display("engine reads past the hold %0d, longest wait %0d cycles (bound %0d)",
               engine_waits_held, engine_wait_longest, ENGINE_WAIT_BOUND);
    end
    if (first_mode == FIRST_NONE) begin
      $display("single-bit faults flagged: %0d data bits, %0d parity bits", SENSE_ROW_W,
               faults_seen - SENSE_ROW_W);
    end
    if (upset_mode != 0) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        for (int state = 0; state < HOLD_STATES; state++) begin
          if (upset_hits[engine][state] == 0) begin
            fail($sformatf("engine %0d hold FSM never upset in state %0d", engine, state));
          end
        end
        $display("engine %0d hold FSM upsets: %0d idle, %0d wait, %0d active", engine,
                 upset_hits[engine][0], upset_hits[engine][1], upset_hits[engine][2]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_lsh_assembler.sv : soft-read assembler unit testbench
// =============================================================================

module tb_lsh_assembler;
  import lsh_pkg::*;

  localparam int ENGINES = 2;
  localparam int ROUNDS_DEFAULT = 12;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_PACKETS = 256;
  localparam int DRAIN_CYCLES = 16;
  localparam int ENGINE_WAIT_BOUND = 12;

  // ===========================================================================
  // Clock, reset, assembler and buffer
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [SENSE_W-1:0] s_axis_sense_tdata;
  logic [TID_W-1:0] s_axis_sense_tid;
  logic [STROBE_W-1:0] s_axis_sense_tuser;
  logic s_axis_sense_tlast;
  logic s_axis_sense_tvalid;
  logic s_axis_sense_tready;
  logic regs_all_disabled;
  logic retry_assembler_expect_valid;
  lsh_expect_t retry_assembler_expect;
  logic assembler_retry_pkt_valid;
  lsh_pkt_report_t assembler_retry_pkt;
  logic assembler_retry_done_valid;
  lsh_sense_done_t assembler_retry_done;
  logic assembler_cwbuf_req_valid;
  logic cwbuf_assembler_req_ready;
  lsh_buf_req_t assembler_cwbuf_req;
  logic assembler_cwbuf_wr_valid;
  lsh_buf_req_t assembler_cwbuf_wr;
  logic assembler_cwbuf_wr_poison;
  logic cwbuf_assembler_rsp_valid;
  lsh_buf_rsp_t cwbuf_assembler_rsp;
  logic assembler_regs_event_valid;
  lsh_event_t assembler_regs_event;
  logic engine_cwbuf_req_valid[ENGINES];
  logic cwbuf_engine_req_ready[ENGINES];
  lsh_buf_req_t engine_cwbuf_req[ENGINES];
  logic cwbuf_engine_rsp_valid[ENGINES];
  lsh_buf_rsp_t cwbuf_engine_rsp[ENGINES];
  logic cwbuf_regs_event_valid;
  lsh_event_t cwbuf_regs_event;

  lsh_assembler u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axis_sense_tdata          (s_axis_sense_tdata),
      .s_axis_sense_tid            (s_axis_sense_tid),
      .s_axis_sense_tuser          (s_axis_sense_tuser),
      .s_axis_sense_tlast          (s_axis_sense_tlast),
      .s_axis_sense_tvalid         (s_axis_sense_tvalid),
      .s_axis_sense_tready         (s_axis_sense_tready),
      .regs_all_disabled           (regs_all_disabled),
      .retry_assembler_expect_valid(retry_assembler_expect_valid),
      .retry_assembler_expect      (retry_assembler_expect),
      .assembler_retry_pkt_valid   (assembler_retry_pkt_valid),
      .assembler_retry_pkt         (assembler_retry_pkt),
      .assembler_retry_done_valid  (assembler_retry_done_valid),
      .assembler_retry_done        (assembler_retry_done),
      .assembler_cwbuf_req_valid   (assembler_cwbuf_req_valid),
      .cwbuf_assembler_req_ready   (cwbuf_assembler_req_ready),
      .assembler_cwbuf_req         (assembler_cwbuf_req),
      .assembler_cwbuf_wr_valid    (assembler_cwbuf_wr_valid),
      .assembler_cwbuf_wr          (assembler_cwbuf_wr),
      .assembler_cwbuf_wr_poison   (assembler_cwbuf_wr_poison),
      .cwbuf_assembler_rsp_valid   (cwbuf_assembler_rsp_valid),
      .cwbuf_assembler_rsp         (cwbuf_assembler_rsp),
      .assembler_regs_event_valid  (assembler_regs_event_valid),
      .assembler_regs_event        (assembler_regs_event)
  );

  lsh_cwbuf #(
      .NUM_ENGINES(ENGINES)
  ) u_cwbuf (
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
      .cwbuf_regs_event_valid   (cwbuf_regs_event_valid),
      .cwbuf_regs_event         (cwbuf_regs_event)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    lsh_sense_id_t jid;
    logic [STROBE_W-1:0] strobe;
    int length;
    int id;
  } packet_t;

  // Expectation of a slot as the specification defines it
  logic [SENSE_EPOCH_W-1:0] model_epoch[NUM_SLOTS];
  logic [NUM_READ_KINDS-1:0] model_mask[NUM_SLOTS];
  bit model_preset[NUM_SLOTS];
  logic [2**STROBE_W-1:0] model_got[NUM_SLOTS];
  int model_rows[NUM_SLOTS];
  int model_reads[NUM_SLOTS];
  int model_returned[NUM_SLOTS];
  bit model_error[NUM_SLOTS];
  bit model_done[NUM_SLOTS];
  logic [SENSE_ROW_W-1:0] model_row[NUM_SLOTS][BASE_COLS];
  bit model_known[NUM_SLOTS][BASE_COLS];
  bit model_poison[NUM_SLOTS][BASE_COLS];
  bit model_disabled;
  bit trace;
  bit only_duplicate;
  bit only_short_merges;
  bit only_short_writes;
  bit only_neighbor;

  packet_t packets[$];
  lsh_pkt_report_t expect_reports[$];
  lsh_event_t expect_events[$];
  lsh_sense_done_t expect_dones[$];

  int seed;
  bit parity_allowed;
  int parity_events;
  int rounds;
  int cycle;
  int packet_count;
  int beat_count;
  int report_count;
  int duplicate_events;
  int stale_events;
  int mark_reports;
  int mark_duplicates;
  int mark_stales;
  int mark_dones;
  int returns_expected;
  int done_count;
  int stall_count;
  int engine_wait[ENGINES];
  bit stream_gaps;
  bit count_stalls;

  task automatic fail(input string message);
    $error("%s", message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // ===========================================================================
  // Stimulus seeds
  // ===========================================================================

  // Each always block that draws seeds itself from +seed at its first run,
  // with a stream number of its own, because a simulator may seed static
  // processes from its own seed and not from $urandom(seed) of the sequence.
  localparam int STREAM_NOISE = 0;
  localparam int STREAMS = 1;

  int unsigned stimulus_digest[STREAMS];
  bit          stream_seeded  [STREAMS];

  function automatic int unsigned stream_seed(input int stream);
    int unsigned base;
    if (!$value$plusargs("seed=%d", base)) base = 1;
    return base * 32'd1_000_003 + 32'(stream);
  endfunction

  task automatic seed_stream(input int stream);
    if (!stream_seeded[stream]) begin
      process::self().srandom(stream_seed(stream));
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // every draw of a stream is folded into its digest
  function automatic int unsigned draw(input int stream, input int unsigned low,
                                       input int unsigned high);
    int unsigned value;
    value = $urandom_range(high, low);
    stimulus_digest[stream] = stimulus_digest[stream] * 32'd31 + value;
    return value;
  endfunction

  final $display("stimulus digest: noise %08x", stimulus_digest[STREAM_NOISE]);

  // Sense bits of one beat, a fixed function of the packet and beat
  function automatic logic [SENSE_W-1:0] beat_bits(input int id, input int beat);
    logic [SENSE_W-1:0] bits;
    logic [31:0] state;
    state = 32'h9E37_79B9 ^ (id * 32'd7919) ^ (beat * 32'd104729);
    for (int word = 0; word < SENSE_W / 32; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      bits[word*32+:32] = state;
    end
    return bits;
  endfunction

  // A clear of the current stage leaves it, and its reads go on counting
  function automatic void model_expect(input lsh_sense_id_t jid, input logic [NUM_READ_KINDS-1:0] mask,
                                       input bit preset);
    if (trace) begin
      $display("expect slot %0d epoch %0d mask %b preset %0d at cycle %0d", jid.slot, jid.epoch,
               mask, preset, cycle);
    end
    model_mask[jid.slot] = mask;
    if (mask == '0 && jid.epoch == model_epoch[jid.slot]) begin
      return;
    end
    model_epoch[jid.slot] = jid.epoch;
    model_preset[jid.slot] = preset;
    model_got[jid.slot] = '0;
    model_rows[jid.slot] = 0;
    model_reads[jid.slot] = $countones(mask);
    model_returned[jid.slot] = 0;
    model_error[jid.slot] = 1'b0;
    model_done[jid.slot] = 1'b0;
  endfunction

  // In a neighbor stage the bin is {n, count}: a neighbor read counts 4 and
  // the first packet that reaches a row starts it from the preset neighbor
  // bit. A row that no packet of the stage reaches keeps what it held.
  function automatic void model_merge(input packet_t packet);
    logic [SENSE_W-1:0] bits;
    logic [BIN_W-1:0] weight;
    logic [BIN_W-1:0] start;
    int rows;
    bit first;
    rows   = (packet.length < BASE_COLS) ? packet.length : BASE_COLS;
    weight = (packet.strobe == 3'd7) ? 3'd4 : 3'd1;
    start  = model_preset[packet.jid.slot] ? 3'd4 : 3'd0;

    for (int row = 0; row < rows; row++) begin
      bits  = beat_bits(packet.id, row);
      first = row >= model_rows[packet.jid.slot];
      if (first) begin
        for (int lane = 0; lane < Z; lane++) begin
          model_row[packet.jid.slot][row][lane*BIN_W+:BIN_W] = start + (bits[lane] ? weight : 3'd0);
        end
        model_known[packet.jid.slot][row]  = 1'b1;
        model_poison[packet.jid.slot][row] = 1'b0;
      end else begin
        for (int lane = 0; lane < Z; lane++) begin
          model_row[packet.jid.slot][row][lane*BIN_W+:BIN_W] += bits[lane] ? weight : 3'd0;
        end
      end
    end
    if (rows > model_rows[packet.jid.slot]) begin
      model_rows[packet.jid.slot] = rows;
    end
  endfunction

  // Packets are modelled in stream order, when they are queued
  function automatic void model_packet(input packet_t packet);
    lsh_pkt_report_t report;
    logic [SLOT_W-1:0] slot;
    bit counted;
    slot = packet.jid.slot;
    packets.push_back(packet);
    if (model_disabled) begin
      return;
    end
    report.jid    = packet.jid;
    report.strobe = packet.strobe;
    counted       = 1'b0;
    if (packet.jid.epoch != model_epoch[slot]) begin
      report.kind = PKT_STALE;
    end else if (model_got[slot][packet.strobe]) begin
      report.kind = PKT_DUPLICATE;
    end else if (model_returned[slot] >= model_reads[slot]) begin
      report.kind = PKT_STALE;
    end else if (!model_mask[slot][packet.strobe]) begin
      report.kind = PKT_STALE;
      counted = 1'b1;
    end else begin
      model_merge(packet);
      report.kind = (packet.length == BASE_COLS) ? PKT_MERGED : PKT_MALFORMED;
      if (report.kind == PKT_MALFORMED) begin
        model_error[slot] = 1'b1;
      end
      counted = 1'b1;
    end

    // Only a counted packet is reported as a return, and only a stage that
    // was not left ends
    if (counted) begin
      model_got[slot][packet.strobe] = 1'b1;
      model_returned[slot]++;
      if (model_returned[slot] == model_reads[slot] && model_mask[slot] != '0) begin
        expect_dones.push_back('{jid: packet.jid, error: model_error[slot], fault: 1'b0});
        model_done[slot] = 1'b1;
      end
      expect_reports.push_back(report);
      returns_expected++;
    end
    if (trace) begin
      $display("packet %0d slot %0d epoch %0d strobe %0d length %0d kind %s got %b", packet.id,
               slot, packet.jid.epoch, packet.strobe, packet.length, report.kind.name(),
               model_got[slot]);
    end
    case (report.kind)
      PKT_STALE:
      expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: slot, code: EV_SENSE_STALE});
      PKT_DUPLICATE:
      expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: slot, code: EV_SENSE_DUPLICATE});
      PKT_MALFORMED:
      expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: slot, code: EV_SENSE_MALFORMED});
      default: begin
      end
    endcase
  endfunction

  // ===========================================================================
  // Checks of the reports
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
      end
      if (assembler_retry_pkt_valid) begin
        lsh_pkt_report_t expected;
        if (expect_reports.size() == 0) begin
          fail("packet report with none expected");
        end
        expected = expect_reports.pop_front();
        if (assembler_retry_pkt !== expected) begin
          fail($sformatf("packet report %p, expected %p", assembler_retry_pkt, expected));
        end
        report_count++;
      end
      if (assembler_regs_event_valid) begin
        lsh_event_t expected;
        if (expect_events.size() == 0) begin
          fail("event with none expected");
        end
        expected = expect_events.pop_front();
        if (assembler_regs_event !== expected) begin
          fail($sformatf("event %p, expected %p", assembler_regs_event, expected));
        end
        if (assembler_regs_event.code == EV_SENSE_DUPLICATE) duplicate_events++;
        if (assembler_regs_event.code == EV_SENSE_STALE) stale_events++;
      end
      if (assembler_retry_done_valid) begin
        lsh_sense_done_t expected;
        if (expect_dones.size() == 0) begin
          fail("sense done with none expected");
        end
        expected = expect_dones.pop_front();
        if (assembler_retry_done !== expected) begin
          fail($sformatf("sense done %p, expected %p", assembler_retry_done, expected));
        end
        done_count++;
      end
      if (cwbuf_regs_event_valid) begin
        if (!parity_allowed) begin
          fail("buffer parity event");
        end
        parity_events++;
      end
      if (count_stalls && s_axis_sense_tvalid && !s_axis_sense_tready) begin
        stall_count++;
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_cwbuf_req_valid[engine] && !cwbuf_engine_req_ready[engine]) begin
          engine_wait[engine]++;
          if (engine_wait[engine] > ENGINE_WAIT_BOUND) begin
            fail($sformatf("engine port %0d waited past the bound", engine));
          end
        end else begin
          engine_wait[engine] = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Sense stream driver
  // ===========================================================================

  task automatic send_packets();
    while (packets.size() != 0) begin
      packet_t packet;
      packet = packets.pop_front();
      for (int beat = 0; beat < packet.length; beat++) begin
        if (stream_gaps) begin
          while ($urandom_range(
              99
          ) < 20) begin
            s_axis_sense_tvalid <= 1'b0;
            @(posedge clk);
          end
        end
        s_axis_sense_tvalid <= 1'b1;
        s_axis_sense_tdata  <= beat_bits(packet.id, beat);
        s_axis_sense_tid    <= packet.jid;
        s_axis_sense_tuser  <= packet.strobe;
        s_axis_sense_tlast  <= (beat == packet.length - 1);
        @(posedge clk);
        while (!s_axis_sense_tready) begin
          @(posedge clk);
        end
        beat_count++;
      end
    end
    s_axis_sense_tvalid <= 1'b0;
    s_axis_sense_tlast  <= 1'b0;
  endtask

  task automatic send_stage(input lsh_sense_id_t jid, input logic [NUM_READ_KINDS-1:0] mask,
                            input bit preset);
    retry_assembler_expect_valid <= 1'b1;
    retry_assembler_expect       <= '{jid: jid, neighbor_preset: preset, strobe_mask: mask};
    model_expect(jid, mask, preset);
    @(posedge clk);
    retry_assembler_expect_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_expect(input lsh_sense_id_t jid, input logic [MAX_STROBES:0] mask);
    send_stage(jid, NUM_READ_KINDS'(mask), 1'b0);
  endtask

  task automatic wait_drained();
    int quiet;
    quiet = 0;
    while (quiet < DRAIN_CYCLES) begin
      @(posedge clk);
      if (expect_reports.size() == 0 && expect_events.size() == 0 && expect_dones.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired while draining");
      end
    end
  endtask

  // ===========================================================================
  // Buffer read-back on engine port 0, noise reads on engine port 1
  // ===========================================================================

  bit noise_enable;

  always @(posedge clk) begin
    seed_stream(STREAM_NOISE);
    if (!rst_n) begin
      engine_cwbuf_req_valid[1] <= 1'b0;
      engine_cwbuf_req[1]       <= '0;
    end else if (!engine_cwbuf_req_valid[1] || cwbuf_engine_req_ready[1]) begin
      engine_cwbuf_req_valid[1] <= noise_enable && (draw(STREAM_NOISE, 0, 99) < 60);
      engine_cwbuf_req[1] <= '{
          slot: SLOT_W'(draw(STREAM_NOISE, 0, NUM_SLOTS - 1)),
          row: ROW_W'(draw(STREAM_NOISE, 0, BASE_COLS - 1)),
          write: 1'b0,
          data: '0
      };
    end
  end

  task automatic check_slot(input int slot);
    int issued;
    int returned;
    issued   = 0;
    returned = 0;
    while (returned < BASE_COLS) begin
      engine_cwbuf_req_valid[0] <= (issued < BASE_COLS);
      engine_cwbuf_req[0] <= '{slot: SLOT_W'(slot), row: ROW_W'(issued), write: 1'b0, data: '0};
      @(posedge clk);
      if (engine_cwbuf_req_valid[0] && cwbuf_engine_req_ready[0]) begin
        issued++;
      end
      if (cwbuf_engine_rsp_valid[0]) begin
        if (model_poison[slot][returned]) begin
          if (!cwbuf_engine_rsp[0].parity_error) begin
            fail($sformatf("slot %0d row %0d was not written back poisoned", slot, returned));
          end
        end else if (model_known[slot][returned]) begin
          if (cwbuf_engine_rsp[0].parity_error) begin
            fail($sformatf("slot %0d row %0d parity error", slot, returned));
          end
          if (cwbuf_engine_rsp[0].data !== model_row[slot][returned]) begin
            for (int lane = 0; lane < Z; lane++) begin
              if (cwbuf_engine_rsp[0].data[lane*BIN_W+:BIN_W]
                  !== model_row[slot][returned][lane*BIN_W+:BIN_W]) begin
                $display("lane %0d: buffer %0d, model %0d", lane,
                         cwbuf_engine_rsp[0].data[lane*BIN_W+:BIN_W],
                         model_row[slot][returned][lane*BIN_W+:BIN_W]);
              end
            end
            fail($sformatf("slot %0d row %0d bins differ from the model", slot, returned));
          end
        end
        returned++;
      end
    end
    engine_cwbuf_req_valid[0] <= 1'b0;
  endtask

  // ===========================================================================
  // Rounds
  // ===========================================================================

  function automatic logic [MAX_STROBES:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return 7'b000_0001;
      1: return 7'b000_0111;
      2: return 7'b001_1111;
      default: return 7'b111_1111;
    endcase
  endfunction

  // Stages of one or three victim reads, with the neighbor read or preset
  function automatic void neighbor_mask(output logic [NUM_READ_KINDS-1:0] mask, output bit preset);
    mask   = ($urandom_range(1) == 0) ? 8'b0000_0001 : 8'b0000_0111;
    preset = 1'b0;
    case ($urandom_range(
        3
    ))
      0: preset = 1'b1;
      1: preset = 1'b0;
      default: mask[NUM_READ_KINDS-1] = 1'b1;
    endcase
  endfunction

  function automatic void shuffle_packets(ref packet_t list[$]);
    for (int index = list.size() - 1; index > 0; index--) begin
      int other;
      packet_t swap;
      other = $urandom_range(index);
      swap = list[index];
      list[index] = list[other];
      list[other] = swap;
    end
  endfunction

  // One stage on each of a few slots, with stale, repeated and malformed
  // packets mixed in, in random order
  task automatic random_round(input bit clean, input bit neighbor = 1'b0);
    packet_t round_packets[$];
    int slots[$];
    int count;
    int last_strobe;
    last_strobe = neighbor ? NUM_READ_KINDS - 1 : MAX_STROBES;
    count = $urandom_range(1, 6);
    for (int index = 0; index < count; index++) begin
      int slot;
      lsh_sense_id_t jid;
      logic [NUM_READ_KINDS-1:0] mask;
      bit preset;
      slot = $urandom_range(NUM_SLOTS - 1);
      if (slot inside {slots}) begin
        continue;
      end
      slots.push_back(slot);
      jid.slot = SLOT_W'(slot);
      jid.epoch = model_epoch[slot] + 1'b1;
      preset = 1'b0;
      if (neighbor) begin
        neighbor_mask(mask, preset);
      end else begin
        mask = NUM_READ_KINDS'(random_mask());
      end
      send_stage(jid, mask, preset);
      for (int strobe = 0; strobe <= last_strobe; strobe++) begin
        packet_t packet;
        packet.jid = jid;
        packet.strobe = STROBE_W'(strobe);
        packet.length = BASE_COLS;
        if (!clean && $urandom_range(99) < 8) begin
          packet.length = $urandom_range(1, BASE_COLS + 12);
        end
        packet.id = packet_count++;
        if (mask[strobe]) begin
          round_packets.push_back(packet);
          if (!clean && $urandom_range(99) < 10) begin
            packet.id = packet_count++;
            round_packets.push_back(packet);
          end
        end else if (!clean && $urandom_range(99) < 10) begin
          round_packets.push_back(packet);
        end
      end
      if (!neighbor && !clean && $urandom_range(99) < 10) begin
        packet_t packet;
        packet.jid = jid;
        packet.strobe = 3'd7;
        packet.length = BASE_COLS;
        packet.id = packet_count++;
        round_packets.push_back(packet);
      end
      if (!clean && $urandom_range(99) < 30) begin
        packet_t packet;
        packet.jid = jid;
        packet.jid.epoch = jid.epoch - 1'b1;
        packet.strobe = 0;
        packet.length = $urandom_range(1, BASE_COLS);
        packet.id = packet_count++;
        round_packets.push_back(packet);
      end
    end
    shuffle_packets(round_packets);
    foreach (round_packets[index]) begin
      model_packet(round_packets[index]);
    end
    send_packets();
    wait_drained();
    foreach (slots[index]) begin
      check_slot(slots[index]);
    end
  endtask

  // A hard read into every slot, so that no row is read before it is written
  task automatic fill_round();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lsh_sense_id_t jid;
      jid.slot  = SLOT_W'(slot);
      jid.epoch = model_epoch[slot] + 1'b1;
      send_expect(jid, 7'b000_0001);
      model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    end
    send_packets();
    wait_drained();
  endtask

  // Short packets of one slot back to back, so that reads of a row meet
  // writes of the same row still in flight
  task automatic hazard_round();
    lsh_sense_id_t jid;
    jid.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    send_expect(jid, 7'b111_1111);
    for (int strobe = 0; strobe <= MAX_STROBES; strobe++) begin
      packet_t packet;
      packet.jid    = jid;
      packet.strobe = STROBE_W'(strobe);
      packet.length = (strobe == 0) ? BASE_COLS : $urandom_range(1, 4);
      packet.id     = packet_count++;
      model_packet(packet);
    end
    send_packets();
    wait_drained();
    check_slot(jid.slot);
  endtask

  // The rows that a packet cut short by a stage change wrote are not modelled
  function automatic void forget_slot(input int slot);
    for (int row = 0; row < BASE_COLS; row++) begin
      model_known[slot][row] = 1'b0;
    end
  endfunction

  // Counts of the reports and events seen since the last call
  task automatic expect_counts(input string step, input int returns, input int duplicates,
                               input int stales, input int dones);
    if (report_count - mark_reports != returns || duplicate_events - mark_duplicates != duplicates
        || stale_events - mark_stales != stales || done_count - mark_dones != dones) begin
      fail($sformatf(
           "%s: %0d returns, %0d duplicates, %0d stale, %0d done, expected %0d %0d %0d %0d",
           step,
           report_count - mark_reports,
           duplicate_events - mark_duplicates,
           stale_events - mark_stales,
           done_count - mark_dones,
           returns,
           duplicates,
           stales,
           dones
           ));
    end
    mark_reports = report_count;
    mark_duplicates = duplicate_events;
    mark_stales = stale_events;
    mark_dones = done_count;
  endtask

  task automatic send_strobes(input lsh_sense_id_t jid, input int strobes[$]);
    foreach (strobes[index]) begin
      model_packet('{jid: jid, strobe: STROBE_W'(strobes[index]), length: BASE_COLS,
                   id: packet_count++});
    end
    send_packets();
    wait_drained();
  endtask

  // A strobe repeated within its stage, during its decode and after the
  // slot's next stage has started is never counted as a return
  task automatic duplicate_round();
    lsh_sense_id_t jid;
    lsh_sense_id_t old_jid;
    jid.slot = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    mark_reports = report_count;
    mark_duplicates = duplicate_events;
    mark_stales = stale_events;
    mark_dones = done_count;
    send_expect(jid, 7'b111_1111);

    send_strobes(jid, '{0, 1, 2, 3, 2, 4, 5});
    expect_counts("repeat within the stage", 6, 1, 0, 0);
    send_strobes(jid, '{6});
    expect_counts("last strobe of the stage", 1, 0, 0, 1);
    check_slot(jid.slot);

    send_strobes(jid, '{2, 6, 0});
    expect_counts("repeats during the decode", 0, 3, 0, 0);

    old_jid   = jid;
    jid.epoch = jid.epoch + 1'b1;
    send_expect(jid, 7'b000_0111);
    send_strobes(old_jid, '{2});
    expect_counts("old copy in the next stage", 0, 0, 1, 0);
    send_strobes(jid, '{1, 0});
    send_strobes(old_jid, '{5});
    send_strobes(jid, '{0, 2});
    expect_counts("next stage", 3, 1, 1, 1);
    check_slot(jid.slot);
  endtask

  // ===========================================================================
  // Neighbor stages
  // ===========================================================================

  // Bins of a neighbor stage straight from its reads: {n, count}, n being the
  // neighbor read's bit, or nbit when the stage has no neighbor read
  task automatic check_neighbor_bins(input lsh_sense_id_t jid, input int victim_ids[$],
                                     input int neighbor_id, input bit nbit);
    for (int row = 0; row < BASE_COLS; row++) begin
      logic [SENSE_W-1:0] neighbor_bits;
      logic [SENSE_W-1:0] victim_bits[$];
      neighbor_bits = (neighbor_id < 0) ? {SENSE_W{nbit}} : beat_bits(neighbor_id, row);
      foreach (victim_ids[index]) victim_bits.push_back(beat_bits(victim_ids[index], row));
      for (int lane = 0; lane < Z; lane++) begin
        int count;
        logic [BIN_W-1:0] bin;
        count = 0;
        foreach (victim_bits[index]) count += int'(victim_bits[index][lane]);
        bin = {neighbor_bits[lane], 2'(count)};
        if (model_row[jid.slot][row][lane*BIN_W+:BIN_W] !== bin) begin
          fail($sformatf(
               "slot %0d row %0d lane %0d: model bin %0d, {n, count} %0d",
               jid.slot,
               row,
               lane,
               model_row[jid.slot][row][lane*BIN_W+:BIN_W],
               bin
               ));
        end
      end
    end
    check_slot(jid.slot);
  endtask

  function automatic lsh_sense_id_t next_jid(input int slot);
    lsh_sense_id_t jid;
    jid.slot  = SLOT_W'(slot);
    jid.epoch = model_epoch[slot] + 1'b1;
    return jid;
  endfunction

  // One neighbor stage with its packets in the order given. Returns the ids
  // of the victim reads and of the neighbor read that merged.
  task automatic neighbor_stage(input lsh_sense_id_t jid, input logic [NUM_READ_KINDS-1:0] mask,
                                input bit preset, input int order[$], output int victim_ids[$],
                                output int neighbor_id);
    logic [NUM_READ_KINDS-1:0] seen;
    victim_ids = {};
    neighbor_id = -1;
    seen = '0;
    send_stage(jid, mask, preset);
    foreach (order[index]) begin
      int id;
      id = packet_count;
      if (mask[order[index]] && !seen[order[index]]) begin
        if (order[index] == 7) neighbor_id = id;
        else victim_ids.push_back(id);
      end
      seen[order[index]] = 1'b1;
      model_packet('{jid: jid, strobe: STROBE_W'(order[index]), length: BASE_COLS,
                   id: packet_count++});
    end
    send_packets();
    wait_drained();
  endtask

  task automatic neighbor_round();
    lsh_sense_id_t jid;
    lsh_sense_id_t old_jid;
    int victim_ids[$];
    int neighbor_id;
    int slot;
    slot = $urandom_range(NUM_SLOTS - 1);
    mark_reports = report_count;
    mark_duplicates = duplicate_events;
    mark_stales = stale_events;
    mark_dones = done_count;

    // strobe 7 first, between and last
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0111, 1'b0, '{7, 0, 1, 2}, victim_ids, neighbor_id);
    expect_counts("neighbor read first", 4, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0111, 1'b0, '{2, 0, 7, 1}, victim_ids, neighbor_id);
    expect_counts("neighbor read between", 4, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0111, 1'b0, '{1, 2, 0, 7}, victim_ids, neighbor_id);
    expect_counts("neighbor read last", 4, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0001, 1'b0, '{0, 7}, victim_ids, neighbor_id);
    expect_counts("hard read and neighbor read", 2, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);

    // a repeated and a late neighbor read
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0111, 1'b0, '{0, 7, 7, 1}, victim_ids, neighbor_id);
    expect_counts("repeated neighbor read", 3, 1, 0, 0);
    send_strobes(jid, '{2});
    victim_ids.push_back(packet_count - 1);
    expect_counts("stage end after the repeat", 1, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);
    send_strobes(jid, '{7});
    expect_counts("neighbor read during the decode", 0, 1, 0, 0);
    old_jid = jid;
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b1000_0001, 1'b0, '{7}, victim_ids, neighbor_id);
    send_strobes(old_jid, '{7});
    expect_counts("old neighbor read in the next stage", 1, 0, 1, 0);
    send_strobes(jid, '{0});
    victim_ids.push_back(packet_count - 1);
    expect_counts("next stage end", 1, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, neighbor_id, 1'b0);

    // strobe 7 in a stage without a neighbor read counts and is dropped
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b0000_0111, 1'b0, '{0, 7, 1, 2}, victim_ids, neighbor_id);
    expect_counts("neighbor read not issued", 3, 0, 2, 1);
    forget_slot(slot);

    // preset stages, in any packet order
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b0000_0111, 1'b1, '{1, 0, 2}, victim_ids, neighbor_id);
    expect_counts("preset stage", 3, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, -1, 1'b1);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b0000_0111, 1'b0, '{2, 1, 0}, victim_ids, neighbor_id);
    expect_counts("stage after a preset stage", 3, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, -1, 1'b0);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b0000_0001, 1'b1, '{0}, victim_ids, neighbor_id);
    expect_counts("preset hard read", 1, 0, 0, 1);
    check_neighbor_bins(jid, victim_ids, -1, 1'b1);
    jid = next_jid(slot);
    neighbor_stage(jid, 8'b0000_0111, 1'b1, '{2, 7, 0, 1}, victim_ids, neighbor_id);
    expect_counts("neighbor read in a preset stage", 3, 0, 2, 1);
    forget_slot(slot);
    $display("neighbor stages: ok");
  endtask

  // The stage is left in the middle of a packet, which then ends stale
  task automatic cancel_round();
    lsh_sense_id_t jid;
    packet_t  packet;
    jid.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    send_expect(jid, 7'b000_0001);
    packet = '{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++};
    packets.push_back(packet);
    expect_reports.push_back('{jid: jid, strobe: '0, kind: PKT_STALE});
    expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: jid.slot, code: EV_SENSE_STALE});
    fork
      send_packets();
      begin
        repeat (60) @(posedge clk);
        send_expect(jid, '0);
      end
    join
    wait_drained();
    forget_slot(jid.slot);
  endtask

  // An upset of the packet state or class in the middle of a packet restarts
  // the stage, and the rest of the packet still counts as its return
  task automatic fault_round(input bit class_upset);
    lsh_sense_id_t jid;
    packet_t  packet;
    jid.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    send_expect(jid, 7'b000_0011);
    packet = '{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++};
    packets.push_back(packet);
    expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: jid.slot, code: EV_FSM_ILLEGAL});
    expect_dones.push_back('{jid: jid, error: 1'b0, fault: 1'b1});
    expect_reports.push_back('{jid: jid, strobe: '0, kind: PKT_STALE});
    expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: jid.slot, code: EV_SENSE_STALE});
    model_mask[jid.slot] = '0;
    fork
      send_packets();
      begin
        repeat (40) @(posedge clk);
        @(negedge clk);
        if (class_upset) begin
          u_dut.packet_class_q = 3'b111;
        end else begin
          u_dut.state_q = 2'b11;
        end
      end
    join
    wait_drained();
    forget_slot(jid.slot);
  endtask

  // An upset of the packet state between packets is logged and changes no
  // stage: the stage goes on and ends with its own packets
  task automatic idle_fault_round();
    lsh_sense_id_t jid;
    jid.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    send_expect(jid, 7'b000_0011);
    model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    send_packets();
    wait_drained();

    expect_events.push_back('{unit: UNIT_ASSEMBLER, slot: jid.slot, code: EV_FSM_ILLEGAL});
    @(negedge clk);
    u_dut.state_q = 2'b00;
    wait_drained();

    model_packet('{jid: jid, strobe: 3'd1, length: BASE_COLS, id: packet_count++});
    send_packets();
    wait_drained();
    check_slot(jid.slot);
  endtask

  // A parity error on a merge read is written back poisoned. The fault is an
  // inverted bit of the stored parity word in the bank's macro model.
  localparam int BUF_BANKS = 4;
  localparam int BUF_TILE_WORDS = 256;
  localparam int BUF_TILE_ROWS = (NUM_SLOTS * BASE_COLS / BUF_BANKS + BUF_TILE_WORDS - 1)
                                 / BUF_TILE_WORDS;

  event parity_flip;
  int   flip_bank;
  int   flip_tile;
  int   flip_word;
  int   flip_bit;

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_flip_bank
    for (genvar tile = 0; tile < BUF_TILE_ROWS; tile++) begin : g_flip_tile
      always @(parity_flip) begin
        if (flip_bank == bank && flip_tile == tile) begin
          u_cwbuf.g_bank[bank].u_parity_ram.g_tiles.g_row[tile].g_col[0].g_macro.u_macro
              .mem_q[flip_word][flip_bit] ^= 1'b1;
        end
      end
    end
  end

  task automatic corrupt_parity(input int slot, input int row);
    int word;
    word = slot * (BASE_COLS / BUF_BANKS) + row / BUF_BANKS;
    flip_bank = row % BUF_BANKS;
    flip_tile = word / BUF_TILE_WORDS;
    flip_word = word % BUF_TILE_WORDS;
    flip_bit = $urandom_range(31);
    ->parity_flip;
  endtask

  task automatic parity_round();
    lsh_sense_id_t jid;
    int row;
    jid.slot = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    row = $urandom_range(BASE_COLS - 1);
    send_expect(jid, 7'b000_0011);
    model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    send_packets();
    wait_drained();

    @(negedge clk);
    corrupt_parity(jid.slot, row);
    model_poison[jid.slot][row] = 1'b1;
    parity_allowed = 1'b1;
    parity_events = 0;
    model_packet('{jid: jid, strobe: 3'd1, length: BASE_COLS, id: packet_count++});
    model_poison[jid.slot][row] = 1'b1;
    send_packets();
    wait_drained();
    check_slot(jid.slot);
    repeat (8) @(posedge clk);
    parity_allowed = 1'b0;
    if (parity_events == 0) begin
      fail("no parity event for a corrupted row");
    end

    // A new stage rewrites the poisoned row
    jid.epoch = jid.epoch + 1'b1;
    send_expect(jid, 7'b000_0001);
    model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    send_packets();
    wait_drained();
    check_slot(jid.slot);
  endtask

  // Packets while the block is disabled are dropped without a report
  task automatic disabled_round();
    lsh_sense_id_t jid;
    jid.slot  = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    jid.epoch = model_epoch[jid.slot] + 1'b1;
    send_expect(jid, 7'b000_0001);
    regs_all_disabled <= 1'b1;
    model_disabled = 1'b1;
    @(posedge clk);
    for (int index = 0; index < 3; index++) begin
      model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    end
    send_packets();
    wait_drained();
    regs_all_disabled <= 1'b0;
    model_disabled = 1'b0;
    @(posedge clk);
  endtask

  // One-beat packets of every strobe for several slots, back to back, all
  // merging row 0, while engine port 1 reads at random. The merge reads and
  // writes then hold bank 0 in every cycle of the run.
  task automatic short_merge_round();
    int busy_slots[$];
    packet_t short_packets[$];
    while (busy_slots.size() < 5) begin
      int slot;
      slot = $urandom_range(NUM_SLOTS - 1);
      if (!(slot inside {busy_slots})) busy_slots.push_back(slot);
    end
    foreach (busy_slots[index]) begin
      lsh_sense_id_t jid;
      jid.slot  = SLOT_W'(busy_slots[index]);
      jid.epoch = model_epoch[busy_slots[index]] + 1'b1;
      send_expect(jid, 7'b111_1111);
    end
    for (int strobe = 0; strobe <= MAX_STROBES; strobe++) begin
      foreach (busy_slots[index]) begin
        lsh_sense_id_t jid;
        jid.slot  = SLOT_W'(busy_slots[index]);
        jid.epoch = model_epoch[busy_slots[index]];
        short_packets.push_back('{jid: jid, strobe: STROBE_W'(strobe), length: 1,
                                id: packet_count++});
      end
    end
    foreach (short_packets[index]) model_packet(short_packets[index]);
    send_packets();
    wait_drained();
    foreach (busy_slots[index]) check_slot(busy_slots[index]);
  endtask

  // The first packet of a stage is written without a merge read. One-beat
  // first packets of every slot, back to back, then hold bank 0 with plain
  // writes alone, while engine port 0 asks for a row of bank 0 early in the
  // run and engine port 1 reads at random.
  task automatic short_write_round();
    packet_t short_packets[$];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lsh_sense_id_t jid;
      jid.slot  = SLOT_W'(slot);
      jid.epoch = model_epoch[slot] + 1'b1;
      send_expect(jid, 7'b000_0011);
      short_packets.push_back('{jid: jid, strobe: '0, length: 1, id: packet_count++});
    end
    foreach (short_packets[index]) model_packet(short_packets[index]);
    fork
      send_packets();
      begin
        repeat (6) @(posedge clk);
        engine_cwbuf_req_valid[0] <= 1'b1;
        engine_cwbuf_req[0] <= '{slot: '0, row: ROW_W'(BUF_BANKS), write: 1'b0, data: '0};
        @(posedge clk);
        while (!cwbuf_engine_req_ready[0]) @(posedge clk);
        engine_cwbuf_req_valid[0] <= 1'b0;
      end
    join
    wait_drained();
    for (int slot = 0; slot < NUM_SLOTS; slot++) check_slot(slot);
  endtask

  // New stages start while other slots return reads at one head per cycle.
  // Each started slot must count only its own packets.
  task automatic overlap_round();
    int busy_slots[$];
    int new_slots[$];
    packet_t short_packets[$];
    packet_t stage_packets[$];

    // busy slots, one full packet each
    while (busy_slots.size() < 5) begin
      int slot;
      slot = $urandom_range(NUM_SLOTS - 1);
      if (!(slot inside {busy_slots})) busy_slots.push_back(slot);
    end
    while (new_slots.size() < 8) begin
      int slot;
      slot = $urandom_range(NUM_SLOTS - 1);
      if (!(slot inside {busy_slots}) && !(slot inside {new_slots})) new_slots.push_back(slot);
    end
    foreach (busy_slots[index]) begin
      lsh_sense_id_t jid;
      jid.slot  = SLOT_W'(busy_slots[index]);
      jid.epoch = model_epoch[busy_slots[index]] + 1'b1;
      send_expect(jid, 7'b111_1111);
      model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
    end
    send_packets();

    // one-beat repeats, each classified and dropped as a duplicate
    for (int repeat_index = 0; repeat_index < MAX_STROBES; repeat_index++) begin
      foreach (busy_slots[index]) begin
        lsh_sense_id_t jid;
        jid.slot  = SLOT_W'(busy_slots[index]);
        jid.epoch = model_epoch[busy_slots[index]];
        short_packets.push_back('{jid: jid, strobe: '0, length: 1, id: packet_count++});
      end
    end
    foreach (short_packets[index]) model_packet(short_packets[index]);

    fork
      send_packets();
      begin
        repeat ($urandom_range(1, 4)) @(posedge clk);
        foreach (new_slots[index]) begin
          lsh_sense_id_t jid;
          jid.slot  = SLOT_W'(new_slots[index]);
          jid.epoch = model_epoch[new_slots[index]] + 1'b1;
          send_expect(jid, random_mask());
        end
      end
    join
    wait_drained();

    // the new stages return in full
    foreach (new_slots[index]) begin
      for (int strobe = 0; strobe <= MAX_STROBES; strobe++) begin
        lsh_sense_id_t jid;
        jid.slot  = SLOT_W'(new_slots[index]);
        jid.epoch = model_epoch[new_slots[index]];
        if (model_mask[new_slots[index]][strobe]) begin
          stage_packets.push_back('{jid: jid, strobe: STROBE_W'(strobe), length: BASE_COLS,
                                  id: packet_count++});
        end
      end
    end
    shuffle_packets(stage_packets);
    foreach (stage_packets[index]) model_packet(stage_packets[index]);
    send_packets();
    wait_drained();
    foreach (new_slots[index]) check_slot(new_slots[index]);
  endtask

  // Bins of a stage straight from its merged packets: a row counts the bits
  // of every packet that reached it, from the preset neighbor bit
  task automatic check_stage_bins(input int slot, input bit preset, input int ids[$],
                                  input int lengths[$]);
    for (int row = 0; row < BASE_COLS; row++) begin
      int reached;
      reached = 0;
      foreach (ids[index]) if (lengths[index] > row) reached++;
      if (reached == 0) continue;
      for (int lane = 0; lane < Z; lane++) begin
        logic [BIN_W-1:0] bin;
        bin = preset ? 3'd4 : 3'd0;
        foreach (ids[index]) begin
          if (lengths[index] > row) bin += BIN_W'(beat_bits(ids[index], row)[lane]);
        end
        if (model_row[slot][row][lane*BIN_W+:BIN_W] !== bin || !model_known[slot][row]) begin
          fail($sformatf("slot %0d row %0d lane %0d: model bin %0d, count of the reads %0d", slot,
                         row, lane, model_row[slot][row][lane*BIN_W+:BIN_W], bin));
        end
      end
    end
    check_slot(slot);
  endtask

  // Stages of three reads whose packets come short and full in several
  // orders. Rows past the end of the earlier packets count only the packets
  // that reached them, and no merge reads a row the stage has not written.
  task automatic short_first_round();
    int orders[5][3] = '{'{20, 148, 148}, '{1, 148, 148}, '{7, 60, 148}, '{148, 9, 148},
                          '{60, 7, 148}};
    for (int order = 0; order < 5; order++) begin
      for (int preset = 0; preset < 2; preset++) begin
        lsh_sense_id_t jid;
        int ids[$];
        int lengths[$];
        int strobes[$];
        int malformed;
        jid = next_jid($urandom_range(NUM_SLOTS - 1));
        mark_reports = report_count;
        mark_duplicates = duplicate_events;
        mark_stales = stale_events;
        mark_dones = done_count;
        send_stage(jid, 8'b0000_0111, preset == 1);
        strobes = '{0, 1, 2};
        shuffle_strobes(strobes);
        malformed = 0;
        for (int index = 0; index < 3; index++) begin
          ids.push_back(packet_count);
          lengths.push_back(orders[order][index]);
          if (orders[order][index] != BASE_COLS) malformed++;
          model_packet('{jid: jid, strobe: STROBE_W'(strobes[index]),
                       length: orders[order][index], id: packet_count++});
        end
        send_packets();
        wait_drained();
        expect_counts("stage with short packets", 3, 0, 0, 1);
        check_stage_bins(jid.slot, preset == 1, ids, lengths);
      end
    end
    $display("short packets in every place of a stage: ok");
  endtask

  function automatic void shuffle_strobes(ref int list[$]);
    for (int index = list.size() - 1; index > 0; index--) begin
      int other;
      int swap;
      other = $urandom_range(index);
      swap = list[index];
      list[index] = list[other];
      list[other] = swap;
    end
  endfunction

  // One slot runs 70 stages of one hard read each. At every stage start a
  // copy of the packet of the stage 8, 16 and 63 stages back arrives
  // before the stage's own packet. Each copy is stale, and the stage's bins
  // are those of its own packet.
  task automatic late_copy_round();
    localparam int STAGES = 70;
    int slot;
    int stage_ids[STAGES];
    lsh_sense_id_t stage_jids[STAGES];
    int backs[3] = '{8, 16, 63};
    slot = $urandom_range(NUM_SLOTS - 1);
    for (int stage = 0; stage < STAGES; stage++) begin
      lsh_sense_id_t jid;
      int copies;
      jid = next_jid(slot);
      stage_jids[stage] = jid;
      mark_reports = report_count;
      mark_duplicates = duplicate_events;
      mark_stales = stale_events;
      mark_dones = done_count;
      send_expect(jid, 7'b000_0001);
      copies = 0;
      foreach (backs[index]) begin
        if (stage >= backs[index]) begin
          model_packet('{jid: stage_jids[stage-backs[index]], strobe: '0, length: BASE_COLS,
                       id: stage_ids[stage-backs[index]]});
          copies++;
        end
      end
      stage_ids[stage] = packet_count;
      model_packet('{jid: jid, strobe: '0, length: BASE_COLS, id: packet_count++});
      send_packets();
      wait_drained();
      expect_counts("late copies before the stage's own read", 1, 0, copies, 1);
      check_stage_bins(slot, 1'b0, '{stage_ids[stage]}, '{BASE_COLS});
    end
    $display("late copies of %0d stages: ok", STAGES);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = ROUNDS_DEFAULT;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    only_duplicate = $test$plusargs("duplicate_only");
    only_short_merges = $test$plusargs("short_merges_only");
    only_short_writes = $test$plusargs("short_writes_only");
    only_neighbor = $test$plusargs("neighbor_only");
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      model_epoch[slot] = SENSE_EPOCH_W'($urandom);
      model_mask[slot] = '0;
      model_reads[slot] = 0;
      model_returned[slot] = 0;
      model_got[slot] = '0;
      model_rows[slot] = 0;
      model_error[slot] = 1'b0;
      model_done[slot] = 1'b0;
      for (int row = 0; row < BASE_COLS; row++) begin
        model_known[slot][row] = 1'b0;
      end
    end
    model_disabled = 1'b0;
    parity_allowed = 1'b0;
    parity_events  = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int row = 0; row < BASE_COLS; row++) begin
        model_poison[slot][row] = 1'b0;
      end
    end
    cycle = 0;
    packet_count = 0;
    beat_count = 0;
    report_count = 0;
    duplicate_events = 0;
    stale_events = 0;
    mark_reports = 0;
    mark_duplicates = 0;
    mark_stales = 0;
    mark_dones = 0;
    returns_expected = 0;
    done_count = 0;
    stall_count = 0;
    engine_wait = '{default: 0};
    stream_gaps = 1'b1;
    count_stalls = 1'b0;
    noise_enable = 1'b0;
    s_axis_sense_tvalid = 1'b0;
    s_axis_sense_tlast = 1'b0;
    s_axis_sense_tdata = '0;
    s_axis_sense_tid = '0;
    s_axis_sense_tuser = '0;
    regs_all_disabled = 1'b0;
    retry_assembler_expect_valid = 1'b0;
    retry_assembler_expect = '0;
    engine_cwbuf_req_valid[0] = 1'b0;
    engine_cwbuf_req[0] = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    stream_gaps = 1'b0;
    fill_round();
    noise_enable = 1'b1;

    // Full-rate stream with engine reads alongside
    stream_gaps  = 1'b0;
    count_stalls = 1'b1;
    random_round(1'b1);
    count_stalls = 1'b0;
    if (stall_count != 0) begin
      fail($sformatf("clean stream stalled %0d cycles", stall_count));
    end

    if (only_short_writes) begin
      short_write_round();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("short_first_only")) begin
      short_first_round();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("late_copy_only")) begin
      late_copy_round();
      $display("TEST PASSED");
      $finish;
    end
    if (only_short_merges) begin
      short_merge_round();
      $display("TEST PASSED");
      $finish;
    end

    if (only_neighbor) begin
      neighbor_round();
      stream_gaps = 1'b1;
      for (int round = 0; round < rounds; round++) begin
        random_round(1'b0, 1'b1);
        if (round % 4 == 1) neighbor_round();
      end
      $display("packets %0d, beats %0d, reports %0d, stages done %0d", packet_count, beat_count,
               report_count, done_count);
      $display("TEST PASSED");
      $finish;
    end

    duplicate_round();
    if (only_duplicate) begin
      $display("returns %0d, duplicates %0d, stale %0d, stages done %0d", report_count,
               duplicate_events, stale_events, done_count);
      $display("TEST PASSED");
      $finish;
    end
    cancel_round();
    fault_round(1'b0);
    fault_round(1'b1);
    idle_fault_round();
    parity_round();
    stream_gaps = 1'b1;
    disabled_round();
    stream_gaps = 1'b0;
    overlap_round();
    for (int round = 0; round < rounds; round++) begin
      stream_gaps = round[0];
      random_round(1'b0);
      if (round % 4 == 0) begin
        hazard_round();
      end
      if (round % 4 == 2) begin
        overlap_round();
      end
    end

    if (done_count == 0) begin
      fail("no stage completed");
    end
    $display("packets %0d, beats %0d, reports %0d, stages done %0d", packet_count, beat_count,
             report_count, done_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_lsh_output_rebuild.sv : rebuild accumulator, commands and faults
// =============================================================================

module tb_lsh_output_rebuild;
  import lsh_pkg::*;
  import lsh_output_pkg::*;

  localparam int NUM_IMAGES = 96;
  localparam int INFO_BYTES = DATA_BEATS * BEAT_BYTES;
  localparam int PART_BYTES = INFO_BYTES - CRC_W / 8;
  localparam int RING_ENTRIES = 64;
  localparam logic [ADDR_W-1:0] RING_BASE = 40'h00_7FFF_0000;
  localparam logic [ADDR_W-1:0] DATA_BASE = 40'h31_0000_0000;
  localparam logic [ADDR_W-1:0] MEMBER_BASE = 40'h52_0000_0000;
  localparam int DEST_SPAN = 16384;
  localparam int WAIT_LIMIT = 20000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int QUIET_CYCLES = 400;
  localparam logic [SLOT_W-1:0] OWNER = SLOT_W'(5);
  localparam int TILE_ROWS = 2;
  localparam int TILE_COLS = 5;
  localparam int TILE_WORDS = 128;
  localparam int TILE_BITS = 64;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                           engine_output_unload_valid  [NUM_ENGINES];
  logic                           output_engine_unload_ready  [NUM_ENGINES];
  logic            [  DATA_W-1:0] engine_output_unload_data   [NUM_ENGINES];
  logic                           engine_output_unload_last   [NUM_ENGINES];
  lsh_unload_hdr_t                engine_output_unload_hdr    [NUM_ENGINES];
  logic                           engine_output_unload_discard[NUM_ENGINES];
  logic                           bf_output_unload_valid;
  logic                           output_bf_unload_ready;
  logic            [  DATA_W-1:0] bf_output_unload_data;
  logic                           bf_output_unload_last;
  lsh_unload_hdr_t                bf_output_unload_hdr;
  logic                           bf_output_unload_discard;
  logic                           output_retry_verdict_valid;
  lsh_verdict_t                   output_retry_verdict;
  logic                           retry_output_end_valid;
  logic                           retry_output_end_ready;
  lsh_job_end_t                   retry_output_end;
  logic                           output_retry_end_done_valid;
  logic            [  SLOT_W-1:0] output_retry_end_done_slot;
  logic                           retry_output_rb_valid;
  logic                           output_retry_rb_ready;
  lsh_rb_cmd_t                    retry_output_rb;
  logic                           output_retry_rb_fault_valid;
  logic                           output_retry_rb_fault_begun;
  logic                           intake_output_reject_ready;
  logic            [  ADDR_W-1:0] intake_output_ring_addr;
  logic                           output_intake_ring_advance;
  logic                           output_regs_busy;
  logic                           output_regs_count_valid;
  lsh_count_t                     output_regs_count;
  logic                           output_regs_event_valid;
  lsh_event_t                     output_regs_event;
  logic            [AXI_ID_W-1:0] m_axi_awid;
  logic            [  ADDR_W-1:0] m_axi_awaddr;
  logic            [         7:0] m_axi_awlen;
  logic            [         2:0] m_axi_awsize;
  logic            [         1:0] m_axi_awburst;
  logic            [         3:0] m_axi_awcache;
  logic            [         2:0] m_axi_awprot;
  logic                           m_axi_awvalid;
  logic                           m_axi_awready;
  logic            [  DATA_W-1:0] m_axi_wdata;
  logic            [  STRB_W-1:0] m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           m_axi_wvalid;
  logic                           m_axi_wready;
  logic            [AXI_ID_W-1:0] m_axi_bid;
  logic            [         1:0] m_axi_bresp;
  logic                           m_axi_bvalid;
  logic                           m_axi_bready;

  lsh_output u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .engine_output_unload_valid  (engine_output_unload_valid),
      .output_engine_unload_ready  (output_engine_unload_ready),
      .engine_output_unload_data   (engine_output_unload_data),
      .engine_output_unload_last   (engine_output_unload_last),
      .engine_output_unload_hdr    (engine_output_unload_hdr),
      .engine_output_unload_discard(engine_output_unload_discard),
      .bf_output_unload_valid      (bf_output_unload_valid),
      .output_bf_unload_ready      (output_bf_unload_ready),
      .bf_output_unload_data       (bf_output_unload_data),
      .bf_output_unload_last       (bf_output_unload_last),
      .bf_output_unload_hdr        (bf_output_unload_hdr),
      .bf_output_unload_discard    (bf_output_unload_discard),
      .output_retry_verdict_valid  (output_retry_verdict_valid),
      .output_retry_verdict        (output_retry_verdict),
      .retry_output_end_valid      (retry_output_end_valid),
      .retry_output_end_ready      (retry_output_end_ready),
      .retry_output_end            (retry_output_end),
      .output_retry_end_done_valid (output_retry_end_done_valid),
      .output_retry_end_done_slot  (output_retry_end_done_slot),
      .retry_output_rb_valid       (retry_output_rb_valid),
      .output_retry_rb_ready       (output_retry_rb_ready),
      .retry_output_rb             (retry_output_rb),
      .output_retry_rb_fault_valid (output_retry_rb_fault_valid),
      .output_retry_rb_fault_begun (output_retry_rb_fault_begun),
      .intake_output_reject_valid  (1'b0),
      .intake_output_reject_ready  (intake_output_reject_ready),
      .intake_output_reject        ('0),
      .intake_output_ring_addr     (intake_output_ring_addr),
      .intake_output_ring_phase    (1'b1),
      .intake_output_ring_space    (1'b1),
      .output_intake_ring_advance  (output_intake_ring_advance),
      .output_regs_busy            (output_regs_busy),
      .output_regs_count_valid     (output_regs_count_valid),
      .output_regs_count           (output_regs_count),
      .output_regs_event_valid     (output_regs_event_valid),
      .output_regs_event           (output_regs_event),
      .m_axi_awid                  (m_axi_awid),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_awsize                (m_axi_awsize),
      .m_axi_awburst               (m_axi_awburst),
      .m_axi_awcache               (m_axi_awcache),
      .m_axi_awprot                (m_axi_awprot),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wstrb                 (m_axi_wstrb),
      .m_axi_wlast                 (m_axi_wlast),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_bid                   (m_axi_bid),
      .m_axi_bresp                 (m_axi_bresp),
      .m_axi_bvalid                (m_axi_bvalid),
      .m_axi_bready                (m_axi_bready)
  );

  // ===========================================================================
  // Failure and watchdog
  // ===========================================================================

  int    cycle = 0;
  string scenario = "reset";

  task automatic fail(input string message);
    $error("cycle %0d, %s: %s", cycle, scenario, message);
    $fatal(1, "test failed");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // Every model drives at the falling edge with blocking assignments. A
  // transfer is taken at the rising edge and seen at the next falling edge.

  // Each process that draws random numbers seeds its own generator from
  // +seed at its first run
  localparam int NUM_STREAMS = 8;
  localparam int STREAM_MAIN = 0;
  localparam int STREAM_DRAM = 1;
  localparam int STREAM_SOURCE = 2;

  bit stream_seeded[NUM_STREAMS];

  task automatic seed_stream(input int stream);
    int unsigned seed;
    if (!stream_seeded[stream]) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      process::self().srandom(seed * NUM_STREAMS + stream);
      stream_seeded[stream] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Reference: CRC-32C and codeword images
  // ===========================================================================

  // Bitwise reflected CRC-32C of the interface specification, one byte at a time
  function automatic logic [31:0] ref_crc(input logic [7:0] bytes[], input int length);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc = crc ^ {24'h0, bytes[i]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  logic [DATA_W-1:0] image_beat     [NUM_IMAGES][DATA_BEATS];
  logic [      31:0] zero_part_crc;
  int                next_image = 0;

  function automatic logic [7:0] image_byte(input int k, input int b);
    return image_beat[k][b/BEAT_BYTES][8*(b%BEAT_BYTES)+:8];
  endfunction

  function automatic logic [31:0] image_stored(input int k);
    return {
      image_byte(k, INFO_BYTES - 1),
      image_byte(k, INFO_BYTES - 2),
      image_byte(k, INFO_BYTES - 3),
      image_byte(k, INFO_BYTES - 4)
    };
  endfunction

  function automatic logic [31:0] image_crc(input int k);
    logic [7:0] bytes[];
    bytes = new[PART_BYTES];
    foreach (bytes[i]) bytes[i] = image_byte(k, i);
    return ref_crc(bytes, PART_BYTES);
  endfunction

  // A member matches when its CRC, with the zero part's added for an
  // adjusted member, equals its stored field
  function automatic bit image_matches(input int k, input bit adjust);
    return (image_crc(k) ^ (adjust ? zero_part_crc : 32'h0)) == image_stored(k);
  endfunction

  // Random data part with its CRC
  function automatic int make_data_image();
    logic [7:0] bytes[];
    logic [31:0] crc;
    int k;
    k = next_image++;
    bytes = new[INFO_BYTES];
    for (int i = 0; i < PART_BYTES; i++) bytes[i] = 8'($urandom);
    crc = ref_crc(bytes, PART_BYTES);
    for (int i = 0; i < 4; i++) bytes[PART_BYTES+i] = crc[8*i+:8];
    for (int c = 0; c < DATA_BEATS; c++) begin
      for (int b = 0; b < BEAT_BYTES; b++) image_beat[k][c][8*b+:8] = bytes[c*BEAT_BYTES+b];
    end
    return k;
  endfunction

  function automatic int make_xor_image(input int parts[$]);
    int k;
    k = next_image++;
    for (int c = 0; c < DATA_BEATS; c++) begin
      image_beat[k][c] = '0;
      foreach (parts[p]) image_beat[k][c] ^= image_beat[parts[p]][c];
    end
    return k;
  endfunction

  // The same part with one bit flipped
  function automatic int make_flipped_image(input int source);
    int k;
    int flip;
    k = next_image++;
    flip = $urandom % (INFO_BYTES * 8);
    for (int c = 0; c < DATA_BEATS; c++) image_beat[k][c] = image_beat[source][c];
    image_beat[k][flip/DATA_W][flip%DATA_W] ^= 1'b1;
    return k;
  endfunction

  // ===========================================================================
  // Unload sources
  // ===========================================================================

  typedef struct {
    lsh_jid_t          jid;
    logic [ADDR_W-1:0] dest;
    int                image;
    int                discard_at;
  } unload_t;

  logic                         src_valid           [NUM_SOURCES];
  logic                         src_ready           [NUM_SOURCES];
  logic            [DATA_W-1:0] src_data            [NUM_SOURCES];
  logic                         src_last            [NUM_SOURCES];
  lsh_unload_hdr_t              src_hdr             [NUM_SOURCES];
  logic                         src_discard         [NUM_SOURCES];
  bit                           src_fired           [NUM_SOURCES];
  unload_t                      src_queue           [NUM_SOURCES] [$];
  bit                           src_active          [NUM_SOURCES];
  unload_t                      src_item            [NUM_SOURCES];
  int                           src_beat            [NUM_SOURCES];
  int                           unload_gap_pct = 10;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_port
    assign engine_output_unload_valid[e]   = src_valid[e];
    assign engine_output_unload_data[e]    = src_data[e];
    assign engine_output_unload_last[e]    = src_last[e];
    assign engine_output_unload_hdr[e]     = src_hdr[e];
    assign engine_output_unload_discard[e] = src_discard[e];
    assign src_ready[e]                    = output_engine_unload_ready[e];
  end

  assign bf_output_unload_valid   = src_valid[SOURCE_FIRST];
  assign bf_output_unload_data    = src_data[SOURCE_FIRST];
  assign bf_output_unload_last    = src_last[SOURCE_FIRST];
  assign bf_output_unload_hdr     = src_hdr[SOURCE_FIRST];
  assign bf_output_unload_discard = src_discard[SOURCE_FIRST];
  assign src_ready[SOURCE_FIRST]  = output_bf_unload_ready;

  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_source
    always @(posedge clk) begin
      src_fired[e] = rst_n && src_valid[e] && src_ready[e];
    end

    always @(negedge clk) begin
      seed_stream(STREAM_SOURCE + e);
      if (!rst_n) begin
        src_valid[e]   = 1'b0;
        src_discard[e] = 1'b0;
        src_active[e]  = 1'b0;
      end else begin
        src_discard[e] = 1'b0;
        if (src_active[e] && src_fired[e]) begin
          src_beat[e]++;
          src_valid[e] = 1'b0;
          if (src_beat[e] == DATA_BEATS) begin
            src_active[e] = 1'b0;
          end else if (src_beat[e] == src_item[e].discard_at) begin
            src_discard[e] = 1'b1;
            src_beat[e] = 0;
            src_item[e].discard_at = -1;
          end
        end
        if (!src_active[e] && src_queue[e].size() != 0) begin
          src_item[e]   = src_queue[e].pop_front();
          src_active[e] = 1'b1;
          src_beat[e]   = 0;
        end
        if (src_active[e] && !src_discard[e] && (src_valid[e] || ($urandom % 100) >= unload_gap_pct)) begin
          src_valid[e]         = 1'b1;
          src_data[e]          = image_beat[src_item[e].image][src_beat[e]];
          src_last[e]          = (src_beat[e] == DATA_BEATS - 1);
          src_hdr[e].jid       = src_item[e].jid;
          src_hdr[e].dest_addr = src_item[e].dest;
        end
      end
    end
  end

  task automatic unload(input int source, input lsh_jid_t jid, input logic [ADDR_W-1:0] dest,
                        input int image, input int discard_at = -1);
    src_queue[source].push_back('{jid: jid, dest: dest, image: image, discard_at: discard_at});
  endtask

  function automatic bit sources_idle();
    for (int e = 0; e < NUM_SOURCES; e++) begin
      if (src_active[e] || src_queue[e].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // DRAM model
  // ===========================================================================

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                len;
  } aw_t;

  typedef struct {
    int                due;
    logic [1:0]        resp;
    logic [ADDR_W-1:0] addr;
  } b_t;

  logic [7:0] memory[logic [ADDR_W-1:0]];
  aw_t aw_queue[$];
  b_t b_queue[$];
  int w_beat = 0;
  bit b_fired = 0;
  int aw_ready_pct = 70;
  int w_ready_pct = 80;
  int b_delay_max = 20;
  logic [ADDR_W-1:0] error_lo = '1;
  logic [ADDR_W-1:0] error_hi = '0;
  int zero_beats = 0;
  int aw_seen = 0;
  logic [ADDR_W-1:0] watch_lo = '1;
  logic [ADDR_W-1:0] watch_hi = '0;
  int watch_aw = 0;
  int watch_open = 0;
  logic [ADDR_W-1:0] ring_record_addr[$];

  function automatic bit in_range(input logic [ADDR_W-1:0] addr, input logic [ADDR_W-1:0] lo,
                                  input logic [ADDR_W-1:0] hi);
    return (addr >= lo) && (addr < hi);
  endfunction

  always @(negedge clk) begin
    seed_stream(STREAM_DRAM);
    if (!rst_n) begin
      m_axi_awready = 1'b0;
      m_axi_wready  = 1'b0;
      m_axi_bvalid  = 1'b0;
      m_axi_bid     = '0;
      m_axi_bresp   = '0;
      aw_queue.delete();
      b_queue.delete();
      w_beat  = 0;
      b_fired = 1'b0;
    end else begin
      m_axi_awready = ($urandom % 100) < aw_ready_pct;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back('{addr: m_axi_awaddr, len: int'(m_axi_awlen) + 1});
        aw_seen++;
        if (in_range(m_axi_awaddr, watch_lo, watch_hi)) begin
          watch_aw++;
          watch_open++;
        end
        if (in_range(m_axi_awaddr, MEMBER_BASE, MEMBER_BASE + 40'h1_0000_0000)) begin
          fail($sformatf("write to the member area at %h", m_axi_awaddr));
        end
      end

      m_axi_wready = ($urandom % 100) < w_ready_pct;
      if (m_axi_wvalid && m_axi_wready) begin
        logic [ADDR_W-1:0] addr;
        if (aw_queue.size() == 0) fail("write data ahead of its address");
        addr = aw_queue[0].addr + ADDR_W'(w_beat * BEAT_BYTES);
        if (m_axi_wlast != (w_beat == aw_queue[0].len - 1)) fail("WLAST out of place");
        if (m_axi_wstrb == '0) begin
          zero_beats++;
        end else if (m_axi_wstrb != '1) begin
          fail("partial strobes");
        end
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (m_axi_wstrb[b]) memory[addr+ADDR_W'(b)] = m_axi_wdata[8*b+:8];
        end
        if (in_range(addr, RING_BASE, RING_BASE + RING_ENTRIES * BEAT_BYTES)) begin
          ring_record_addr.push_back(addr);
          if (watch_open != 0) fail("record written with rebuilt bursts unanswered");
        end
        w_beat++;
        if (m_axi_wlast) begin
          b_t item;
          item.due  = cycle + 1 + ($urandom % (b_delay_max + 1));
          item.addr = aw_queue[0].addr;
          item.resp = in_range(aw_queue[0].addr, error_lo, error_hi) ? 2'b10 : 2'b00;
          b_queue.push_back(item);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end
      end

      if (b_fired) begin
        m_axi_bvalid = 1'b0;
        if (in_range(b_queue[0].addr, watch_lo, watch_hi)) watch_open--;
        void'(b_queue.pop_front());
      end
      if (!m_axi_bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        m_axi_bvalid = 1'b1;
        m_axi_bresp  = b_queue[0].resp;
      end
      b_fired = m_axi_bvalid && m_axi_bready;
    end
  end

  function automatic bit area_untouched(input logic [ADDR_W-1:0] dest);
    for (int b = 0; b < INFO_BYTES; b++) begin
      if (memory.exists(dest + ADDR_W'(b))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Columns written at dest must hold the image; returns the number of
  // columns found, which must be whole
  function automatic int columns_written(input logic [ADDR_W-1:0] dest, input int k);
    int count;
    count = 0;
    for (int c = 0; c < DATA_BEATS; c++) begin
      int present;
      present = 0;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        logic [ADDR_W-1:0] addr;
        addr = dest + ADDR_W'(c * BEAT_BYTES + b);
        if (memory.exists(addr)) begin
          present++;
          if (memory[addr] !== image_beat[k][c][8*b+:8]) begin
            $error("column %0d byte %0d at %h differs from image %0d", c, b, dest, k);
            $fatal(1, "test failed");
          end
        end
      end
      if (present != 0 && present != BEAT_BYTES) begin
        $error("column %0d at %h written in part", c, dest);
        $fatal(1, "test failed");
      end
      if (present != 0) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Ring and job ends
  // ===========================================================================

  logic [       5:0] ring_prod = '0;
  bit                end_fired = 1'b0;
  bit                end_done_seen = 1'b0;
  logic [SLOT_W-1:0] end_done_slot;

  always @(posedge clk) end_fired = rst_n && retry_output_end_valid && retry_output_end_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      ring_prod = '0;
    end else begin
      if (output_intake_ring_advance) ring_prod = ring_prod + 1'b1;
      if (output_retry_end_done_valid) begin
        end_done_seen = 1'b1;
        end_done_slot = output_retry_end_done_slot;
      end
    end
    intake_output_ring_addr = RING_BASE + ADDR_W'(ring_prod) * BEAT_BYTES;
  end

  // A job end, then its record, which must carry the status given
  task automatic end_job(input lsh_jid_t jid, input lsh_status_e status);
    int waited;
    logic [ADDR_W-1:0] addr;
    lsh_compl_t record;
    @(negedge clk);
    retry_output_end_valid = 1'b1;
    retry_output_end = '0;
    retry_output_end.jid = jid;
    retry_output_end.tag = TAG_W'(cycle);
    retry_output_end.status = status;
    end_done_seen = 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("job end not taken");
    end while (!end_fired);
    retry_output_end_valid = 1'b0;
    waited = 0;
    while (!end_done_seen) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("record never written");
    end
    if (end_done_slot != jid.slot) fail("record of another slot");
    addr = ring_record_addr[$];
    for (int b = 0; b < BEAT_BYTES; b++) record[8*b+:8] = memory[addr+ADDR_W'(b)];
    if (record.status != status || record.tag != retry_output_end.tag) begin
      fail($sformatf("record status %0d tag %h", record.status, record.tag));
    end
  endtask

  // ===========================================================================
  // Retry model: commands, verdicts, faults and events
  // ===========================================================================

  bit rb_fired = 1'b0;

  always @(posedge clk) rb_fired = rst_n && retry_output_rb_valid && output_retry_rb_ready;

  task automatic command(input lsh_rb_op_e op, input lsh_jid_t jid, input bit adjust = 1'b0,
                         input logic [ADDR_W-1:0] dest = '0);
    int waited;
    @(negedge clk);
    retry_output_rb_valid = 1'b1;
    retry_output_rb = '{op: op, jid: jid, crc_adjust: adjust, dest_addr: dest};
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("command %s not taken", op.name()));
    end while (!rb_fired);
    retry_output_rb_valid = 1'b0;
    retry_output_rb = '0;
  endtask

  // Verdicts of plain jobs are checked as they come. The others queue.
  typedef struct {
    logic [ADDR_W-1:0] dest;
    int                image;
    bit                crc_good;
  } plain_t;

  plain_t       plain_jobs     [logic [TID_W-1:0]];
  lsh_verdict_t verdicts       [$];
  lsh_event_t   events         [$];
  bit           faults         [$];
  int           plain_done = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (output_retry_verdict_valid) begin
        if (plain_jobs.exists(output_retry_verdict.jid)) begin
          plain_t job;
          job = plain_jobs[output_retry_verdict.jid];
          plain_jobs.delete(output_retry_verdict.jid);
          if (output_retry_verdict.begun) fail("plain job verdict with begun");
          if (job.crc_good) begin
            if (output_retry_verdict.verdict != VERDICT_OK) fail("plain job not written");
            if (columns_written(job.dest, job.image) != DATA_BEATS) fail("plain job data");
          end else if (output_retry_verdict.verdict != VERDICT_CRC) begin
            fail("plain job with a CRC mismatch not answered CRC");
          end
          plain_done++;
        end else begin
          verdicts.push_back(output_retry_verdict);
        end
      end
      if (output_regs_event_valid) events.push_back(output_regs_event);
      if (output_retry_rb_fault_valid) faults.push_back(output_retry_rb_fault_begun);
    end
  end

  task automatic plain_job(input int source, input lsh_jid_t jid, input logic [ADDR_W-1:0] dest,
                           input int image);
    plain_jobs[jid] = '{dest: dest, image: image, crc_good: image_matches(image, 1'b0)};
    unload(source, jid, dest, image);
  endtask

  task automatic expect_verdict(input lsh_jid_t jid, input lsh_verdict_e verdict, input bit begun);
    int waited;
    waited = 0;
    while (verdicts.size() == 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("no verdict for %h", jid));
    end
    if (verdicts[0].jid != jid || verdicts[0].verdict != verdict || verdicts[0].begun != begun) begin
      fail($sformatf(
           "verdict %h %s begun %0b, expected %h %s begun %0b",
           verdicts[0].jid,
           verdicts[0].verdict.name(),
           verdicts[0].begun,
           jid,
           verdict.name(),
           begun
           ));
    end
    void'(verdicts.pop_front());
  endtask

  task automatic expect_event(input lsh_event_e code, input logic [SLOT_W-1:0] slot);
    int waited;
    waited = 0;
    while (events.size() == 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("no %s event", code.name()));
    end
    if (events[0].unit != UNIT_OUTPUT || events[0].code != code || events[0].slot != slot) begin
      fail($sformatf(
           "event %s slot %0d, expected %s slot %0d",
           events[0].code.name(),
           events[0].slot,
           code.name(),
           slot
           ));
    end
    void'(events.pop_front());
  endtask

  task automatic expect_fault(input bit begun);
    int waited;
    waited = 0;
    while (faults.size() == 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("no fault pulse");
    end
    if (faults[0] != begun) fail($sformatf("fault begun %0b, expected %0b", faults[0], begun));
    void'(faults.pop_front());
  endtask

  // Nothing more may come, and every plain job must be answered
  task automatic settle();
    int waited;
    waited = 0;
    while (!sources_idle() || plain_jobs.size() != 0 || output_regs_busy || b_queue.size() != 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("traffic did not settle");
    end
    repeat (QUIET_CYCLES) @(negedge clk);
    if (verdicts.size() != 0) begin
      fail($sformatf("unexpected verdict %h %s", verdicts[0].jid, verdicts[0].verdict.name()));
    end
    if (events.size() != 0) fail($sformatf("unexpected event %s", events[0].code.name()));
    if (faults.size() != 0) fail("unexpected fault pulse");
  endtask

  task automatic wait_member_taken();
    int waited;
    waited = 0;
    while (!u_dut.take_member) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("member never taken");
    end
  endtask

  task automatic wait_aw_at(input logic [ADDR_W-1:0] dest);
    int waited;
    waited   = 0;
    watch_lo = dest;
    watch_hi = dest + INFO_BYTES;
    watch_aw = 0;
    while (watch_aw == 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("rebuilt write never began");
    end
  endtask

  // ===========================================================================
  // Accumulator upsets
  // ===========================================================================

  event flip_event;
  int   flip_row;
  int   flip_bit;
  int   flip_count;

  // One stored bit of a row is inverted in the macro model
  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_flip_row
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_flip_col
      always @(flip_event) begin
        if (flip_row / TILE_WORDS == r && flip_bit / TILE_BITS == c) begin
          u_dut.u_rebuild.u_accum_ram.g_tiles.g_row[r].g_col[c].g_macro.u_macro
              .mem_q[flip_row%TILE_WORDS][flip_bit%TILE_BITS] ^= 1'b1;
          flip_count++;
        end
      end
    end
  end

  task automatic flip_accum(input int row, input int bit_index);
    flip_row   = row;
    flip_bit   = bit_index;
    flip_count = 0;
    ->flip_event;
    #0;
    if (flip_count != 1) fail($sformatf("flip reached %0d tiles", flip_count));
  endtask

  // ===========================================================================
  // Stripes
  // ===========================================================================

  typedef struct {
    int lost;
    int data[$];
    int parity;
  } stripe_t;

  // N data parts, the first of them lost, and their parity part
  function automatic stripe_t make_stripe(input int data_parts);
    stripe_t stripe;
    int all[$];
    for (int n = 0; n < data_parts; n++) all.push_back(make_data_image());
    stripe.lost = all[0];
    for (int n = 1; n < data_parts; n++) stripe.data.push_back(all[n]);
    stripe.parity = make_xor_image(all);
    return stripe;
  endfunction

  logic [EPOCH_W-1:0] epoch = '0;
  int dest_index = 0;
  int scenarios = 0;

  function automatic lsh_jid_t next_jid();
    epoch = epoch + 1'b1;
    return '{epoch: epoch, slot: OWNER};
  endfunction

  function automatic lsh_jid_t owner_jid();
    return '{epoch: epoch, slot: OWNER};
  endfunction

  function automatic logic [ADDR_W-1:0] next_dest();
    dest_index++;
    return DATA_BASE + ADDR_W'(dest_index * DEST_SPAN) + ADDR_W'(4096 - 3 * BEAT_BYTES);
  endfunction

  function automatic logic [ADDR_W-1:0] member_dest();
    dest_index++;
    return MEMBER_BASE + ADDR_W'(dest_index * DEST_SPAN);
  endfunction

  // One member stage: the command, the unload and its verdict, which comes
  // from the reference check of the part
  task automatic member(input int source, input int image, input bit adjust,
                        input int discard_at = -1);
    lsh_jid_t jid;
    jid = next_jid();
    command(RB_MEMBER, jid, adjust);
    unload(source, jid, member_dest(), image, discard_at);
    expect_verdict(jid, image_matches(image, adjust) ? VERDICT_OK : VERDICT_CRC, 1'b0);
  endtask

  // Members XORed by the accumulator, the first after an owner written
  function automatic int accumulated(input int parts[$]);
    return make_xor_image(parts);
  endfunction

  // The final pass; its verdict follows the reference CRC of the rebuilt
  // part, and a match writes it whole at dest
  task automatic final_pass(input int expected_image, input logic [ADDR_W-1:0] dest);
    lsh_jid_t jid;
    jid = owner_jid();
    command(RB_FINAL, jid, 1'b0, dest);
    if (image_matches(expected_image, 1'b0)) begin
      expect_verdict(jid, VERDICT_OK, 1'b1);
      if (columns_written(dest, expected_image) != DATA_BEATS)
        fail("rebuilt part not written whole");
    end else begin
      expect_verdict(jid, VERDICT_CRC, 1'b0);
      if (!area_untouched(dest)) fail("a rebuild with a CRC mismatch wrote its destination");
    end
  endtask

  task automatic begin_scenario(input string name);
    scenario = name;
    scenarios++;
    $display("%s: start at cycle %0d", name, cycle);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Two data parts: the parity member needs the adjust. It is first sent
  // without it, which mismatches, then with it. Plain jobs of other slots
  // run on every source meanwhile.
  task automatic xor_of_two();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    int rebuilt;
    begin_scenario("two members");
    stripe = make_stripe(2);
    dest   = next_dest();
    if (image_matches(stripe.parity, 1'b0) || !image_matches(stripe.parity, 1'b1)) begin
      fail("parity part of an even stripe must match only with the adjust");
    end
    command(RB_OWN, next_jid());
    for (int n = 0; n < 4; n++)
      plain_job(n % NUM_SOURCES, '{epoch: 3'(n), slot: SLOT_W'(10 + n)}, next_dest(),
                make_data_image());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b0);
    for (int n = 0; n < 3; n++)
      plain_job(n, '{epoch: 3'(n), slot: SLOT_W'(16 + n)}, next_dest(), make_data_image());
    member(1, stripe.parity, 1'b1);
    rebuilt = accumulated('{stripe.data[0], stripe.parity});
    for (int c = 0; c < DATA_BEATS; c++) begin
      if (image_beat[rebuilt][c] !== image_beat[stripe.lost][c]) fail("reference XOR broken");
    end
    plain_job(SOURCE_FIRST, '{epoch: 3'd1, slot: SLOT_W'(20)}, next_dest(), make_data_image());
    final_pass(rebuilt, dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Three data parts, no adjust. A corrupted member first, a member sent
  // again after a discard, and the parity member with the adjust wrongly set.
  task automatic xor_of_three();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    begin_scenario("three members");
    stripe = make_stripe(3);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, make_flipped_image(stripe.data[0]), 1'b0);
    member(0, stripe.data[0], 1'b0, 40);
    member(1, stripe.data[1], 1'b0);
    member(0, stripe.parity, 1'b1);
    member(1, stripe.parity, 1'b0);
    final_pass(accumulated('{stripe.data[0], stripe.data[1], stripe.parity}), dest);
    if (columns_written(dest, stripe.lost) != DATA_BEATS) fail("lost part not rebuilt");
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Two matching parts without their parity: the even XOR has a CRC mismatch
  task automatic final_mismatch();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    begin_scenario("final mismatch");
    stripe = make_stripe(3);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(1, stripe.data[0], 1'b0);
    member(0, stripe.data[1], 1'b0);
    final_pass(accumulated('{stripe.data[0], stripe.data[1]}), dest);
    end_job(owner_jid(), ST_REBUILD_CRC);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // A DMA error on the rebuilt write
  task automatic rebuilt_dma_error();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    begin_scenario("rebuilt write error");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(0, stripe.parity, 1'b1);
    error_lo = dest + 40'h800;
    error_hi = dest + 40'h1000;
    jid = owner_jid();
    command(RB_FINAL, jid, 1'b0, dest);
    expect_verdict(jid, VERDICT_DMA, 1'b1);
    expect_event(EV_DMA_ERROR, OWNER);
    error_lo = '1;
    error_hi = '0;
    end_job(jid, ST_DMA_ERROR);
    command(RB_RELEASE, jid);
    settle();
  endtask

  // Parity error in a member's XOR pass, then a restart whose first member
  // writes over the bad row
  task automatic parity_in_xor();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    begin_scenario("parity in the XOR pass");
    stripe = make_stripe(3);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    flip_accum($urandom % DATA_BEATS, $urandom % ACCUM_W);
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b0);
    unload(1, jid, member_dest(), stripe.data[1]);
    expect_verdict(jid, VERDICT_PARITY, 1'b0);
    expect_event(EV_BUF_PARITY, OWNER);
    command(RB_OWN, next_jid());
    member(1, stripe.data[0], 1'b0);
    member(0, stripe.data[1], 1'b0);
    member(1, stripe.parity, 1'b0);
    final_pass(stripe.lost, dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Parity error in the final check pass: nothing is written
  task automatic parity_in_check();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    begin_scenario("parity in the check pass");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b1);
    flip_accum(DATA_BEATS - 1, DATA_W + ($urandom % ACCUM_PARITY_W));
    jid = owner_jid();
    command(RB_FINAL, jid, 1'b0, dest);
    expect_verdict(jid, VERDICT_PARITY, 1'b0);
    expect_event(EV_BUF_PARITY, OWNER);
    if (!area_untouched(dest)) fail("check pass with a parity error wrote its destination");
    end_job(jid, ST_BUF_PARITY);
    command(RB_RELEASE, jid);
    settle();
  endtask

  // Two flipped bits of one parity group pass the parity check, and the
  // final CRC catches them
  task automatic double_upset();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    int column;
    int lane;
    begin_scenario("double upset");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b1);
    column = $urandom % DATA_BEATS;
    lane   = $urandom % ACCUM_PARITY_W;
    flip_accum(column, lane);
    flip_accum(column, lane + ACCUM_PARITY_W);
    jid = owner_jid();
    command(RB_FINAL, jid, 1'b0, dest);
    expect_verdict(jid, VERDICT_CRC, 1'b0);
    if (!area_untouched(dest)) fail("undetected upset wrote its destination");
    end_job(jid, ST_REBUILD_CRC);
    command(RB_RELEASE, jid);
    settle();
  endtask

  // Parity error in the write pass: the columns before it are written, the
  // rest go out with no strobe
  task automatic parity_in_write();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    int row;
    int written;
    int zero_before;
    begin_scenario("parity in the write pass");
    stripe = make_stripe(3);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.data[1], 1'b0);
    member(0, stripe.parity, 1'b0);
    w_ready_pct = 20;
    zero_before = zero_beats;
    jid = owner_jid();
    fork
      command(RB_FINAL, jid, 1'b0, dest);
      begin
        wait_aw_at(dest);
        row = 90 + $urandom % 40;
        flip_accum(row, $urandom % DATA_W);
      end
    join
    expect_verdict(jid, VERDICT_PARITY, 1'b1);
    expect_event(EV_BUF_PARITY, OWNER);
    w_ready_pct = 80;
    written = columns_written(dest, stripe.lost);
    if (written != row) fail($sformatf("%0d columns written before the bad row %0d", written, row));
    if (zero_beats == zero_before) fail("no beat went out without strobes");
    for (int c = 0; c < written; c++) begin
      if (!memory.exists(dest + ADDR_W'(c * BEAT_BYTES))) fail("columns written out of order");
    end
    $display(
        "parity in the write pass: %0d columns written before row %0d, %0d beats without strobes",
        written, row, zero_beats - zero_before);
    end_job(jid, ST_BUF_PARITY);
    command(RB_RELEASE, jid);
    settle();
  endtask

  // An owner upset before the first rebuild after reset, while plain jobs
  // unload. No member is in hand, so the fault must free no slot. The event
  // slot is not checked, because no owner holds the register.
  int slots_freed = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.rebuild_output_abandon_valid) slots_freed++;
  end

  task automatic upset_before_rebuild();
    int waited;
    begin_scenario("owner upset before any rebuild");
    for (int e = 0; e < NUM_SOURCES; e++) begin
      plain_job(e, '{epoch: EPOCH_W'(e), slot: OWNER + SLOT_W'(e + 1)}, next_dest(),
                make_data_image());
    end
    repeat (20) @(negedge clk);
    u_dut.u_rebuild.owner_b_q.owner_valid = !u_dut.u_rebuild.owner_b_q.owner_valid;
    expect_fault(1'b0);

    waited = 0;
    while (events.size() == 0) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("no FSM_ILLEGAL event");
    end
    if (events[0].unit != UNIT_OUTPUT || events[0].code != EV_FSM_ILLEGAL) begin
      fail($sformatf("event %s of unit %0d", events[0].code.name(), events[0].unit));
    end
    void'(events.pop_front());

    repeat (QUIET_CYCLES) @(negedge clk);
    if (slots_freed != 0) fail("a slot was freed with no member in hand");
    settle();
  endtask

  // Owner register upsets. Idle with a member awaited: the member still
  // stays out of DRAM and is answered CRC with no owner. In an XOR pass: no
  // verdict, and the slot is free for its record. Then a restart.
  task automatic owner_upsets();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    begin_scenario("owner upsets");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b0);
    repeat (5) @(negedge clk);
    u_dut.u_rebuild.owner_b_q.owner_slot[0] = !u_dut.u_rebuild.owner_b_q.owner_slot[0];
    expect_fault(1'b0);
    expect_event(EV_FSM_ILLEGAL, OWNER);
    unload(0, jid, member_dest(), stripe.data[0]);
    expect_verdict(jid, VERDICT_CRC, 1'b0);

    command(RB_OWN, next_jid());
    member(1, stripe.data[0], 1'b0);
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b1);
    unload(0, jid, member_dest(), stripe.parity);
    wait_member_taken();
    repeat (30) @(negedge clk);
    u_dut.u_rebuild.owner_c_q.member_jid.epoch[1] = !u_dut.u_rebuild.owner_c_q.member_jid.epoch[1];
    expect_fault(1'b0);
    expect_event(EV_FSM_ILLEGAL, OWNER);
    repeat (QUIET_CYCLES) @(negedge clk);
    if (verdicts.size() != 0) fail("verdict for a member dropped by a fault");
    if (u_dut.record_slot_busy[OWNER]) fail("slot of a dropped member still busy");

    command(RB_OWN, next_jid());
    member(1, stripe.parity, 1'b1);
    member(0, stripe.data[0], 1'b0);
    final_pass(stripe.lost, dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Upsets of the pass state in the XOR and check passes, raised on its
  // state checker
  task automatic pass_upsets();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    begin_scenario("pass upsets");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b0);
    unload(1, jid, member_dest(), stripe.data[0]);
    wait_member_taken();
    repeat (60) @(negedge clk);
    force u_dut.u_rebuild.u_fsm_check.illegal = 1'b1;
    @(negedge clk);
    release u_dut.u_rebuild.u_fsm_check.illegal;
    expect_fault(1'b0);
    expect_event(EV_FSM_ILLEGAL, OWNER);
    repeat (QUIET_CYCLES) @(negedge clk);
    if (verdicts.size() != 0) fail("verdict for a pass dropped by a fault");

    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b1);
    jid = owner_jid();
    command(RB_FINAL, jid, 1'b0, dest);
    repeat (20) @(negedge clk);
    force u_dut.u_rebuild.u_fsm_check.illegal = 1'b1;
    @(negedge clk);
    release u_dut.u_rebuild.u_fsm_check.illegal;
    expect_fault(1'b0);
    expect_event(EV_FSM_ILLEGAL, OWNER);
    repeat (QUIET_CYCLES) @(negedge clk);
    if (verdicts.size() != 0) fail("verdict for a check pass dropped by a fault");
    if (!area_untouched(dest)) fail("dropped check pass wrote its destination");

    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b1);
    final_pass(stripe.lost, dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // An owner upset in the write pass: begun is reported, the rest of the
  // write has no strobes and the record waits for every response
  task automatic write_upset();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t jid;
    int zero_before;
    int written;
    begin_scenario("upset in the write pass");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    member(0, stripe.data[0], 1'b0);
    member(1, stripe.parity, 1'b1);
    w_ready_pct = 25;
    b_delay_max = 60;
    zero_before = zero_beats;
    jid = owner_jid();
    fork
      command(RB_FINAL, jid, 1'b0, dest);
      begin
        wait_aw_at(dest);
        repeat (10) @(negedge clk);
        u_dut.u_rebuild.owner_a_q.begun = !u_dut.u_rebuild.owner_a_q.begun;
      end
    join
    expect_fault(1'b1);
    expect_event(EV_FSM_ILLEGAL, OWNER);
    end_job(jid, ST_CTRL_FAULT);
    w_ready_pct = 80;
    b_delay_max = 20;
    if (zero_beats == zero_before) fail("no beat went out without strobes");
    written = columns_written(dest, stripe.lost);
    $display("upset in the write pass: %0d columns written, %0d beats without strobes", written,
             zero_beats - zero_before);
    if (written == DATA_BEATS) fail("the whole write went out after the fault");
    command(RB_RELEASE, jid);
    settle();
  endtask

  // After a release, an unload with the last member's jid is a plain job
  // again. During ownership, an unload of the owner's slot whose epoch is not
  // the member's is a plain job too.
  task automatic release_unchanged();
    stripe_t  stripe;
    lsh_jid_t jid;
    lsh_jid_t stray;
    begin_scenario("release");
    stripe = make_stripe(2);
    command(RB_OWN, next_jid());
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b0);
    stray = '{epoch: jid.epoch + 3'd4, slot: OWNER};
    plain_job(1, stray, next_dest(), make_data_image());
    settle();
    unload(0, jid, member_dest(), stripe.data[0]);
    expect_verdict(jid, VERDICT_OK, 1'b0);
    command(RB_RELEASE, jid);
    plain_job(0, jid, next_dest(), stripe.data[1]);
    plain_job(1, '{epoch: jid.epoch, slot: OWNER + 1'b1}, next_dest(), stripe.parity);
    settle();
  endtask

  // ===========================================================================
  // Late members
  // ===========================================================================

  // A member left behind by a restart or a fault unloads late, with the
  // job's dest in its header. It must be answered CRC, leave dest
  // untouched and stay out of the accumulator, so the new pass rebuilds
  // the lost part from its own members only.
  task automatic expect_dropped(input lsh_jid_t jid, input logic [ADDR_W-1:0] dest);
    expect_verdict(jid, VERDICT_CRC, 1'b0);
    if (!area_untouched(dest)) fail("late member wrote the job's destination");
  endtask

  task automatic owner_upset();
    u_dut.u_rebuild.owner_b_q.owner_slot[1] = !u_dut.u_rebuild.owner_b_q.owner_slot[1];
    expect_fault(1'b0);
    expect_event(EV_FSM_ILLEGAL, OWNER);
  endtask

  // Late member after RB_OWN, before the new pass's first member, when it
  // would be written as the first member
  task automatic late_before_member();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t stale;
    begin_scenario("late member before the first member");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    command(RB_OWN, next_jid());
    unload(0, stale, dest, stripe.data[0]);
    expect_dropped(stale, dest);
    member(1, stripe.data[0], 1'b0);
    member(0, stripe.parity, 1'b1);
    final_pass(accumulated('{stripe.data[0], stripe.parity}), dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Late member after the new pass's first RB_MEMBER, first before that
  // member unloads, then after a second restart once it was summed
  task automatic late_after_member();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t stale;
    lsh_jid_t jid;
    begin_scenario("late member after the first member");
    stripe = make_stripe(3);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    command(RB_OWN, next_jid());
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b0);
    unload(1, stale, dest, stripe.data[1]);
    expect_dropped(stale, dest);
    unload(0, jid, member_dest(), stripe.data[0]);
    expect_verdict(jid, image_matches(stripe.data[0], 1'b0) ? VERDICT_OK : VERDICT_CRC, 1'b0);

    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    command(RB_OWN, next_jid());
    member(0, stripe.data[1], 1'b0);
    unload(1, stale, dest, stripe.data[0]);
    expect_dropped(stale, dest);
    member(1, stripe.data[0], 1'b0);
    member(0, stripe.parity, 1'b0);
    final_pass(accumulated('{stripe.data[1], stripe.data[0], stripe.parity}), dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // A member staged before the restart and taken after it. A plain job on
  // the same engine holds its buffer in the writer meanwhile.
  task automatic staged_before_restart();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t stale;
    int waited;
    begin_scenario("member staged before a restart");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    w_ready_pct = 0;
    plain_job(0, '{epoch: 3'd2, slot: SLOT_W'(12)}, next_dest(), make_data_image());
    unload(0, stale, dest, stripe.data[0]);
    waited = 0;
    while (!sources_idle()) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) fail("member never staged");
    end
    repeat (40) @(negedge clk);
    if (verdicts.size() != 0) fail("member taken while its source drains");
    command(RB_OWN, next_jid());
    w_ready_pct = 80;
    expect_dropped(stale, dest);
    member(1, stripe.parity, 1'b1);
    member(0, stripe.data[0], 1'b0);
    final_pass(accumulated('{stripe.parity, stripe.data[0]}), dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // Late member after an owner fault, then a restart whose first member is
  // already awaited when it arrives
  task automatic late_after_fault();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t stale;
    lsh_jid_t jid;
    begin_scenario("late member after a fault");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    repeat (5) @(negedge clk);
    owner_upset();
    command(RB_OWN, next_jid());
    jid = next_jid();
    command(RB_MEMBER, jid, 1'b1);
    unload(0, stale, dest, stripe.data[0]);
    expect_dropped(stale, dest);
    unload(1, jid, member_dest(), stripe.parity);
    expect_verdict(jid, image_matches(stripe.parity, 1'b1) ? VERDICT_OK : VERDICT_CRC, 1'b0);
    member(0, stripe.data[0], 1'b0);
    final_pass(accumulated('{stripe.parity, stripe.data[0]}), dest);
    end_job(owner_jid(), ST_REBUILT);
    command(RB_RELEASE, owner_jid());
    settle();
  endtask

  // A fault ends the job, and its late member arrives while another slot
  // owns the accumulator. A void whose member never unloads is cleared by
  // the next unload of its slot, so the same jid is a plain job later.
  task automatic late_after_end();
    stripe_t stripe;
    logic [ADDR_W-1:0] dest;
    lsh_jid_t stale;
    lsh_jid_t other;
    begin_scenario("late member after the job ended");
    stripe = make_stripe(2);
    dest   = next_dest();
    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    repeat (5) @(negedge clk);
    owner_upset();
    end_job(stale, ST_CTRL_FAULT);
    command(RB_RELEASE, stale);
    other = '{epoch: 3'd6, slot: SLOT_W'(9)};
    command(RB_OWN, other);
    command(RB_MEMBER, other, 1'b0);
    unload(1, stale, dest, stripe.data[0]);
    expect_dropped(stale, dest);
    unload(0, other, member_dest(), stripe.data[0]);
    expect_verdict(other, image_matches(stripe.data[0], 1'b0) ? VERDICT_OK : VERDICT_CRC, 1'b0);
    end_job(other, ST_REBUILD_MEMBER);
    command(RB_RELEASE, other);
    settle();

    command(RB_OWN, next_jid());
    stale = next_jid();
    command(RB_MEMBER, stale, 1'b0);
    repeat (5) @(negedge clk);
    owner_upset();
    end_job(stale, ST_CTRL_FAULT);
    command(RB_RELEASE, stale);
    plain_job(1, next_jid(), next_dest(), make_data_image());
    settle();
    plain_job(0, stale, next_dest(), stripe.data[1]);
    settle();
  endtask

  // ===========================================================================
  // Test program
  // ===========================================================================

  initial begin
    logic [7:0] zeros[];
    rst_n = 1'b0;
    seed_stream(STREAM_MAIN);
    for (int e = 0; e < NUM_SOURCES; e++) begin
      src_valid[e]   = 1'b0;
      src_discard[e] = 1'b0;
      src_data[e]    = '0;
      src_last[e]    = 1'b0;
      src_hdr[e]     = '0;
      src_active[e]  = 1'b0;
    end
    retry_output_end_valid = 1'b0;
    retry_output_end = '0;
    retry_output_rb_valid = 1'b0;
    retry_output_rb = '0;

    zeros = new[PART_BYTES];
    foreach (zeros[i]) zeros[i] = 8'h00;
    zero_part_crc = ref_crc(zeros, PART_BYTES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    upset_before_rebuild();
    xor_of_two();
    xor_of_three();
    final_mismatch();
    rebuilt_dma_error();
    parity_in_xor();
    parity_in_check();
    double_upset();
    parity_in_write();
    owner_upsets();
    pass_upsets();
    write_upset();
    release_unchanged();
    late_before_member();
    late_after_member();
    staged_before_restart();
    late_after_fault();
    late_after_end();

    $display("%0d scenarios, %0d plain jobs, %0d cycles", scenarios, plain_done, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

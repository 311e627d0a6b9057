// =============================================================================
// lsh_dram_bfm.sv : DRAM model behind the AXI4 write master
// =============================================================================

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
// Random streams are passed by reference, which lint counts as unused
/* verilator lint_off UNUSEDSIGNAL */

module lsh_dram_bfm
  import lsh_tb_pkg::*;
#(
    parameter int unsigned SEED = 32'h9abc_def1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  // ===========================================================================
  // Memory
  // ===========================================================================

  logic [255:0] memory[longint unsigned];

  function automatic logic [255:0] peek(longint unsigned address);
    longint unsigned line;
    line = address >> 5;
    if (memory.exists(line)) return memory[line];
    return '0;
  endfunction

  function automatic void clear(longint unsigned address, int bytes);
    for (longint unsigned a = address; a < address + longint'(bytes); a += 32) begin
      if (memory.exists(a >> 5)) memory.delete(a >> 5);
    end
  endfunction

  function automatic logic [7:0] peek_byte(longint unsigned address);
    logic [255:0] line;
    line = peek(address);
    return line[8*int'(address%32)+:8];
  endfunction

  // ===========================================================================
  // Bursts
  // ===========================================================================

  localparam int KIND_DATA = 0;
  localparam int KIND_RECORD = 1;

  typedef struct {
    longint unsigned address;
    int beats;
    int kind;
    int job;
    bit error;
    bit decode_error;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } beat_t;

  typedef struct {
    int     job;
    int     kind;
    bit     error;
    bit     decode_error;
    longint ready_cycle;
  } response_t;

  burst_t bursts[$];
  beat_t beats[$];
  response_t responses[$];
  int beat_index;
  int unsigned random_state;
  int burst_count;
  int record_count;
  bit reset_offer_held;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = (SEED ^ (seed * 32'd2654435761)) | 32'h1;
    beat_index   = 0;
    burst_count  = 0;
    record_count = 0;
  end

  initial reset_offer_held = 1'b0;

  function automatic bit in_ring(longint unsigned address);
    longint unsigned size;
    size = 64'd32 << ring_size_log2;
    return ring_size_log2 > 0 && address >= ring_base && address < ring_base + size;
  endfunction

  function automatic void check_address(logic [39:0] address, logic [7:0] length);
    burst_t burst;
    longint unsigned start;
    longint unsigned stop;
    int job;

    start = longint'(address);
    stop  = start + 32 * (longint'(length) + 1);
    if (awid != 4'd0 || awsize != 3'd5 || awburst != 2'b01 || awcache != 4'b0011 ||
        awprot != 3'b000) begin
      $error("AW attributes id %0d size %0d burst %0d cache %b prot %b", awid, awsize, awburst,
             awcache, awprot);
      errors++;
    end
    if (address[4:0] != 5'd0) begin
      $error("AW address %h not 32-byte aligned", address);
      errors++;
    end
    if (length > 8'd15) begin
      $error("AW burst of %0d beats", length + 1);
      errors++;
    end
    if ((start >> 12) != ((stop - 1) >> 12)) begin
      $error("AW burst at %h of %0d beats crosses 4 KiB", address, length + 1);
      errors++;
    end

    burst.address = start;
    burst.beats = int'(length) + 1;
    burst.error = 1'b0;
    burst.decode_error = 1'b0;
    burst.job = -1;
    if (in_ring(start)) begin
      burst.kind = KIND_RECORD;
      if (length != 0) begin
        $error("record burst at %h of %0d beats", address, length + 1);
        errors++;
      end
    end else begin
      burst.kind = KIND_DATA;
      job = (start >= DATA_BASE) ? int'((start - DATA_BASE) / JOB_STRIDE) : -1;
      if (job < 0 || job >= num_jobs || start < desc_dest(
              job
          ) || stop > desc_dest(
              job
          ) + 64'(RESULT_BYTES)) begin
        $error("data burst at %h of %0d beats outside every job result", address, length + 1);
        errors++;
      end else begin
        burst.job = job;
        if (!job_flags[job][FLAG_DATA]) begin
          $error("data burst at %h for job %0d, whose model status writes no data", address, job);
          errors++;
        end
        if (job_flags[job][FLAG_DMA_ERROR] && start == desc_dest(job)) burst.error = 1'b1;
        burst.decode_error = job_flags[job][FLAG_DECERR];
        data_bursts_open[job]++;
      end
    end
    bursts.push_back(burst);
    burst_count++;
  endfunction

  // the beat at the head of the W queue lands in the burst at the head of the AW queue
  function automatic void land_beats();
    while (bursts.size() > 0 && beats.size() > 0) begin
      burst_t burst;
      beat_t beat;
      longint unsigned line;
      logic [255:0] value;
      response_t response;

      burst = bursts[0];
      beat  = beats.pop_front();
      line  = (burst.address >> 5) + longint'(beat_index);
      value = memory.exists(line) ? memory[line] : '0;
      for (int b = 0; b < 32; b++) if (beat.strobe[b]) value[8*b+:8] = beat.data[8*b+:8];
      memory[line] = value;
      if (beat.last != (beat_index == burst.beats - 1)) begin
        $error("WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last, beat_index,
               burst.beats, burst.address);
        errors++;
      end

      if (burst.kind == KIND_DATA && burst.job >= 0 && beat.strobe != 0)
        data_written[burst.job] = 1'b1;
      if (burst.kind == KIND_RECORD) land_record(beat.data[15:0], burst);

      beat_index++;
      if (beat_index == burst.beats) begin
        burst = bursts.pop_front();
        if (burst.kind == KIND_RECORD) begin
          burst.error = burst.job >= 0 && job_flags[burst.job][FLAG_RECORD_ERROR];
          burst.decode_error = burst.job >= 0 && job_flags[burst.job][FLAG_DECERR];
        end
        response.job = burst.job;
        response.kind = burst.kind;
        response.error = burst.error;
        response.decode_error = burst.decode_error;
        response.ready_cycle = cycle +
            longint'(random_range(random_state, 1, backpressure == 0 ? 1 : 4 * backpressure + 2));
        responses.push_back(response);
        beat_index = 0;
      end
    end
  endfunction

  function automatic void land_record(logic [15:0] tag, ref burst_t burst);
    int job;
    job = int'(tag);
    record_count++;
    last_record_cycle = cycle;
    if (job >= num_jobs) begin
      $error("record with tag %0d, no such job", job);
      errors++;
      return;
    end
    burst.job = job;
    bursts[0].job = job;
    record_landed[job] = 1'b1;
    if (data_bursts_open[job] != 0) begin
      $error("record of job %0d written with %0d data bursts awaiting their response", job,
             data_bursts_open[job]);
      errors++;
    end
  endfunction

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b1;
      wready <= 1'b1;
      bvalid <= b_reset_offer;
      bresp <= b_reset_offer ? 2'b10 : 2'b00;
      bid <= '0;
      reset_offer_held = b_reset_offer;
      bursts.delete();
      beats.delete();
      responses.delete();
      beat_index = 0;
    end else begin
      if (awvalid && awready) check_address(awaddr, awlen);
      if (wvalid && wready) begin
        beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        beats.push_back(beat);
      end
      land_beats();

      if (reset_offer_held) begin
        // the response offered in reset stays, untaken, until b_reset_offer is cleared
        if (!b_reset_offer) begin
          reset_offer_held = 1'b0;
          bvalid <= 1'b0;
          bresp  <= 2'b00;
        end
      end else if (bvalid && bready) begin
        response_t done;
        done = responses.pop_front();
        if (done.kind == KIND_DATA && done.job >= 0) data_bursts_open[done.job]--;
        bvalid <= 1'b0;
      end else if (!bvalid && responses.size() > 0 && responses[0].ready_cycle <= cycle) begin
        bvalid <= 1'b1;
        // an error answers DECERR for a job flagged so, SLVERR otherwise
        bresp  <= !responses[0].error ? 2'b00 : responses[0].decode_error ? 2'b11 : 2'b10;
      end

      awready <= bursts.size() < 16 && !stall(random_state);
      wready  <= beats.size() < 64 && !stall(random_state);
    end
  end

endmodule

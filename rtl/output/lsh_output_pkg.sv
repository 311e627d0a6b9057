// =============================================================================
// lsh_output_pkg.sv : sizes and records of the output unit
// =============================================================================

package lsh_output_pkg;

  import lsh_pkg::*;

  // ===========================================================================
  // Unload sources
  // ===========================================================================

  // The min-sum engines come first and the first-pass engine last. The
  // rebuild accumulator is one more source of the writer, after the stages.
  localparam int NUM_SOURCES = NUM_ENGINES + 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES + 1);
  localparam int SOURCE_FIRST = NUM_ENGINES;
  localparam int SOURCE_ACCUM = NUM_SOURCES;

  // ===========================================================================
  // Staging and bursts
  // ===========================================================================

  localparam int STAGE_BUFS = 2;
  localparam int STAGE_BUF_W = $clog2(STAGE_BUFS);
  localparam int STAGE_DEPTH = STAGE_BUFS * DATA_BEATS;
  localparam int STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int BEAT_W = $clog2(DATA_BEATS + 1);
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_SHIFT = 12;
  localparam int PAGE_BEATS = (1 << PAGE_SHIFT) / BEAT_BYTES;
  localparam int PAGE_BEAT_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int AXI_LEN_W = 8;
  localparam int MAX_OUTSTANDING = 16;
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int WBUF_DEPTH = 4;

  // ===========================================================================
  // CRC-32C
  // ===========================================================================

  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] CRC_XOROUT = 32'hFFFF_FFFF;

  // CRC-32C of 4,220 zero bytes, the check offset of a parity member of an
  // even number of data members
  localparam logic [CRC_W-1:0] CRC_ZERO_PART = 32'hA681_64CE;

  // ===========================================================================
  // Rebuild accumulator
  // ===========================================================================

  // Bit i of a row falls in parity group i mod ACCUM_PARITY_W
  localparam int ACCUM_PARITY_W = 32;
  localparam int ACCUM_SPAN = DATA_W / ACCUM_PARITY_W;
  localparam int ACCUM_W = DATA_W + ACCUM_PARITY_W;
  localparam int ACCUM_ADDR_W = $clog2(DATA_BEATS);
  localparam int COLUMN_W = $clog2(DATA_BEATS + 1);

  function automatic logic [ACCUM_PARITY_W-1:0] accum_parity(input logic [DATA_W-1:0] data);
    logic [ACCUM_PARITY_W-1:0] parity;
    parity = '0;
    for (int span = 0; span < ACCUM_SPAN; span++) begin
      parity = parity ^ data[span*ACCUM_PARITY_W+:ACCUM_PARITY_W];
    end
    return parity;
  endfunction

  // ===========================================================================
  // AXI constants
  // ===========================================================================

  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  // ===========================================================================
  // Internal records
  // ===========================================================================

  // Staged job
  typedef struct packed {
    lsh_jid_t               jid;
    logic [ADDR_W-1:0]      dest_addr;
    logic [SOURCE_W-1:0]    source;
    logic [STAGE_BUF_W-1:0] buffer;
  } lsh_out_job_t;

  // Burst data bookkeeping
  typedef struct packed {
    logic                    record;
    logic                    job_last;
    logic                    slot_valid;
    lsh_jid_t                jid;
    logic [SOURCE_W-1:0]     source;
    logic [STAGE_BUF_W-1:0]  buffer;
    logic [STAGE_ADDR_W-1:0] stage_addr;
    logic [AXI_LEN_W-1:0]    len;
  } lsh_out_burst_t;

  // Burst response bookkeeping
  typedef struct packed {
    logic     rebuild;
    logic     record;
    logic     job_last;
    logic     slot_valid;
    lsh_jid_t jid;
  } lsh_out_track_t;

  // Owner register of the accumulator, with the member jid it waits for.
  // member_valid is cleared at the member's last beat, and member_live at a
  // restart, a fault or a release. The void member is one that a restart or
  // a fault left behind, and its late unload is dropped.
  typedef struct packed {
    logic              owner_valid;
    logic [SLOT_W-1:0] owner_slot;
    logic              empty;
    logic              begun;
    logic              member_valid;
    logic              member_live;
    lsh_jid_t          member_jid;
    logic              member_adjust;
    logic              void_valid;
    lsh_jid_t          void_jid;
  } lsh_out_owner_t;

  // Completion record fields, without the reserved bits
  typedef struct packed {
    logic                    rb_restarted;
    logic [RB_DECODES_W-1:0] rb_decodes;
    logic [RB_MEMBERS_W-1:0] rb_members;
    logic                    fp_decoded;
    logic                    fp_ran;
    logic [STAGE_CNT_W-1:0]  stalls;
    logic [STAGE_CNT_W-1:0]  decodes;
    logic [STAGE_W-1:0]      stage;
    logic [ITER_W-1:0]       iterations;
    logic                    phase;
    lsh_status_e             status;
    logic [QUEUE_W-1:0]      queue_id;
    logic [TAG_W-1:0]        tag;
  } lsh_out_compl_t;

  // Completion record
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    lsh_out_compl_t    data;
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
  } lsh_out_record_t;

  // Record awaiting response
  typedef struct packed {
    logic                    job_end;
    logic [SLOT_W-1:0]       slot;
    logic [TAG_W-1:0]        tag;
    logic [QUEUE_W-1:0]      queue_id;
    lsh_status_e             status;
    logic [ITER_W-1:0]       iterations;
    logic [STAGE_W-1:0]      stage;
    logic [STAGE_CNT_W-1:0]  decodes;
    logic [STAGE_CNT_W-1:0]  stalls;
    logic                    fp_ran;
    logic                    fp_decoded;
    logic [RB_MEMBERS_W-1:0] rb_members;
    logic [RB_DECODES_W-1:0] rb_decodes;
    logic                    rb_restarted;
  } lsh_out_pending_t;

  // Record beat with its reserved bits zero
  function automatic lsh_compl_t compl_beat(input lsh_out_compl_t fields);
    lsh_compl_t beat;
    beat              = '0;
    beat.rb_restarted = fields.rb_restarted;
    beat.rb_decodes   = fields.rb_decodes;
    beat.rb_members   = fields.rb_members;
    beat.fp_decoded   = fields.fp_decoded;
    beat.fp_ran       = fields.fp_ran;
    beat.stalls       = fields.stalls;
    beat.decodes      = fields.decodes;
    beat.stage        = fields.stage;
    beat.iterations   = fields.iterations;
    beat.phase        = fields.phase;
    beat.status       = fields.status;
    beat.queue        = fields.queue_id;
    beat.tag          = fields.tag;
    return beat;
  endfunction

endpackage

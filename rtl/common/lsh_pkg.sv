// =============================================================================
// lsh_pkg.sv : shared sizes, formats and messages
// =============================================================================

package lsh_pkg;

  // ===========================================================================
  // Block sizes
  // ===========================================================================

`ifdef LSH_SMALL_SIZES
  // Formal proof sizes
  localparam int NUM_QUEUES = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int NUM_SLOTS = 4;
`elsif LSH_16_QUEUES
  // reduced queues for the scheduler layout
  localparam int NUM_QUEUES = 16;
  localparam int QUEUE_DEPTH = 16;
  localparam int NUM_SLOTS = 32;
`elsif LSH_8_SLOTS
  // reduced slots for the retry layout
  localparam int NUM_QUEUES = 32;
  localparam int QUEUE_DEPTH = 16;
  localparam int NUM_SLOTS = 8;
`elsif LSH_REDUCED_TOP
  // reduced queues and slots for the whole-block layout
  localparam int NUM_QUEUES = 8;
  localparam int QUEUE_DEPTH = 16;
  localparam int NUM_SLOTS = 16;
`else
  localparam int NUM_QUEUES = 32;
  localparam int QUEUE_DEPTH = 16;
  localparam int NUM_SLOTS = 32;
`endif
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int QDEPTH_W = $clog2(QUEUE_DEPTH);
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int SLOT_CNT_W = SLOT_W + 1;
  localparam int EPOCH_W = 3;
  localparam int SENSE_EPOCH_W = 14;
  localparam int TID_W = SENSE_EPOCH_W + SLOT_W;
  localparam int NUM_ENGINES = 2;
  localparam int ENGINE_W = 1;
  localparam int NUM_CHANNELS = 16;

  // ===========================================================================
  // Code geometry
  // ===========================================================================

  localparam int Z = 256;
  localparam int LANE_W = $clog2(Z);
  localparam int BASE_ROWS = 16;
  localparam int LAYER_W = $clog2(BASE_ROWS);
  localparam int BASE_COLS = 148;
  localparam int COL_W = $clog2(BASE_COLS);
  localparam int INFO_COLS = 132;
  localparam int SET_COLS = BASE_COLS / 2;
  localparam int SET_COL_W = $clog2(SET_COLS);
  localparam int MAX_PAIRS = 320;
  localparam int PAIR_W = $clog2(MAX_PAIRS);
  localparam int MAX_LAYER_PAIRS = 20;
  localparam int LAYER_PAIR_W = $clog2(MAX_LAYER_PAIRS + 1);
  localparam int POS_W = 6;
  localparam int SHIFT_W = LANE_W;

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  localparam int BIN_W = 3;
  localparam int NUM_BINS = 1 << BIN_W;
  localparam int LLR_W = 5;
  localparam int APP_W = 8;
  localparam int MAG_W = 7;
  localparam int NORM_W = 5;
  localparam int OFFSET_W = 2;
  localparam int LAYER_UNSAT_W = LANE_W + 1;
  localparam int UNSAT_W = 13;
  localparam int HIST_W = 16;
  localparam int CYCLE_W = 16;
  localparam int SENSE_ROW_W = Z * BIN_W;

  // ===========================================================================
  // Tables
  // ===========================================================================

  localparam int NUM_LLR_TABLES = 16;
  localparam int LLR_TABLE_W = $clog2(NUM_LLR_TABLES);
  localparam int NUM_PROFILES = 8;
  localparam int PROFILE_W = $clog2(NUM_PROFILES);
  localparam int MAX_ITER = 32;
  localparam int ITER_W = $clog2(MAX_ITER + 1);
  localparam int NUM_BANDS = 4;
  localparam int STALL_WINDOW_W = 4;
  localparam int STALL_MARGIN_W = 8;
  localparam int BAND_W = $clog2(NUM_BANDS);
  localparam int NUM_PAGE_TYPES = 4;
  localparam int PTYPE_W = $clog2(NUM_PAGE_TYPES);
  localparam int LLRCLS_W = 2;
  localparam int MAX_STAGES = 16;
  localparam int STAGE_W = $clog2(MAX_STAGES);
  localparam int STAGE_CNT_W = STAGE_W + 1;
  localparam int MAX_STROBES = 6;
  localparam int STROBE_W = 3;
  localparam int NUM_READ_KINDS = 8;
  localparam logic [STROBE_W-1:0] NEIGHBOR_STROBE = 3'd7;
  localparam int NEIGHBOR_MAX_VICTIM_READS = 3;
  localparam int PAGE_W = 12;
  localparam int PAGE_DELTA_W = PAGE_W + 1;
  localparam int READ_OFFSET_W = 8;
  localparam int STROBE_STEP_W = 4;
  localparam int NUM_STRIPE_MAPS = 4;
  localparam int STRIPE_MAP_W = $clog2(NUM_STRIPE_MAPS);
  localparam int STRIPE_ENTRIES = 16;
  localparam int STRIPE_ENTRY_W = $clog2(STRIPE_ENTRIES);
  localparam int RB_MEMBERS_W = 5;
  localparam int RB_DECODES_W = 9;
  localparam int HCACHE_ENTRIES = 4096;
  localparam int HCACHE_INDEX_W = $clog2(HCACHE_ENTRIES);

  // ===========================================================================
  // First pass
  // ===========================================================================

  // A column sees the flips of the columns at least FP_VISIBLE columns ahead
  // of it in processing order, the depth of the update loop.
  localparam int FP_VISIBLE = 4;
  localparam int FP_COL_WEIGHT = 4;
  localparam int THETA_W = 3;
  localparam int FP_PROFILE_WORDS = 8;
  localparam int FP_DRAIN = 16;

  // Engine cycles of one capped first-pass decode, the syndrome pass included
  function automatic logic [CYCLE_W-1:0] fp_capped_decode(input logic [ITER_W-1:0] cap);
    return CYCLE_W'(BASE_COLS * (int'(cap) + 1) + FP_DRAIN);
  endfunction

  // ===========================================================================
  // Port widths
  // ===========================================================================

  localparam int TAG_W = 16;
  localparam int ADDR_W = 40;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int DESC_W = 128;
  localparam int RCMD_W = 64;
  localparam int RCMD_RESERVED_W = 11;
  localparam int SENSE_W = Z;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int COMPL_W = 256;
  localparam int SENSE_BEATS = BASE_COLS;
  localparam int DATA_BEATS = INFO_COLS;
  localparam int ROW_W = $clog2(BASE_COLS);
  localparam int MAX_BURST = 16;

  // ===========================================================================
  // Fixed field values
  // ===========================================================================

  localparam logic [3:0] DESC_OP_RECOVER = 4'h1;
  localparam logic [3:0] DESC_OP_FIRST_PASS = 4'h2;
  localparam logic [31:0] LSH_ID_VALUE = 32'h4C53_4831;

  // ===========================================================================
  // Status codes
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_OK             = 4'd0,
    ST_UNCORRECTABLE  = 4'd1,
    ST_CRC_MISMATCH   = 4'd2,
    ST_ABORTED        = 4'd3,
    ST_QUEUE_FULL     = 4'd4,
    ST_QUEUE_DISABLED = 4'd5,
    ST_BAD_DESCRIPTOR = 4'd6,
    ST_TIMEOUT        = 4'd7,
    ST_SENSE_ERROR    = 4'd8,
    ST_BUF_PARITY     = 4'd9,
    ST_CTRL_FAULT     = 4'd10,
    ST_DMA_ERROR      = 4'd11,
    ST_REBUILT        = 4'd12,
    ST_REBUILD_MEMBER = 4'd13,
    ST_REBUILD_CRC    = 4'd14,
    ST_BAD_STRIPE     = 4'd15
  } lsh_status_e;

  // ===========================================================================
  // Error log
  // ===========================================================================

  typedef enum logic [3:0] {
    UNIT_REGS      = 4'd0,
    UNIT_INTAKE    = 4'd1,
    UNIT_SCHED     = 4'd2,
    UNIT_RETRY     = 4'd3,
    UNIT_ASSEMBLER = 4'd4,
    UNIT_CWBUF     = 4'd5,
    UNIT_ENGINE0   = 4'd6,
    UNIT_ENGINE1   = 4'd7,
    UNIT_OUTPUT    = 4'd8,
    UNIT_FIRST     = 4'd9
  } lsh_unit_e;

  typedef enum logic [3:0] {
    EV_NONE            = 4'd0,
    EV_FSM_ILLEGAL     = 4'd1,
    EV_PTR_REPAIRED    = 4'd2,
    EV_PTR_FATAL       = 4'd3,
    EV_SENSE_STALE     = 4'd4,
    EV_SENSE_DUPLICATE = 4'd5,
    EV_SENSE_MALFORMED = 4'd6,
    EV_BUF_PARITY      = 4'd7,
    EV_DMA_ERROR       = 4'd8,
    EV_WATCHDOG        = 4'd9,
    EV_READ_LOST       = 4'd10,
    EV_RING_WRITE_ERR  = 4'd11,
    EV_FP_UNUSABLE     = 4'd12
  } lsh_event_e;

  typedef struct packed {
    lsh_unit_e unit;
    logic [SLOT_W-1:0] slot;
    lsh_event_e code;
  } lsh_event_t;

  // ===========================================================================
  // External formats
  // ===========================================================================

  // Descriptor beat
  typedef struct packed {
    logic [ADDR_W-1:0]    dest_addr;
    logic [13:0]          reserved_hi;
    logic [STRIPE_MAP_W-1:0] stripe_map;
    logic [3:0]           codeword;
    logic [PAGE_W-1:0]    page;
    logic [15:0]          block;
    logic [3:0]           die;
    logic [3:0]           channel;
    logic [TAG_W-1:0]     tag;
    logic                 rebuild;
    logic                 no_aggressor;
    logic [PTYPE_W-1:0]   page_type;
    logic [PROFILE_W-1:0] profile;
    logic [QUEUE_W-1:0]   queue;
    logic [3:0]           opcode;
  } lsh_desc_t;

  // Job identity between units, its epoch the low bits of the sense epoch
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SLOT_W-1:0]  slot;
  } lsh_jid_t;

  // Sense identity, the read command TID and sense TID
  typedef struct packed {
    logic [SENSE_EPOCH_W-1:0] epoch;
    logic [SLOT_W-1:0]        slot;
  } lsh_sense_id_t;

  // Read command beat, its tag sent as TID
  typedef struct packed {
    logic [RCMD_RESERVED_W-1:0] reserved;
    logic [READ_OFFSET_W-1:0]   offset;
    logic [STROBE_W-1:0]        strobe;
    logic [PTYPE_W-1:0]         page_type;
    logic [3:0]                 codeword;
    logic [PAGE_W-1:0]          page;
    logic [15:0]                block;
    logic [3:0]                 die;
    logic [3:0]                 channel;
  } lsh_rcmd_t;

  // Completion record beat
  typedef struct packed {
    logic [184:0]           reserved_hi;
    logic                   rb_restarted;
    logic [RB_DECODES_W-1:0] rb_decodes;
    logic [RB_MEMBERS_W-1:0] rb_members;
    logic                   fp_decoded;
    logic                   fp_ran;
    logic [STAGE_CNT_W-1:0] stalls;
    logic [STAGE_CNT_W-1:0] decodes;
    logic [STAGE_W-1:0]     stage;
    logic [1:0]             reserved_2;
    logic [ITER_W-1:0]      iterations;
    logic                   phase;
    logic [2:0]             reserved_1;
    lsh_status_e            status;
    logic [2:0]             reserved_0;
    logic [QUEUE_W-1:0]     queue;
    logic [TAG_W-1:0]       tag;
  } lsh_compl_t;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  // Set A holds the even columns and set B the odd ones.
  typedef struct packed {
    logic                 b_valid;
    logic [SET_COL_W-1:0] b_col;
    logic [SHIFT_W-1:0]   b_shift;
    logic                 a_valid;
    logic [SET_COL_W-1:0] a_col;
    logic [SHIFT_W-1:0]   a_shift;
  } lsh_code_pair_t;

  // The normalization factor is norm / 16.
  typedef struct packed {
    logic [NORM_W-1:0]   norm;
    logic [OFFSET_W-1:0] offset;
  } lsh_sched_entry_t;

  // Decoder profile, a stall window of 0 turns stall detection off
  typedef struct packed {
    logic [STALL_MARGIN_W-1:0] stall_margin;
    logic [STALL_WINDOW_W-1:0] stall_window;
    logic [ITER_W-1:0]  cap;
    logic [UNSAT_W-1:0] thresh1;
    logic [UNSAT_W-1:0] thresh2;
    logic [UNSAT_W-1:0] thresh3;
  } lsh_profile_t;

  // Retry-table stage, llr_table used when table_select is set
  typedef struct packed {
    logic [LLR_TABLE_W-1:0]   llr_table;
    logic                     table_select;
    logic [PTYPE_W-1:0]       neighbor_page_type;
    logic                     neighbor;
    logic [LLRCLS_W-1:0]      llr_class;
    logic [STROBE_STEP_W-1:0] step;
    logic [1:0]               strobe_code;
    logic [READ_OFFSET_W-1:0] offset;
  } lsh_stage_t;

  // Neighbor entry of a victim and aggressor page-type pair
  typedef struct packed {
    logic                     no_aggressor_bit;
    logic [READ_OFFSET_W-1:0] offset;
    logic [PAGE_DELTA_W-1:0]  page_delta;
  } lsh_neighbor_t;

  // Stripe map entry
  typedef struct packed {
    logic       valid;
    logic       parity;
    logic [3:0] die;
    logic [3:0] channel;
  } lsh_stripe_entry_t;

  typedef enum logic [3:0] {
    TBL_CODE_PAIR  = 4'd0,
    TBL_CODE_LAYER = 4'd1,
    TBL_LLR        = 4'd2,
    TBL_SCHED      = 4'd3,
    TBL_PROFILE    = 4'd4,
    TBL_RETRY      = 4'd5,
    TBL_RETRY_LEN  = 4'd6,
    TBL_FP_PROFILE = 4'd7,
    TBL_NEIGHBOR   = 4'd8,
    TBL_STRIPE     = 4'd9
  } lsh_table_e;

  // Table write broadcast
  typedef struct packed {
    lsh_table_e  table_id;
    logic        bank;
    logic [9:0]  index;
    logic [31:0] data;
  } lsh_tbl_wr_t;

  // Queue configuration
  typedef struct packed {
    logic [SLOT_CNT_W-1:0] cap;
    logic [SLOT_CNT_W-1:0] reservation;
    logic [7:0]            weight;
  } lsh_qcfg_t;

  // ===========================================================================
  // Messages between units
  // ===========================================================================

  // Admission message
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              bank;
    lsh_desc_t         desc;
  } lsh_admit_t;

  // Job decode context, first_pass sends the job to the first-pass engine
  typedef struct packed {
    logic                 first_pass;
    lsh_jid_t             jid;
    logic [QUEUE_W-1:0]   queue;
    logic [PROFILE_W-1:0] profile;
    logic [PTYPE_W-1:0]     page_type;
    logic [LLR_TABLE_W-1:0] llr_table;
    logic                   bank;
    logic [ADDR_W-1:0]    dest_addr;
  } lsh_job_ctx_t;

  // Stage expectation, neighbor_preset starts every bin at 4
  typedef struct packed {
    lsh_sense_id_t             jid;
    logic                      neighbor_preset;
    logic [NUM_READ_KINDS-1:0] strobe_mask;
  } lsh_expect_t;

  typedef enum logic [1:0] {
    PKT_MERGED    = 2'd0,
    PKT_STALE     = 2'd1,
    PKT_DUPLICATE = 2'd2,
    PKT_MALFORMED = 2'd3
  } lsh_pkt_e;

  // Sense packet end
  typedef struct packed {
    lsh_sense_id_t       jid;
    logic [STROBE_W-1:0] strobe;
    lsh_pkt_e            kind;
  } lsh_pkt_report_t;

  // Stage complete
  typedef struct packed {
    lsh_sense_id_t jid;
    logic          error;
    logic          fault;
  } lsh_sense_done_t;

  // Codeword-buffer access
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [ROW_W-1:0]       row;
    logic                   write;
    logic [SENSE_ROW_W-1:0] data;
  } lsh_buf_req_t;

  typedef struct packed {
    logic [SENSE_ROW_W-1:0] data;
    logic                   parity_error;
  } lsh_buf_rsp_t;

  // First-pass lane response, one hard decision a bin
  typedef struct packed {
    logic [Z-1:0] hard;
    logic         parity_error;
  } lsh_buf_hard_rsp_t;

  // Decode result
  typedef struct packed {
    lsh_jid_t                        jid;
    logic                            converged;
    logic                            stalled;
    logic                            parity_error;
    logic                            aborted;
    logic                            fault;
    logic [ITER_W-1:0]               iterations;
    logic [UNSAT_W-1:0]              unsat;
    logic [CYCLE_W-1:0]              cycles;
    logic [NUM_BINS-1:0][HIST_W-1:0] histogram;
  } lsh_dec_result_t;

  // Unload header
  typedef struct packed {
    lsh_jid_t          jid;
    logic [ADDR_W-1:0] dest_addr;
  } lsh_unload_hdr_t;

  typedef enum logic [1:0] {
    VERDICT_OK  = 2'd0,
    VERDICT_CRC = 2'd1,
    VERDICT_DMA = 2'd2,
    VERDICT_PARITY = 2'd3
  } lsh_verdict_e;

  // Converged decode outcome, begun set once a rebuilt write has started
  typedef struct packed {
    lsh_jid_t     jid;
    lsh_verdict_e verdict;
    logic         begun;
  } lsh_verdict_t;

  // Rebuild commands to the output
  typedef enum logic [1:0] {
    RB_OWN     = 2'd0,
    RB_MEMBER  = 2'd1,
    RB_FINAL   = 2'd2,
    RB_RELEASE = 2'd3
  } lsh_rb_op_e;

  typedef struct packed {
    lsh_rb_op_e        op;
    lsh_jid_t          jid;
    logic              crc_adjust;
    logic [ADDR_W-1:0] dest_addr;
  } lsh_rb_cmd_t;

  // Job end
  typedef struct packed {
    lsh_jid_t               jid;
    logic [TAG_W-1:0]       tag;
    logic [QUEUE_W-1:0]     queue;
    lsh_status_e            status;
    logic [ITER_W-1:0]      iterations;
    logic [STAGE_W-1:0]     stage;
    logic [STAGE_CNT_W-1:0] decodes;
    logic [STAGE_CNT_W-1:0] stalls;
    logic                   fp_ran;
    logic                   fp_decoded;
    logic [RB_MEMBERS_W-1:0] rb_members;
    logic [RB_DECODES_W-1:0] rb_decodes;
    logic                   rb_restarted;
  } lsh_job_end_t;

  // Intake completion
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [QUEUE_W-1:0] queue;
    lsh_status_e        status;
  } lsh_reject_t;

  // Queue counter update
  typedef struct packed {
    logic [QUEUE_W-1:0]     queue;
    logic [ITER_W-1:0]      iterations;
    logic [STAGE_CNT_W-1:0] decodes;
    logic [STAGE_CNT_W-1:0] stalls;
    logic                   fp_failed;
    logic                   failed;
    logic                   rebuilt;
    logic                   rb_failed;
  } lsh_count_t;

endpackage

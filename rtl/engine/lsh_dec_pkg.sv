// =============================================================================
// lsh_dec_pkg.sv : decoder engine internal formats
// =============================================================================

package lsh_dec_pkg;

  import lsh_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int PAIR_POS_W = $clog2(MAX_LAYER_PAIRS);
  localparam int MAG_MAX = (1 << MAG_W) - 1;
  localparam int APP_MAX = (1 << (APP_W - 1)) - 1;
  localparam int CLEAN_RUN = BASE_ROWS;
  localparam int RUN_W = $clog2(CLEAN_RUN + 1);
  localparam int QFIFO_DEPTH = 2 * MAX_LAYER_PAIRS;
  localparam int QFIFO_PTR_W = $clog2(QFIFO_DEPTH);
  localparam int QFIFO_CNT_W = $clog2(QFIFO_DEPTH + 1);
  localparam int LAYERS_OPEN_MAX = 8;
  localparam int LAYERS_OPEN_W = $clog2(LAYERS_OPEN_MAX + 1);
  localparam int SCHED_DEPTH = 2 * NUM_PROFILES * MAX_ITER * NUM_BANDS;
  localparam int SCHED_ADDR_W = $clog2(SCHED_DEPTH);
  localparam int SCHED_ENTRY_W = NORM_W + OFFSET_W;
  localparam int CODE_PAIR_W = $bits(lsh_code_pair_t);
  localparam int LOAD_ROWS = BASE_COLS;

  // ===========================================================================
  // Control states
  // ===========================================================================

  // decode sequencing
  typedef enum logic [3:0] {
    DEC_IDLE   = 4'b0001,
    DEC_RUN    = 4'b0010,
    DEC_DRAIN  = 4'b0100,
    DEC_REPORT = 4'b1000
  } dec_state_e;

  // codeword load
  typedef enum logic [3:0] {
    LOAD_IDLE  = 4'b0001,
    LOAD_READ  = 4'b0010,
    LOAD_TAIL  = 4'b0100,
    LOAD_DRAIN = 4'b1000
  } load_state_e;

  // ===========================================================================
  // Released pair, control to datapath
  // ===========================================================================

  typedef struct packed {
    logic                  a_valid;
    logic [SET_COL_W-1:0]  a_col;
    logic [SHIFT_W-1:0]    a_shift;
    logic                  b_valid;
    logic [SET_COL_W-1:0]  b_col;
    logic [SHIFT_W-1:0]    b_shift;
    logic [PAIR_POS_W-1:0] pos;
    logic                  first;
    logic                  last;
    logic [LAYER_W-1:0]    layer;
    logic [PAIR_W-1:0]     pair;
    logic [ITER_W-1:0]     iter;
  } lsh_dec_pair_t;

  // Q FIFO pair fields
  typedef struct packed {
    logic                  a_valid;
    logic [SET_COL_W-1:0]  a_col;
    logic [SHIFT_W-1:0]    a_shift;
    logic                  b_valid;
    logic [SET_COL_W-1:0]  b_col;
    logic [SHIFT_W-1:0]    b_shift;
    logic [PAIR_POS_W-1:0] pos;
  } lsh_dec_wr_pair_t;

  // ===========================================================================
  // Check-node record, one lane
  // ===========================================================================

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [POS_W-1:0] index;
    logic             sign;
  } lsh_dec_rec_t;

  localparam int REC_W = $bits(lsh_dec_rec_t);

  // A layer's records are stored as REC_WORDS words of Z / REC_WORDS lanes.
  localparam int REC_WORDS = 8;
  localparam int REC_WORD_SEL_W = $clog2(REC_WORDS);

  // ===========================================================================
  // Per-layer status
  // ===========================================================================

  // Finalized layer
  typedef struct packed {
    logic [LAYER_W-1:0]      layer;
    logic [ITER_W-1:0]       iter;
    logic [LAYER_PAIR_W-1:0] pairs;
    logic                    parity_clean;
  } lsh_dec_layer_t;

  // Layer unsatisfied count
  typedef struct packed {
    logic [LAYER_W-1:0]       layer;
    logic [ITER_W-1:0]        iter;
    logic [LAYER_UNSAT_W-1:0] count;
  } lsh_dec_unsat_t;

  // Landed layer
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0]  iter;
    logic               clean;
  } lsh_dec_done_t;

  // Active-bank column writes
  typedef struct packed {
    logic                 a_valid;
    logic [SET_COL_W-1:0] a_col;
    logic                 b_valid;
    logic [SET_COL_W-1:0] b_col;
  } lsh_dec_land_t;

  // ===========================================================================
  // Job held by the engine
  // ===========================================================================

  typedef struct packed {
    lsh_job_ctx_t                    ctx;
    logic                            app_bank;
    logic [NUM_BINS-1:0][HIST_W-1:0] histogram;
  } lsh_dec_job_t;

  typedef struct packed {
    logic            app_bank;
    lsh_unload_hdr_t hdr;
  } lsh_dec_unload_req_t;

endpackage

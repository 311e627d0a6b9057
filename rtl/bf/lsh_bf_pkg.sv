// =============================================================================
// lsh_bf_pkg.sv : first-pass engine types and states
// =============================================================================

package lsh_bf_pkg;

  import lsh_pkg::*;

  // ===========================================================================
  // Column view
  // ===========================================================================

  localparam int WEIGHT_W = $clog2(FP_COL_WEIGHT + 1);
  localparam int UNSAT_TERM_W = $clog2(FP_COL_WEIGHT + 2);
  localparam int FLIP_LIMIT_MAX = (FP_COL_WEIGHT + (1 << THETA_W) + 1) / 2;
  localparam int FLIP_LIMIT_W = $clog2(FLIP_LIMIT_MAX + 1);
  localparam int FLIP_SUM_W = $clog2(2 * FLIP_LIMIT_MAX + 2);
  localparam int ZERO_CHUNKS = 64;
  localparam int ZERO_CHUNK_W = (BASE_ROWS * Z) / ZERO_CHUNKS;
  localparam int CAP_FIELD_W = 6;
  localparam int THETA_FIELDS = 8;
  localparam int THETA_STRIDE = 4;
  localparam int ROW_CNT_W = $clog2(BASE_COLS + 1);

  // One circulant of a column
  typedef struct packed {
    logic               valid;
    logic [LAYER_W-1:0] layer;
    logic [SHIFT_W-1:0] shift;
  } lsh_bf_circ_t;

  typedef lsh_bf_circ_t [FP_COL_WEIGHT-1:0] lsh_bf_view_t;

  // Threshold magnitudes of iterations 1 to MAX_ITER, entry 0 first
  typedef logic [MAX_ITER-1:0][THETA_W-1:0] lsh_bf_theta_t;

  typedef struct packed {
    logic [CAP_FIELD_W-1:0] cap;
    lsh_bf_theta_t          theta;
  } lsh_bf_profile_t;

  // ===========================================================================
  // Update pipeline
  // ===========================================================================

  // Tag of one column slot in the update pipeline
  typedef struct packed {
    logic              valid;
    logic              syndrome;
    logic              last_syndrome;
    logic              last_column;
    logic [COL_W-1:0]  column;
    logic [ITER_W-1:0] iteration;
  } lsh_bf_tag_t;

  // Decode outcome
  typedef struct packed {
    logic               converged;
    logic               aborted;
    logic               fault;
    logic [ITER_W-1:0]  iterations;
    logic [CYCLE_W-1:0] cycles;
  } lsh_bf_outcome_t;

  // Per-bank result waiting for the result port
  typedef struct packed {
    logic               converged;
    logic               parity_error;
    logic               aborted;
    logic               fault;
    logic [ITER_W-1:0]  iterations;
    logic [CYCLE_W-1:0] cycles;
  } lsh_bf_result_t;

  // ===========================================================================
  // FSM states, one-hot by bit index
  // ===========================================================================

  localparam int DEC_IDLE = 0;
  localparam int DEC_SYNDROME = 1;
  localparam int DEC_GAP = 2;
  localparam int DEC_ITERATE = 3;
  localparam int DEC_DRAIN = 4;
  localparam int DEC_DONE = 5;
  localparam int DEC_STATES = 6;

  localparam int LOAD_IDLE = 0;
  localparam int LOAD_ISSUE = 1;
  localparam int LOAD_WAIT = 2;
  localparam int LOAD_DRAIN = 3;
  localparam int LOAD_STATES = 4;

  localparam int UNLOAD_IDLE = 0;
  localparam int UNLOAD_READ = 1;
  localparam int UNLOAD_FLUSH = 2;
  localparam int UNLOAD_STATES = 3;

  localparam int WALK_IDLE = 0;
  localparam int WALK_CLEAR = 1;
  localparam int WALK_READ = 2;
  localparam int WALK_FINISH = 3;
  localparam int WALK_STATES = 4;

  // Gap between the syndrome pass and iteration 1, so that column 0 sees the
  // whole initial syndrome
  localparam int SYNDROME_GAP = FP_VISIBLE - 1;

endpackage

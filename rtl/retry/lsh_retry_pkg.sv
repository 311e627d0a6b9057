// =============================================================================
// lsh_retry_pkg.sv : retry sequencer slot state
// =============================================================================

package lsh_retry_pkg;

  import lsh_pkg::*;

  localparam int MASK_W = MAX_STROBES + 1;
  localparam int READS_W = $clog2(MASK_W + 1);
  localparam int WATCHDOG_W = 32;

  // An ended job whose read is still out after this long loses its slot.
  localparam int LOST_CYCLES = 1 << 20;

  // ===========================================================================
  // One-hot slot phases
  // ===========================================================================

  localparam int PHASE_W = 8;
  localparam logic [PHASE_W-1:0] PH_IDLE = 8'b00000001;
  localparam logic [PHASE_W-1:0] PH_START = 8'b00000010;
  localparam logic [PHASE_W-1:0] PH_ISSUE = 8'b00000100;
  localparam logic [PHASE_W-1:0] PH_SENSE = 8'b00001000;
  localparam logic [PHASE_W-1:0] PH_QUEUED = 8'b00010000;
  localparam logic [PHASE_W-1:0] PH_VERDICT = 8'b00100000;
  localparam logic [PHASE_W-1:0] PH_ENDED = 8'b01000000;
  localparam logic [PHASE_W-1:0] PH_RECOVER = 8'b10000000;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  typedef struct packed {
    logic [PHASE_W-1:0]       phase;
    logic                     owned;
    logic                     ended;
    logic                     end_pending;
    logic                     record_done;
    logic                     ready_pending;
    logic                     clear_pending;
    logic                     stop_pending;
    logic                     stop_sent;
    logic                     engine_held;
    logic                     output_held;
    logic                     parity_seen;
    logic                     fault_seen;
    logic                     armed;
    logic                     lookup_pending;
    logic                     lost_armed;
    logic                     quarantined;
    logic                     first_pass;
    logic                     fp_ran;
    logic                     fp_decoded;
    lsh_status_e              stop_status;
    lsh_status_e              end_status;
    logic [EPOCH_W-1:0]       epoch;
    logic [READS_W-1:0]       outstanding;
    logic [STAGE_W-1:0]       stage;
    logic [STAGE_CNT_W-1:0]   length;
    logic [STAGE_CNT_W-1:0]   decodes;
    logic [STAGE_CNT_W-1:0]   stalls;
    logic [ITER_W-1:0]        iterations;
    logic [STAGE_W-1:0]       last_stage;
    logic [LLRCLS_W-1:0]      llr_class;
    logic [READ_OFFSET_W-1:0] tracked_offset;
    logic [TAG_W-1:0]         tag;
    logic [QUEUE_W-1:0]       job_queue;
    logic [PROFILE_W-1:0]     profile;
    logic [PTYPE_W-1:0]       page_type;
    logic                     bank;
    logic [WATCHDOG_W-1:0]    deadline;
  } slot_state_t;

  // ===========================================================================
  // History cache entry
  // ===========================================================================

  typedef struct packed {
    logic [3:0]         channel;
    logic [3:0]         die;
    logic [3:0]         block_high;
    logic [PTYPE_W-1:0] page_type;
  } hcache_tag_t;

  typedef struct packed {
    hcache_tag_t              tag;
    logic [STAGE_W-1:0]       stage;
    logic [READ_OFFSET_W-1:0] tracked_offset;
  } hcache_entry_t;

endpackage

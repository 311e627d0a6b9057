// =============================================================================
// lsh_retry_pkg.sv : retry sequencer slot state
// =============================================================================

package lsh_retry_pkg;

  import lsh_pkg::*;

  localparam int MASK_W = NUM_READ_KINDS;
  localparam int READS_W = $clog2(MASK_W + 1);
  localparam int WATCHDOG_W = 32;
  localparam int EPOCH_HIGH_W = SENSE_EPOCH_W - EPOCH_W;

  // An ended job whose read is still out after this long loses its slot.
  localparam int LOST_CYCLES = 1 << 20;

  // Epoch pacing
  // A slot enters the other half of its epoch range only after more than
  // LOST_CYCLES in the current half, so it never takes an epoch again within
  // the lost-read horizon. One tick is added because the first tick can come
  // one cycle after the count is cleared.
  localparam int PACE_PRESCALE_W = 16;
  localparam int PACE_TICKS = LOST_CYCLES / (1 << PACE_PRESCALE_W) + 1;
  localparam int PACE_COUNT_W = $clog2(PACE_TICKS + 1);
  localparam int EPOCH_HALF_W = SENSE_EPOCH_W - 1;

  // ===========================================================================
  // Read commands and ready jobs
  // ===========================================================================

  // Read command address, as the job descriptor gives it
  typedef struct packed {
    logic [PTYPE_W-1:0] page_type;
    logic [3:0]         codeword;
    logic [11:0]        page;
    logic [15:0]        block;
    logic [3:0]         die;
    logic [3:0]         channel;
  } rcmd_addr_t;

  // Read command body
  typedef struct packed {
    lsh_sense_id_t            tag;
    logic [READ_OFFSET_W-1:0] offset;
    logic [STROBE_W-1:0]      strobe;
    rcmd_addr_t               addr;
  } rcmd_body_t;

  // Ready job context without the destination, which the job table adds
  typedef struct packed {
    logic                   first_pass;
    lsh_jid_t               jid;
    logic [QUEUE_W-1:0]     queue_id;
    logic [PROFILE_W-1:0]   profile;
    logic [PTYPE_W-1:0]     page_type;
    logic [LLR_TABLE_W-1:0] llr_table;
    logic                   bank;
  } ready_ctx_t;

  // Read command beat, the tag going out as TID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lsh_rcmd_t rcmd_beat(input rcmd_body_t body);
    lsh_rcmd_t beat;
    beat           = '0;
    beat.offset    = body.offset;
    beat.strobe    = body.strobe;
    beat.page_type = body.addr.page_type;
    beat.codeword  = body.addr.codeword;
    beat.page      = body.addr.page;
    beat.block     = body.addr.block;
    beat.die       = body.addr.die;
    beat.channel   = body.addr.channel;
    return beat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  // One-hot rebuild states
  // ===========================================================================

  // A slot outside a member walk parks in PH_START and issues no stage, so
  // the phase recovery of a parked job starts nothing.
  localparam int RB_STATE_W = 6;
  localparam logic [RB_STATE_W-1:0] RBS_NONE = 6'b000001;
  localparam logic [RB_STATE_W-1:0] RBS_CHECK = 6'b000010;
  localparam logic [RB_STATE_W-1:0] RBS_WAIT = 6'b000100;
  localparam logic [RB_STATE_W-1:0] RBS_SETUP = 6'b001000;
  localparam logic [RB_STATE_W-1:0] RBS_MEMBER = 6'b010000;
  localparam logic [RB_STATE_W-1:0] RBS_FINAL = 6'b100000;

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
    logic [1:0]               first_pass_copy;
    logic                     fp_ran;
    logic                     fp_decoded;
    lsh_status_e              stop_status;
    lsh_status_e              end_status;
    logic [EPOCH_HIGH_W-1:0]  epoch_high;
    logic [EPOCH_W-1:0]       epoch;
    logic [READS_W-1:0]       outstanding;
    logic [STAGE_W-1:0]       stage;
    logic [STAGE_CNT_W-1:0]   length;
    logic [STAGE_CNT_W-1:0]   decodes;
    logic [STAGE_CNT_W-1:0]   stalls;
    logic [ITER_W-1:0]        iterations;
    logic [STAGE_W-1:0]       last_stage;
    logic [LLR_TABLE_W-1:0]   llr_table;
    logic [READ_OFFSET_W-1:0] tracked_offset;
    logic [TAG_W-1:0]         tag;
    logic [QUEUE_W-1:0]       job_queue;
    logic [PROFILE_W-1:0]     profile;
    logic [PTYPE_W-1:0]       page_type;
    logic                     bank;
    logic [WATCHDOG_W-1:0]    deadline;
    logic                     rebuild;
    logic [STRIPE_MAP_W-1:0]  stripe_map;
    logic [RB_STATE_W-1:0]    rb_state;
    logic                     rb_entered;
    logic                     rb_check_sent;
    logic                     rb_restart;
    logic                     rb_own_pending;
    logic                     rb_restarted;
  } slot_state_t;

  // First-pass flag by majority of the flag and its two copies
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic first_pass_of(input slot_state_t state);
    return (state.first_pass && (state.first_pass_copy != '0)) || (state.first_pass_copy == '1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sense epoch, whose low bits are the job identity's epoch
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SENSE_EPOCH_W-1:0] sense_epoch_of(input slot_state_t state);
    return {state.epoch_high, state.epoch};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Rebuild owner and slot steps
  // ===========================================================================

  // Owner of the accumulator, with the member walk in hand
  typedef struct packed {
    logic                    valid;
    logic [SLOT_W-1:0]       slot;
    logic [STAGE_CNT_W-1:0]  member_decodes;
    logic                    last_member;
    logic                    member_active;
    logic                    final_sent;
    logic                    command_busy;
    logic [3:0]              channel;
    logic [3:0]              die;
    logic [RB_MEMBERS_W-1:0] members;
    logic [RB_DECODES_W-1:0] decodes;
    logic                    restarted;
  } owner_ctx_t;

  // Steps that the rebuild sequencer gives a slot
  typedef struct packed {
    logic              check_fire;
    logic [SLOT_W-1:0] check_slot;
    logic              check_done_valid;
    logic [SLOT_W-1:0] check_done_slot;
    logic              check_done_usable;
    logic              grant_fire;
    logic [SLOT_W-1:0] grant_slot;
    logic              own_sent;
    logic              member_start;
    logic              final_sent;
  } rebuild_step_t;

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

// =============================================================================
// lsh_retry_hcache_free.sv : history cache with free answers, for proofs
// =============================================================================

// The outputs are left undriven, and the proof script turns them into free
// values. The harness limits them to the rules of the real cache.
module lsh_retry_hcache
  import lsh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_retry_commit,
    input logic sched_retry_admit_valid,
    input lsh_admit_t sched_retry_admit,
    input logic issue_stage_valid,
    input logic [SLOT_W-1:0] issue_stage_slot,
    input logic [1:0] issue_stage_strobe_code,
    input logic [STROBE_STEP_W-1:0] issue_stage_step,
    input logic issue_stage_neighbor,
    input logic result_taken_valid,
    input logic [SLOT_W-1:0] result_taken_slot,
    input logic [NUM_BINS-1:0][HIST_W-1:0] result_taken_histogram,
    input logic end_pick_fire,
    input logic [SLOT_W-1:0] end_pick_slot,
    input lsh_status_e end_pick_status,
    input logic end_pick_fp_decoded,
    input logic [STAGE_W-1:0] end_pick_stage,
    input logic [READ_OFFSET_W-1:0] end_pick_tracked_offset,
    input logic [NUM_SLOTS-1:0] rebuild_clear,
    input logic rebuild_write_valid,
    input logic [SLOT_W-1:0] rebuild_write_slot,
    input logic [STAGE_W-1:0] rebuild_write_stage,
    input logic [READ_OFFSET_W-1:0] rebuild_write_offset,
    input logic rebuild_rekey_valid,
    input logic [SLOT_W-1:0] rebuild_rekey_slot,
    input logic [3:0] rebuild_rekey_channel,
    input logic [3:0] rebuild_rekey_die,
    output logic hcache_lookup_valid,
    output logic [SLOT_W-1:0] hcache_lookup_slot,
    output logic hcache_lookup_hit,
    output logic [STAGE_W-1:0] hcache_lookup_stage,
    output logic [READ_OFFSET_W-1:0] hcache_lookup_offset,
    output logic [HCACHE_INDEX_W-1:0] hcache_lookup_index,
    output logic hcache_update_valid,
    output logic hcache_update_write,
    output logic [SLOT_W-1:0] hcache_update_slot,
    output logic [HCACHE_INDEX_W-1:0] hcache_update_index
);
endmodule

// =============================================================================
// tb_retry_pacing.sv : sense epoch pacing of the issue unit
// =============================================================================

module tb_retry_pacing;

  import lsh_pkg::*;
  import lsh_retry_pkg::MASK_W;
  import lsh_retry_pkg::rcmd_addr_t;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // the lost-read horizon of the interface specification, section 5.3
  localparam longint HORIZON = 1 << 20;
  localparam int TEST_SLOT = 3;
  localparam int OTHER_SLOT = 9;
  localparam logic [SENSE_EPOCH_W-1:0] OTHER_START = 1 << (SENSE_EPOCH_W - 2);
  localparam int HALF_BEGINS = 4;
  localparam longint CYCLE_LIMIT = 6_000_000;

  int     errors = 0;
  longint cycle = 0;

  logic   clk;
  logic   rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ===========================================================================
  // Issue unit
  // ===========================================================================

  logic                                               regs_all_tbl_wr_valid;
  lsh_tbl_wr_t                                        regs_all_tbl_wr;
  logic        [    NUM_SLOTS-1:0]                    slot_start_request;
  logic        [    NUM_SLOTS-1:0]                    slot_first_pass;
  logic        [    NUM_SLOTS-1:0]                    slot_bank;
  logic        [    NUM_SLOTS-1:0][      PTYPE_W-1:0] slot_page_type;
  logic        [    NUM_SLOTS-1:0][      STAGE_W-1:0] slot_stage;
  logic        [    NUM_SLOTS-1:0][SENSE_EPOCH_W-1:0] slot_epoch;
  logic        [    NUM_SLOTS-1:0][READ_OFFSET_W-1:0] slot_tracked_offset;
  logic                                               desc_ren;
  logic        [       SLOT_W-1:0]                    desc_raddr;
  logic                                               issue_pick_valid;
  logic        [       SLOT_W-1:0]                    issue_pick_slot;
  logic                                               issue_stage_valid;
  logic        [       SLOT_W-1:0]                    issue_stage_slot;
  logic        [SENSE_EPOCH_W-1:0]                    issue_stage_epoch;
  logic        [       MASK_W-1:0]                    issue_stage_mask;
  logic        [  LLR_TABLE_W-1:0]                    issue_stage_llr_table;
  logic        [              1:0]                    issue_stage_strobe_code;
  logic                                               issue_stage_neighbor;
  logic        [      PTYPE_W-1:0]                    issue_stage_neighbor_page_type;
  logic        [STROBE_STEP_W-1:0]                    issue_stage_step;
  logic                                               issue_fault_valid;
  logic        [       SLOT_W-1:0]                    issue_fault_slot;
  logic        [       MASK_W-1:0]                    issue_fault_unsent;
  logic                                               issue_expect_valid;
  lsh_expect_t                                        issue_expect;
  logic        [       RCMD_W-1:0]                    m_axis_rcmd_tdata;
  logic        [        TID_W-1:0]                    m_axis_rcmd_tid;
  logic                                               m_axis_rcmd_tvalid;

  assign slot_first_pass     = '0;
  assign slot_bank           = '0;
  assign slot_page_type      = '0;
  assign slot_stage          = '0;
  assign slot_tracked_offset = '0;

  lsh_retry_issue u_issue (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_all_tbl_wr_valid         (regs_all_tbl_wr_valid),
      .regs_all_tbl_wr               (regs_all_tbl_wr),
      .slot_start_request            (slot_start_request),
      .slot_first_pass               (slot_first_pass),
      .slot_bank                     (slot_bank),
      .slot_page_type                (slot_page_type),
      .slot_stage                    (slot_stage),
      .slot_epoch                    (slot_epoch),
      .slot_tracked_offset           (slot_tracked_offset),
      .desc_port_busy                (1'b0),
      .desc_ren                      (desc_ren),
      .desc_raddr                    (desc_raddr),
      .desc_rdata                    (rcmd_addr_t'('0)),
      .desc_rdata_no_aggressor       (1'b1),
      .issue_pick_valid              (issue_pick_valid),
      .issue_pick_slot               (issue_pick_slot),
      .issue_stage_valid             (issue_stage_valid),
      .issue_stage_slot              (issue_stage_slot),
      .issue_stage_epoch             (issue_stage_epoch),
      .issue_stage_mask              (issue_stage_mask),
      .issue_stage_llr_table         (issue_stage_llr_table),
      .issue_stage_strobe_code       (issue_stage_strobe_code),
      .issue_stage_neighbor          (issue_stage_neighbor),
      .issue_stage_neighbor_page_type(issue_stage_neighbor_page_type),
      .issue_stage_step              (issue_stage_step),
      .issue_fault_valid             (issue_fault_valid),
      .issue_fault_slot              (issue_fault_slot),
      .issue_fault_unsent            (issue_fault_unsent),
      .issue_expect_valid            (issue_expect_valid),
      .issue_expect                  (issue_expect),
      .issue_emit_hold               (1'b0),
      .m_axis_rcmd_tdata             (m_axis_rcmd_tdata),
      .m_axis_rcmd_tid               (m_axis_rcmd_tid),
      .m_axis_rcmd_tvalid            (m_axis_rcmd_tvalid),
      .m_axis_rcmd_tready            (1'b1)
  );

  // ===========================================================================
  // Slot model
  // ===========================================================================

  // Each slot takes the epoch of its stage and asks for the next stage once
  // the stage's one read has left, as a slot does when its read returns.
  logic   [NUM_SLOTS-1:0] slot_active;
  logic   [NUM_SLOTS-1:0] slot_waiting;
  longint                 half_begin_cycle;
  longint                 end_request_cycle;
  int                     half_begins;
  int                     other_stages;
  int                     other_at_request;

  assign slot_start_request = slot_active & ~slot_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_epoch             <= '0;
      slot_epoch[OTHER_SLOT] <= OTHER_START;
      slot_waiting           <= '0;
    end else begin
      if (issue_pick_valid) slot_waiting[issue_pick_slot] <= 1'b1;
      if (issue_stage_valid) slot_epoch[issue_stage_slot] <= issue_stage_epoch;
      if (m_axis_rcmd_tvalid) slot_waiting[m_axis_rcmd_tid[SLOT_W-1:0]] <= 1'b0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  lsh_sense_id_t tid;
  assign tid = lsh_sense_id_t'(m_axis_rcmd_tid);

  always @(posedge clk) begin
    if (rst_n && m_axis_rcmd_tvalid) begin
      if (m_axis_rcmd_tdata[63:53] != '0) fail("read command with reserved bits set");
      if (tid.epoch != slot_epoch[tid.slot])
        fail($sformatf(
             "slot %0d read with epoch %0h, stage epoch %0h",
             tid.slot,
             tid.epoch,
             slot_epoch[tid.slot]
             ));
    end
    if (rst_n && issue_stage_valid && issue_stage_epoch != slot_epoch[issue_stage_slot] + 1'b1)
      fail($sformatf(
           "slot %0d stage epoch %0h after %0h",
           issue_stage_slot,
           issue_stage_epoch,
           slot_epoch[issue_stage_slot]
           ));

    if (rst_n && issue_fault_valid) fail("issue state fault");

    // the test slot begins a half of the epoch range
    if (rst_n && issue_stage_valid && int'(issue_stage_slot) == TEST_SLOT
        && issue_stage_epoch[SENSE_EPOCH_W-2:0] == '0) begin
      if (cycle - half_begin_cycle <= HORIZON)
        fail($sformatf("half begun %0d cycles after the last", cycle - half_begin_cycle));
      if (end_request_cycle - half_begin_cycle >= HORIZON)
        fail("the slot reached the end of its half too late for the pacing to be seen");
      if (other_stages == other_at_request)
        fail("the other slot started no stage while the test slot waited");
      $display("slot %0d begins epoch %0h, %0d cycles after the last half, %0d after its request",
               TEST_SLOT, issue_stage_epoch, cycle - half_begin_cycle, cycle - end_request_cycle);
      half_begin_cycle = cycle;
      half_begins++;
    end

    // the stage that would begin the next half is asked for
    if (rst_n && slot_start_request[TEST_SLOT] && slot_epoch[TEST_SLOT][SENSE_EPOCH_W-2:0] == '1
        && end_request_cycle <= half_begin_cycle) begin
      end_request_cycle = cycle;
      other_at_request  = other_stages;
    end

    if (rst_n && issue_stage_valid && int'(issue_stage_slot) == OTHER_SLOT) other_stages++;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    slot_active = '0;
    half_begin_cycle = 0;
    end_request_cycle = 0;
    half_begins = 0;
    other_stages = 0;
    other_at_request = 0;
    regs_all_tbl_wr_valid = 1'b0;
    regs_all_tbl_wr = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // A slot counts as entering its first half at reset.
    half_begin_cycle = cycle;

    // stage 0 of page type 0 in bank 0: the hard read alone
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b1;
    regs_all_tbl_wr.table_id <= TBL_RETRY;
    @(posedge clk);
    regs_all_tbl_wr_valid <= 1'b0;

    slot_active[TEST_SLOT]  = 1'b1;
    slot_active[OTHER_SLOT] = 1'b1;
    while (half_begins < HALF_BEGINS && cycle < CYCLE_LIMIT) @(posedge clk);
    if (half_begins < HALF_BEGINS)
      fail($sformatf("%0d half begins in the cycle limit", half_begins));

    $display("half begins %0d, stages of slot %0d %0d, cycles %0d", half_begins, OTHER_SLOT,
             other_stages, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

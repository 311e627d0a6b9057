// =============================================================================
// lsh_retry_issue.sv : stage start, retry table and read commands
// =============================================================================

module lsh_retry_issue
  import lsh_pkg::*;
  import lsh_retry_pkg::EPOCH_HALF_W;
  import lsh_retry_pkg::MASK_W;
  import lsh_retry_pkg::PACE_COUNT_W;
  import lsh_retry_pkg::PACE_PRESCALE_W;
  import lsh_retry_pkg::PACE_TICKS;
  import lsh_retry_pkg::rcmd_addr_t;
  import lsh_retry_pkg::rcmd_body_t;
  import lsh_retry_pkg::rcmd_beat;
(
    input logic clk,
    input logic rst_n,

    // Table writes
    input logic        regs_all_tbl_wr_valid,
    input lsh_tbl_wr_t regs_all_tbl_wr,

    // Stage-start candidates
    input logic [NUM_SLOTS-1:0]                    slot_start_request,
    input logic [NUM_SLOTS-1:0]                    slot_first_pass,
    input logic [NUM_SLOTS-1:0]                    slot_bank,
    input logic [NUM_SLOTS-1:0][      PTYPE_W-1:0] slot_page_type,
    input logic [NUM_SLOTS-1:0][      STAGE_W-1:0] slot_stage,
    input logic [NUM_SLOTS-1:0][SENSE_EPOCH_W-1:0] slot_epoch,
    input logic [NUM_SLOTS-1:0][READ_OFFSET_W-1:0] slot_tracked_offset,

    // Shared job table port
    input  logic                    desc_port_busy,
    output logic                    desc_ren,
    output logic       [SLOT_W-1:0] desc_raddr,
    input  rcmd_addr_t              desc_rdata,
    input  logic                    desc_rdata_no_aggressor,

    // Slot updates
    output logic                            issue_pick_valid,
    output logic        [       SLOT_W-1:0] issue_pick_slot,
    output logic                            issue_stage_valid,
    output logic        [       SLOT_W-1:0] issue_stage_slot,
    output logic        [SENSE_EPOCH_W-1:0] issue_stage_epoch,
    output logic        [       MASK_W-1:0] issue_stage_mask,
    output logic        [  LLR_TABLE_W-1:0] issue_stage_llr_table,
    output logic        [              1:0] issue_stage_strobe_code,
    output logic                            issue_stage_neighbor,
    output logic        [      PTYPE_W-1:0] issue_stage_neighbor_page_type,
    output logic        [STROBE_STEP_W-1:0] issue_stage_step,
    output logic                            issue_fault_valid,
    output logic        [       SLOT_W-1:0] issue_fault_slot,
    output logic        [       MASK_W-1:0] issue_fault_unsent,
    output logic                            issue_expect_valid,
    output lsh_expect_t                     issue_expect,

    // A member stage's reads wait for its member command to the output.
    input logic issue_emit_hold,

    // Read commands
    output logic [RCMD_W-1:0] m_axis_rcmd_tdata,
    output logic [ TID_W-1:0] m_axis_rcmd_tid,
    output logic              m_axis_rcmd_tvalid,
    input  logic              m_axis_rcmd_tready
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================

  localparam int TABLE_DEPTH = 2 * NUM_PAGE_TYPES * MAX_STAGES;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int TABLE_INDEX_W = PTYPE_W + STAGE_W;
  localparam int STAGE_ENTRY_W = $bits(lsh_stage_t);
  localparam int SUM_W = READ_OFFSET_W + 2;
  localparam int NUM_BANKS = 2;
  localparam int NEIGHBOR_DEPTH = NUM_PAGE_TYPES * NUM_PAGE_TYPES;
  localparam int NEIGHBOR_INDEX_W = $clog2(NEIGHBOR_DEPTH);
  localparam int AGGRESSOR_W = PAGE_DELTA_W + 1;
  localparam int NEIGHBOR_NBIT_BIT = 24;
  localparam int NEIGHBOR_OFFSET_LSB = 16;

  // one-hot issue states
  localparam int ISSUE_STATE_W = 4;
  localparam logic [ISSUE_STATE_W-1:0] ISSUE_IDLE = 4'b0001;
  localparam logic [ISSUE_STATE_W-1:0] ISSUE_TABLE = 4'b0010;
  localparam logic [ISSUE_STATE_W-1:0] ISSUE_EXPECT = 4'b0100;
  localparam logic [ISSUE_STATE_W-1:0] ISSUE_EMIT = 4'b1000;

  // ===========================================================================
  // Retry table, both banks
  // ===========================================================================

  logic                     table_wen;
  logic [ TABLE_ADDR_W-1:0] table_waddr;
  logic                     table_ren;
  logic [ TABLE_ADDR_W-1:0] table_raddr;
  logic [STAGE_ENTRY_W-1:0] table_rdata;

  assign table_wen   = regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_RETRY;
  assign table_waddr = {regs_all_tbl_wr.bank, regs_all_tbl_wr.index[TABLE_INDEX_W-1:0]};

  lsh_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(STAGE_ENTRY_W)
  ) u_table_ram (
      .clk  (clk),
      .ren  (table_ren),
      .raddr(table_raddr),
      .rdata(table_rdata),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(regs_all_tbl_wr.data[STAGE_ENTRY_W-1:0])
  );

  // ===========================================================================
  // Neighbor table, both banks
  // ===========================================================================

  lsh_neighbor_t neighbor_q     [NUM_BANKS][NEIGHBOR_DEPTH];
  lsh_neighbor_t neighbor_wdata;
  logic          neighbor_wen;

  assign neighbor_wen = regs_all_tbl_wr_valid && regs_all_tbl_wr.table_id == TBL_NEIGHBOR;
  assign neighbor_wdata.no_aggressor_bit = regs_all_tbl_wr.data[NEIGHBOR_NBIT_BIT];
  assign neighbor_wdata.offset = regs_all_tbl_wr.data[NEIGHBOR_OFFSET_LSB+:READ_OFFSET_W];
  assign neighbor_wdata.page_delta = regs_all_tbl_wr.data[PAGE_DELTA_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < NEIGHBOR_DEPTH; i++) begin
          neighbor_q[b][i] <= '0;
        end
      end
    end else if (neighbor_wen) begin
      neighbor_q[regs_all_tbl_wr.bank][regs_all_tbl_wr.index[NEIGHBOR_INDEX_W-1:0]] <=
          neighbor_wdata;
    end
  end

  // ===========================================================================
  // Epoch pacing
  // ===========================================================================

  logic [PACE_PRESCALE_W-1:0]                   pace_prescale_q;
  logic                                         pace_tick;
  logic                                         pace_clear;
  logic [      NUM_SLOTS-1:0][PACE_COUNT_W-1:0] pace_count_q;
  logic [      NUM_SLOTS-1:0]                   pace_hold;
  logic [      NUM_SLOTS-1:0]                   pace_request;

  assign pace_tick  = pace_prescale_q == '1;
  assign pace_clear = issue_stage_valid && issue_stage_epoch[EPOCH_HALF_W-1:0] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_prescale_q <= '0;
    end else begin
      pace_prescale_q <= pace_prescale_q + 1'b1;
    end
  end

  // Ticks since each slot entered its half of the epoch range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_count_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pace_clear && issue_stage_slot == SLOT_W'(s)) begin
          pace_count_q[s] <= '0;
        end else if (pace_tick && pace_count_q[s] != PACE_COUNT_W'(PACE_TICKS)) begin
          pace_count_q[s] <= pace_count_q[s] + 1'b1;
        end
      end
    end
  end

  // The stage that would take the other half waits for the count
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pace_hold[s] = slot_epoch[s][EPOCH_HALF_W-1:0] == '1
          && pace_count_q[s] != PACE_COUNT_W'(PACE_TICKS);
    end
  end

  assign pace_request = slot_start_request & ~pace_hold;

  // ===========================================================================
  // Issue sequence
  // ===========================================================================

  logic        [ISSUE_STATE_W-1:0] issue_state_q;
  logic        [ISSUE_STATE_W-1:0] issue_state_next;
  logic                            issue_state_illegal;
  logic        [       SLOT_W-1:0] issue_slot_q;
  logic                            issue_first_pass_q;
  logic        [SENSE_EPOCH_W-1:0] issue_epoch_q;
  rcmd_addr_t                      issue_addr_q;
  logic        [       MASK_W-1:0] issue_unsent_q;
  logic        [     STROBE_W-1:0] issue_strobe_q;
  logic        [     STROBE_W-1:0] issue_last_strobe_q;
  logic signed [        SUM_W-1:0] issue_base_q;
  logic        [STROBE_STEP_W-1:0] issue_step_q;
  logic                            issue_neighbor_q;
  logic        [       PAGE_W-1:0] issue_neighbor_page_q;
  logic        [      PTYPE_W-1:0] issue_neighbor_page_type_q;
  logic        [READ_OFFSET_W-1:0] issue_neighbor_offset_q;
  logic                            pick_grant_valid;
  logic        [       SLOT_W-1:0] pick_grant_slot;
  logic                            pick_fire;
  logic                            command_push;
  logic                            command_ready;
  lsh_stage_t                      stage_entry;
  logic        [              1:0] stage_strobe_code;
  logic        [     STROBE_W-1:0] stage_last_strobe;
  logic        [       MASK_W-1:0] stage_mask;
  logic        [       MASK_W-1:0] stage_read_mask;
  logic                            stage_neighbor;
  logic                            stage_neighbor_read;
  logic                            stage_neighbor_preset;
  logic        [  LLR_TABLE_W-1:0] stage_llr_table;

  lsh_fsm_check #(
      .WIDTH(ISSUE_STATE_W)
  ) u_issue_state_check (
      .state  (issue_state_q),
      .illegal(issue_state_illegal)
  );

  lsh_sched_rr #(
      .N(NUM_SLOTS)
  ) u_pick_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pace_request),
      .advance    (pick_fire),
      .grant_valid(pick_grant_valid),
      .grant_index(pick_grant_slot)
  );

  assign pick_fire = (issue_state_q == ISSUE_IDLE) && pick_grant_valid && !desc_port_busy;

  // Stage entry and reads
  // Stage F reads the hard level of the job's start stage only.
  assign stage_entry = lsh_stage_t'(table_rdata);
  assign stage_strobe_code = issue_first_pass_q ? 2'd0 : stage_entry.strobe_code;
  assign stage_last_strobe = STROBE_W'({stage_strobe_code, 1'b0});

  always_comb begin
    for (int k = 0; k < MASK_W; k++) begin
      stage_mask[k] = k <= int'(stage_last_strobe);
    end
  end

  assign stage_llr_table = stage_entry.table_select ? stage_entry.llr_table
      : {slot_page_type[issue_slot_q], stage_entry.llr_class};

  // Aggressor pages
  // The aggressor page of every nptype is added and range-checked while the
  // retry table is read, so that the stage entry only selects one of four.
  logic          [NUM_PAGE_TYPES-1:0]                    aggressor_valid_q;
  logic          [NUM_PAGE_TYPES-1:0][       PAGE_W-1:0] aggressor_page_q;
  logic          [NUM_PAGE_TYPES-1:0][READ_OFFSET_W-1:0] aggressor_offset_q;
  logic          [NUM_PAGE_TYPES-1:0]                    aggressor_nbit_q;
  logic          [NUM_PAGE_TYPES-1:0][  AGGRESSOR_W-1:0] aggressor_sum;
  lsh_neighbor_t                                         aggressor_entry    [NUM_PAGE_TYPES];

  always_comb begin
    for (int n = 0; n < NUM_PAGE_TYPES; n++) begin
      aggressor_entry[n] = neighbor_q[slot_bank[issue_slot_q]][{
        slot_page_type[issue_slot_q], PTYPE_W'(n)
      }];
      aggressor_sum[n] = AGGRESSOR_W'(desc_rdata.page) +
          AGGRESSOR_W'($signed(aggressor_entry[n].page_delta));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aggressor_valid_q  <= '0;
      aggressor_page_q   <= '0;
      aggressor_offset_q <= '0;
      aggressor_nbit_q   <= '0;
    end else if (issue_state_q == ISSUE_TABLE) begin
      for (int n = 0; n < NUM_PAGE_TYPES; n++) begin
        aggressor_valid_q[n] <= !desc_rdata_no_aggressor
            && aggressor_sum[n][AGGRESSOR_W-1:PAGE_W] == '0;
        aggressor_page_q[n] <= aggressor_sum[n][PAGE_W-1:0];
        aggressor_offset_q[n] <= aggressor_entry[n].offset;
        aggressor_nbit_q[n] <= aggressor_entry[n].no_aggressor_bit;
      end
    end
  end

  // Neighbor read of the stage
  // Stage F never reads a neighbor. The neighbor read follows the last
  // victim read in the issue order, and only its command carries strobe 7.
  assign stage_neighbor = stage_entry.neighbor && !issue_first_pass_q;
  assign stage_neighbor_read = stage_neighbor && aggressor_valid_q[stage_entry.neighbor_page_type];
  assign stage_neighbor_preset = stage_neighbor
      && !aggressor_valid_q[stage_entry.neighbor_page_type]
      && aggressor_nbit_q[stage_entry.neighbor_page_type];

  always_comb begin
    stage_read_mask = stage_mask;
    stage_read_mask[NEIGHBOR_STROBE] = stage_neighbor_read;
  end

  assign command_push = (issue_state_q == ISSUE_EMIT) && command_ready && !issue_emit_hold;

  always_comb begin
    issue_state_next = issue_state_q;
    unique case (issue_state_q)
      ISSUE_IDLE: begin
        if (pick_fire) begin
          issue_state_next = ISSUE_TABLE;
        end
      end
      ISSUE_TABLE: begin
        issue_state_next = ISSUE_EXPECT;
      end
      ISSUE_EXPECT: begin
        issue_state_next = ISSUE_EMIT;
      end
      ISSUE_EMIT: begin
        if (command_push && issue_strobe_q == issue_last_strobe_q) begin
          issue_state_next = ISSUE_IDLE;
        end
      end
      default: begin
        issue_state_next = ISSUE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_state_q <= ISSUE_IDLE;
    end else if (issue_state_illegal) begin
      issue_state_q <= ISSUE_IDLE;
    end else begin
      issue_state_q <= issue_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q               <= '0;
      issue_first_pass_q         <= 1'b0;
      issue_epoch_q              <= '0;
      issue_addr_q               <= '0;
      issue_unsent_q             <= '0;
      issue_strobe_q             <= '0;
      issue_last_strobe_q        <= '0;
      issue_base_q               <= '0;
      issue_step_q               <= '0;
      issue_neighbor_q           <= 1'b0;
      issue_neighbor_page_q      <= '0;
      issue_neighbor_page_type_q <= '0;
      issue_neighbor_offset_q    <= '0;
    end else begin
      if (pick_fire) begin
        issue_slot_q       <= pick_grant_slot;
        issue_first_pass_q <= slot_first_pass[pick_grant_slot];
        issue_epoch_q      <= slot_epoch[pick_grant_slot] + 1'b1;
      end
      if (issue_state_q == ISSUE_TABLE) begin
        issue_addr_q <= desc_rdata;
      end
      if (issue_state_q == ISSUE_EXPECT) begin
        issue_unsent_q <= stage_neighbor_read ? {stage_mask[MASK_W-2:0], 1'b1} : stage_mask;
        issue_strobe_q <= '0;
        issue_last_strobe_q <= stage_last_strobe + STROBE_W'(stage_neighbor_read);
        issue_neighbor_q <= stage_neighbor_read;
        issue_neighbor_page_q <= aggressor_page_q[stage_entry.neighbor_page_type];
        issue_neighbor_page_type_q <= stage_entry.neighbor_page_type;
        issue_neighbor_offset_q <= aggressor_offset_q[stage_entry.neighbor_page_type];
        issue_base_q <= SUM_W'($signed(
            stage_entry.offset
        )) + SUM_W'($signed(
            slot_tracked_offset[issue_slot_q]
        ));
        issue_step_q <= stage_entry.step;
      end else if (command_push) begin
        issue_unsent_q[issue_strobe_q] <= 1'b0;
        issue_strobe_q                 <= issue_strobe_q + 1'b1;
      end
      if (issue_state_illegal) begin
        issue_unsent_q <= '0;
      end
    end
  end

  // Job and retry table reads
  assign desc_ren = pick_fire;
  assign desc_raddr = pick_grant_slot;
  assign table_ren = issue_state_q == ISSUE_TABLE;
  assign table_raddr = {
    slot_bank[issue_slot_q], slot_page_type[issue_slot_q], slot_stage[issue_slot_q]
  };

  // ===========================================================================
  // Slot updates and expectation
  // ===========================================================================

  assign issue_pick_valid = pick_fire;
  assign issue_pick_slot = pick_grant_slot;

  assign issue_stage_valid = issue_state_q == ISSUE_EXPECT;
  assign issue_stage_slot = issue_slot_q;
  assign issue_stage_epoch = issue_epoch_q;
  assign issue_stage_mask = stage_read_mask;
  assign issue_stage_llr_table = stage_llr_table;
  assign issue_stage_strobe_code = stage_strobe_code;
  assign issue_stage_neighbor = stage_neighbor;
  assign issue_stage_neighbor_page_type = stage_entry.neighbor_page_type;
  assign issue_stage_step = stage_entry.step;

  // The expectation leaves one cycle before the first command can.
  assign issue_expect_valid = issue_state_q == ISSUE_EXPECT;
  assign issue_expect.jid.epoch = issue_epoch_q;
  assign issue_expect.jid.slot = issue_slot_q;
  assign issue_expect.neighbor_preset = stage_neighbor_preset;
  assign issue_expect.strobe_mask = stage_read_mask;

  // A dead issue state gives back the reads that never left. The unsent
  // mask is kept in issue order, so only its count is passed on.
  assign issue_fault_valid = issue_state_illegal;
  assign issue_fault_slot = issue_slot_q;
  assign issue_fault_unsent = issue_unsent_q;

  // ===========================================================================
  // Read command offsets
  // ===========================================================================

  logic signed [SUM_W-1:0] strobe_delta;
  logic signed [SUM_W-1:0] command_sum;
  logic                    command_neighbor;
  rcmd_body_t              command;

  // Strobes step out as -1, +1, -2, +2, -3 and +3 times the step.
  always_comb begin
    unique case (issue_strobe_q)
      3'd1: strobe_delta = -SUM_W'(issue_step_q);
      3'd2: strobe_delta = SUM_W'(issue_step_q);
      3'd3: strobe_delta = -SUM_W'({issue_step_q, 1'b0});
      3'd4: strobe_delta = SUM_W'({issue_step_q, 1'b0});
      3'd5: strobe_delta = -(SUM_W'({issue_step_q, 1'b0}) + SUM_W'(issue_step_q));
      3'd6: strobe_delta = SUM_W'({issue_step_q, 1'b0}) + SUM_W'(issue_step_q);
      default: strobe_delta = '0;
    endcase
  end

  assign command_sum = issue_base_q + strobe_delta;
  assign command_neighbor = issue_neighbor_q && issue_strobe_q == issue_last_strobe_q;

  always_comb begin
    command.addr      = issue_addr_q;
    command.strobe    = issue_strobe_q;
    command.tag.epoch = issue_epoch_q;
    command.tag.slot  = issue_slot_q;
    if (command_neighbor) begin
      command.addr.page      = issue_neighbor_page_q;
      command.addr.page_type = issue_neighbor_page_type_q;
      command.strobe         = NEIGHBOR_STROBE;
      command.offset         = issue_neighbor_offset_q;
    end else if (command_sum > SUM_W'(127)) begin
      command.offset = 8'sd127;
    end else if (command_sum < -SUM_W'(128)) begin
      command.offset = -8'sd128;
    end else begin
      command.offset = command_sum[READ_OFFSET_W-1:0];
    end
  end

  // ===========================================================================
  // Command skid buffer
  // ===========================================================================

  logic       out_valid_q;
  rcmd_body_t out_data_q;
  logic       skid_valid_q;
  rcmd_body_t skid_data_q;

  assign command_ready = !skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_data_q   <= '0;
      skid_valid_q <= 1'b0;
      skid_data_q  <= '0;
    end else if (out_valid_q && m_axis_rcmd_tready) begin
      if (skid_valid_q) begin
        out_data_q   <= skid_data_q;
        skid_valid_q <= 1'b0;
      end else if (command_push) begin
        out_data_q <= command;
      end else begin
        out_valid_q <= 1'b0;
      end
    end else if (!out_valid_q) begin
      if (command_push) begin
        out_valid_q <= 1'b1;
        out_data_q  <= command;
      end
    end else if (command_push) begin
      skid_valid_q <= 1'b1;
      skid_data_q  <= command;
    end
  end

  assign m_axis_rcmd_tvalid = out_valid_q;
  assign m_axis_rcmd_tdata  = RCMD_W'(rcmd_beat(out_data_q));
  assign m_axis_rcmd_tid    = TID_W'(out_data_q.tag);

endmodule

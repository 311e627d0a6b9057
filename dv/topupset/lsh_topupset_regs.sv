// =============================================================================
// lsh_topupset_regs.sv : register block upsets under traffic
// =============================================================================

// Bookkeeping is kept in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
module lsh_topupset_regs
  import lsh_pkg::*;
  import lsh_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_all_tbl_wr_valid,
    input logic regs_retry_commit,
    input logic regs_all_active_bank
);

  // ===========================================================================
  // Upset list
  // ===========================================================================

  localparam int FSM_WRITE = 0;
  localparam int FSM_READ = 1;
  localparam int FSM_ACCESS = 2;
  localparam int FSM_COMMIT = 3;

  localparam logic [15:0] REG_ID_ADDR = 16'h0000;
  localparam logic [15:0] REG_COMMIT_ADDR = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE_ADDR = 16'h0034;
  localparam logic [15:0] REG_ERRLOG_ADDR = 16'h0060;
  localparam logic [15:0] REG_FP_PROFILE_ADDR = 16'h1500;
  localparam logic [31:0] ID_EXPECTED = 32'h4C53_4831;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int NUM_REGS_UPSETS = 16;
  localparam int UPSET_GAP = 1500;
  localparam int START_DELAY = 3000;
  localparam int STATE_WAIT = 64;
  localparam int BANK_POLLS = 2000;
  localparam int BANK_POLL_GAP = 16;
  localparam int END_MARK_JOB = MAX_JOBS - 1;

  // FSM and state bit of each upset, and its transfer: a write goes to
  // IRQ_ENABLE and is read back, or to ID when list_other is set and is
  // refused, and a read is of ERRLOG, or of IRQ_ENABLE when list_other is
  // set. FP_PROFILE window writes leave opcode-1 jobs alone.
  int list_fsm[NUM_REGS_UPSETS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3, 3};
  int list_state[NUM_REGS_UPSETS] = '{1, 2, 3, 4, 0, 3, 4, 1, 1, 2, 1, 0, 1, 0, 1, 0};
  int list_other[NUM_REGS_UPSETS] = '{0, 0, 0, 0, 0, 1, 1, 1, 0, 0, 1, 0, 0, 0, 0, 0};

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  bit active;
  bit transfer_open;
  bit deposit_hit;
  int upsets_done;
  int illegal_cycles;
  int table_writes;
  int commit_pulses;
  int errlog_entries_read;
  int events_dropped;
  logic [31:0] irq_enable_value;

  function automatic void fail(string message);
    errors++;
    $error("regs upset: %s", message);
  endfunction

  function automatic logic [7:0] state_of(int fsm);
    case (fsm)
      FSM_WRITE:  return 8'(u_regs.u_axil.write_state_q);
      FSM_READ:   return 8'(u_regs.u_axil.read_state_q);
      FSM_ACCESS: return 8'(u_regs.u_window.access_state_q);
      default:    return 8'(u_regs.commit_state_q);
    endcase
  endfunction

  // the state with its next higher bit also set, or zero for the idle state
  function automatic logic [7:0] illegal_of(logic [7:0] state, int width);
    logic [7:0] rotated;
    if (state == 8'd1) return '0;
    rotated = (state << 1) | (state >> (width - 1));
    return (state | rotated) & ((8'd1 << width) - 8'd1);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_regs.regs_fsm_illegal) illegal_cycles++;
      if (regs_all_tbl_wr_valid) table_writes++;
      if (regs_retry_commit) commit_pulses++;
      events_dropped += int'(u_regs.u_errlog.event_total) - int'(u_regs.u_errlog.log_added);
    end
  end

  // Entries taken from ERRLOG by any reader
  bit errlog_read_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      errlog_read_open = 1'b0;
    end else begin
      if (tb_lsh_top.s_axil_arvalid && tb_lsh_top.s_axil_arready) begin
        errlog_read_open = {tb_lsh_top.s_axil_araddr[15:2], 2'b00} == REG_ERRLOG_ADDR;
      end
      if (tb_lsh_top.s_axil_rvalid && tb_lsh_top.s_axil_rready && errlog_read_open &&
          tb_lsh_top.s_axil_rdata[31]) begin
        errlog_entries_read++;
      end
    end
  end

  // ===========================================================================
  // Deposit, at a falling edge while the transfer holds the state
  // ===========================================================================

  task automatic deposit(int fsm, int state);
    logic [7:0] wanted;
    logic [7:0] value;
    wanted = 8'd1 << state;
    deposit_hit = 1'b0;
    while (transfer_open && !deposit_hit) begin
      @(negedge clk);
      if (transfer_open && state_of(fsm) == wanted) begin
        case (fsm)
          FSM_WRITE: begin
            value = illegal_of(wanted, 5);
            for (int b = 0; b < 5; b++) u_regs.u_axil.write_state_q[b] = value[b];
          end
          FSM_READ: begin
            value = illegal_of(wanted, 3);
            for (int b = 0; b < 3; b++) u_regs.u_axil.read_state_q[b] = value[b];
          end
          FSM_ACCESS: begin
            value = illegal_of(wanted, 2);
            for (int b = 0; b < 2; b++) u_regs.u_window.access_state_q[b] = value[b];
          end
          default: begin
            value = illegal_of(wanted, 2);
            for (int b = 0; b < 2; b++) u_regs.commit_state_q[b] = value[b];
          end
        endcase
        deposit_hit = 1'b1;
        // the upset module ticks the event off when ERRLOG shows it
        u_topupset.logged_unit.push_back(int'(UNIT_REGS));
        u_topupset.logged_code.push_back(int'(EV_FSM_ILLEGAL));
      end
    end
  endtask

  // ===========================================================================
  // Transfers on the host port, each with its channels on their own delays
  // ===========================================================================

  task automatic write_staggered(input logic [15:0] address, input logic [31:0] data,
                                 input int address_delay, input int data_delay,
                                 input int response_delay, output logic [1:0] response);
    bit address_done;
    bit data_done;
    int waited;
    address_done = 1'b0;
    data_done = 1'b0;
    for (int n = 0; !(address_done && data_done); n++) begin
      if (n == address_delay) begin
        tb_lsh_top.s_axil_awaddr  <= address;
        tb_lsh_top.s_axil_awprot  <= 3'b000;
        tb_lsh_top.s_axil_awvalid <= 1'b1;
      end
      if (n == data_delay) begin
        tb_lsh_top.s_axil_wdata  <= data;
        tb_lsh_top.s_axil_wstrb  <= 4'hF;
        tb_lsh_top.s_axil_wvalid <= 1'b1;
      end
      @(posedge clk);
      if (tb_lsh_top.s_axil_awvalid && tb_lsh_top.s_axil_awready && !address_done) begin
        address_done = 1'b1;
        tb_lsh_top.s_axil_awvalid <= 1'b0;
      end
      if (tb_lsh_top.s_axil_wvalid && tb_lsh_top.s_axil_wready && !data_done) begin
        data_done = 1'b1;
        tb_lsh_top.s_axil_wvalid <= 1'b0;
      end
    end
    waited   = 0;
    response = 2'b11;
    forever begin
      @(posedge clk);
      if (tb_lsh_top.s_axil_bvalid && tb_lsh_top.s_axil_bready) begin
        response = tb_lsh_top.s_axil_bresp;
        break;
      end
      if (tb_lsh_top.s_axil_bvalid) waited++;
      tb_lsh_top.s_axil_bready <= waited >= response_delay;
    end
    tb_lsh_top.s_axil_bready <= 1'b0;
  endtask

  task automatic read_delayed(input logic [15:0] address, input int address_delay,
                              input int response_delay, output logic [31:0] data,
                              output logic [1:0] response);
    int waited;
    repeat (address_delay) @(posedge clk);
    tb_lsh_top.s_axil_araddr  <= address;
    tb_lsh_top.s_axil_arprot  <= 3'b000;
    tb_lsh_top.s_axil_arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (tb_lsh_top.s_axil_arvalid && tb_lsh_top.s_axil_arready) break;
    end
    tb_lsh_top.s_axil_arvalid <= 1'b0;
    waited = 0;
    data = '0;
    response = 2'b11;
    forever begin
      @(posedge clk);
      if (tb_lsh_top.s_axil_rvalid && tb_lsh_top.s_axil_rready) begin
        data = tb_lsh_top.s_axil_rdata;
        response = tb_lsh_top.s_axil_rresp;
        break;
      end
      if (tb_lsh_top.s_axil_rvalid) waited++;
      tb_lsh_top.s_axil_rready <= waited >= response_delay;
    end
    tb_lsh_top.s_axil_rready <= 1'b0;
  endtask

  // No second response may follow the one taken.
  task automatic no_more_responses();
    repeat (8) begin
      @(posedge clk);
      if (tb_lsh_top.s_axil_bvalid || tb_lsh_top.s_axil_rvalid)
        fail($sformatf("a second response at cycle %0d", cycle));
    end
  endtask

  // ===========================================================================
  // One upset with its transfer in hand
  // ===========================================================================

  task automatic run_upset(int k);
    int fsm;
    int state;
    int tables_before;
    int commits_before;
    logic bank_before;
    logic [31:0] value;
    logic [31:0] data;
    logic [1:0] response;
    fsm   = list_fsm[k];
    state = list_state[k];

    // Window writes wait until no job holds the inactive bank, so they land.
    if (fsm == FSM_ACCESS) begin
      int polls;
      polls = 0;
      do begin
        repeat (BANK_POLL_GAP) @(posedge clk);
        tb_lsh_top.axil_read(16'h0014, data, response);
        polls++;
      end while ((regs_all_active_bank ? data[5:0] : data[21:16]) != '0 && polls < BANK_POLLS);
      if (polls == BANK_POLLS) fail("the inactive bank stayed in use");
    end

    tb_lsh_top.axil_acquire();
    tables_before = table_writes;
    commits_before = commit_pulses;
    bank_before = regs_all_active_bank;
    transfer_open = 1'b1;
    fork
      deposit(fsm, state);
    join_none
    case (fsm)
      FSM_WRITE: begin
        value = (k % 2 == 0) ? 32'h9 : 32'h1;
        case (state)
          1:
          write_staggered(list_other[k] ? REG_ID_ADDR : REG_IRQ_ENABLE_ADDR, value, 0, 4, 0,
                          response);
          2:
          write_staggered(list_other[k] ? REG_ID_ADDR : REG_IRQ_ENABLE_ADDR, value, 4, 0, 0,
                          response);
          4:
          write_staggered(list_other[k] ? REG_ID_ADDR : REG_IRQ_ENABLE_ADDR, value, 0, 0, 5,
                          response);
          default:
          write_staggered(list_other[k] ? REG_ID_ADDR : REG_IRQ_ENABLE_ADDR, value, 2, 2, 0,
                          response);
        endcase
        if (response != (list_other[k] ? RESP_SLVERR : RESP_OKAY))
          fail($sformatf("upset %0d: write answered %0d", k, response));
        if (!list_other[k]) irq_enable_value = value;
      end
      FSM_READ: begin
        read_delayed(list_other[k] ? REG_IRQ_ENABLE_ADDR : REG_ERRLOG_ADDR, (state == 0) ? 2 : 0,
                     (state == 2) ? 5 : 0, data, response);
        if (response != RESP_OKAY) fail($sformatf("upset %0d: read answered %0d", k, response));
        if (list_other[k] && data != irq_enable_value)
          fail($sformatf("upset %0d: IRQ_ENABLE read %08h, written %08h", k, data, irq_enable_value
               ));
      end
      FSM_ACCESS: begin
        write_staggered(REG_FP_PROFILE_ADDR + 16'(32 * (k % 8) + 4), 32'h5432_1054, 2 * (1 - state),
                        2 * (1 - state), 0, response);
        if (response != RESP_OKAY)
          fail($sformatf("upset %0d: window write answered %0d", k, response));
      end
      default: begin
        write_staggered(REG_COMMIT_ADDR, 32'h1, 2 * (1 - state), 2 * (1 - state), 0, response);
        if (response != RESP_OKAY) fail($sformatf("upset %0d: COMMIT answered %0d", k, response));
      end
    endcase
    no_more_responses();
    transfer_open = 1'b0;
    tb_lsh_top.axil_busy = 1'b0;

    if (!deposit_hit) fail($sformatf("upset %0d: FSM %0d never held state %0d", k, fsm, state));
    else upsets_done++;
    if (fsm == FSM_ACCESS && table_writes != tables_before + 1)
      fail($sformatf(
           "upset %0d: %0d table writes for one window write", k, table_writes - tables_before));
    if (fsm != FSM_ACCESS && table_writes != tables_before)
      fail($sformatf("upset %0d: a table write without a window write", k));
    if (fsm == FSM_COMMIT && (commit_pulses != commits_before + 1 ||
                              regs_all_active_bank == bank_before))
      fail($sformatf(
           "upset %0d: %0d commit pulses, bank %0d after %0d",
           k,
           commit_pulses - commits_before,
           regs_all_active_bank,
           bank_before
           ));
    if (fsm != FSM_COMMIT && commit_pulses != commits_before)
      fail($sformatf("upset %0d: a commit pulse without a COMMIT", k));

    // every written value reads back
    if (fsm == FSM_WRITE) begin
      tb_lsh_top.axil_read(list_other[k] ? REG_ID_ADDR : REG_IRQ_ENABLE_ADDR, data, response);
      if (data != (list_other[k] ? ID_EXPECTED : irq_enable_value))
        fail($sformatf("upset %0d: read back %08h", k, data));
    end
    $display("%0d: register upset %0d (FSM %0d state %0d) done", cycle, k, fsm, state);
  endtask

  // ===========================================================================
  // Sequence and end checks
  // ===========================================================================

  initial begin
    active = 1'b0;
    transfer_open = 1'b0;
    upsets_done = 0;
    illegal_cycles = 0;
    table_writes = 0;
    commit_pulses = 0;
    errlog_entries_read = 0;
    events_dropped = 0;
    irq_enable_value = 32'h1;
    if ($test$plusargs("regs_upsets")) begin
      active = 1'b1;
      while (desc_tail == 0 || !rst_n) @(posedge clk);
      repeat (START_DELAY) @(posedge clk);
      for (int k = 0; k < NUM_REGS_UPSETS; k++) begin
        run_upset(k);
        repeat (UPSET_GAP) @(posedge clk);
      end
      // IRQ_ENABLE goes back to the setup's value for the closing checks
      tb_lsh_top.host_write(REG_IRQ_ENABLE_ADDR, 32'h1, 0);
      irq_enable_value = 32'h1;
    end
  end

  initial begin
    wait (job_hold[END_MARK_JOB]);
    if (active) begin
      $display("register upsets: %0d of %0d done, %0d illegal cycles, %0d ERRLOG entries read",
               upsets_done, NUM_REGS_UPSETS, illegal_cycles, errlog_entries_read);
      if (upsets_done != NUM_REGS_UPSETS)
        fail($sformatf("%0d register upsets not done", NUM_REGS_UPSETS - upsets_done));
      if (illegal_cycles != upsets_done)
        fail($sformatf("%0d illegal cycles for %0d upsets", illegal_cycles, upsets_done));
      // every counted event was read once or dropped at a full log
      if (errlog_entries_read + events_dropped != int'(u_regs.log_err_count))
        fail($sformatf(
             "%0d entries read and %0d dropped, ERR_COUNT %0d",
             errlog_entries_read,
             events_dropped,
             u_regs.log_err_count
             ));
    end
  end

endmodule

bind lsh_top lsh_topupset_regs u_topupset_regs (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .regs_all_tbl_wr_valid(regs_all_tbl_wr_valid),
    .regs_retry_commit    (regs_retry_commit),
    .regs_all_active_bank (regs_all_active_bank)
);

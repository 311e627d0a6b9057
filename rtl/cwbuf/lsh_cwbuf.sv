// =============================================================================
// lsh_cwbuf.sv : codeword buffer, four banks with row parity
// =============================================================================

module lsh_cwbuf
  import lsh_pkg::*;
#(
    // The engine count of the build may differ from the package constant.
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_ENGINES = lsh_pkg::NUM_ENGINES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    input  logic         assembler_cwbuf_req_valid,
    output logic         cwbuf_assembler_req_ready,
    // Only the slot and row of a read are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsh_buf_req_t assembler_cwbuf_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         assembler_cwbuf_wr_valid,
    // Every request on the write lane is a write, so its write flag is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input lsh_buf_req_t assembler_cwbuf_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         assembler_cwbuf_wr_poison,

    output logic         cwbuf_assembler_rsp_valid,
    output lsh_buf_rsp_t cwbuf_assembler_rsp,

    input  logic         engine_cwbuf_req_valid[NUM_ENGINES],
    output logic         cwbuf_engine_req_ready[NUM_ENGINES],
    input  lsh_buf_req_t engine_cwbuf_req      [NUM_ENGINES],
    output logic         cwbuf_engine_rsp_valid[NUM_ENGINES],
    output lsh_buf_rsp_t cwbuf_engine_rsp      [NUM_ENGINES],

    // The first-pass lane is idle until the block drives it.
    input  logic              bf_cwbuf_req_valid = 1'b0,
    output logic              cwbuf_bf_req_ready,
    input  lsh_buf_req_t      bf_cwbuf_req = '0,
    output logic              cwbuf_bf_rsp_valid,
    output lsh_buf_hard_rsp_t cwbuf_bf_rsp,

    output logic       cwbuf_regs_event_valid,
    output lsh_event_t cwbuf_regs_event
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int NUM_BANKS = 4;
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROWS_PER_BANK = BASE_COLS / NUM_BANKS;
  localparam int BANK_DEPTH = NUM_SLOTS * ROWS_PER_BANK;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PARITY_W = 32;
  localparam int PARITY_SPAN = SENSE_ROW_W / PARITY_W;

  // Port 0 is the assembler read lane, port 1 + e is engine e and the last
  // port is the first-pass lane. Only the ports below FIRST_PORT return whole
  // rows.
  localparam int NUM_PORTS = NUM_ENGINES + 2;
  localparam int FIRST_PORT = NUM_ENGINES + 1;
  localparam int NUM_ROW_PORTS = FIRST_PORT;
  localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [PARITY_W-1:0] parity_t;

  function automatic bank_addr_t bank_address(input logic [SLOT_W-1:0] slot,
                                              input logic [ROW_W-1:0] row);
    return bank_addr_t'(slot) * bank_addr_t'(ROWS_PER_BANK) + (bank_addr_t'(row) >> BANK_W);
  endfunction

  // Bit i of a row falls in parity group i mod PARITY_W. Adjacent bits sit in
  // different groups, so a burst of up to PARITY_W flipped bits is still seen.
  function automatic parity_t row_parity(input logic [SENSE_ROW_W-1:0] data);
    parity_t parity;
    parity = '0;
    for (int span = 0; span < PARITY_SPAN; span++) begin
      parity = parity ^ data[span*PARITY_W+:PARITY_W];
    end
    return parity;
  endfunction

  // ===========================================================================
  // Request lanes
  // ===========================================================================

  logic               port_valid_s0[NUM_PORTS];
  logic  [SLOT_W-1:0] port_slot_s0 [NUM_PORTS];
  logic  [ ROW_W-1:0] port_row_s0  [NUM_PORTS];
  bank_t              port_bank_s0 [NUM_PORTS];
  logic               port_grant_s0[NUM_PORTS];

  assign port_valid_s0[0] = assembler_cwbuf_req_valid;
  assign port_slot_s0[0]  = assembler_cwbuf_req.slot;
  assign port_row_s0[0]   = assembler_cwbuf_req.row;

  // Each engine lane takes its reads into a queue of two entries. A read that
  // finds the queue empty and its bank free is granted at once and returns
  // in three cycles as on the assembler lane, so a codeword load takes no
  // longer than with a plain handshake. The scheduler's dispatch order
  // depends on that load time.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_lane
    lsh_cwbuf_lane u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .client_lane_req_valid(engine_cwbuf_req_valid[engine]),
        .lane_client_req_ready(cwbuf_engine_req_ready[engine]),
        .client_lane_req      (engine_cwbuf_req[engine]),
        .lane_arbiter_valid_s0(port_valid_s0[engine+1]),
        .lane_arbiter_slot_s0 (port_slot_s0[engine+1]),
        .lane_arbiter_row_s0  (port_row_s0[engine+1]),
        .arbiter_lane_grant_s0(port_grant_s0[engine+1])
    );
  end

  // First-pass lane, with the same queue and the lowest bank priority
  lsh_cwbuf_lane u_first_lane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .client_lane_req_valid(bf_cwbuf_req_valid),
      .lane_client_req_ready(cwbuf_bf_req_ready),
      .client_lane_req      (bf_cwbuf_req),
      .lane_arbiter_valid_s0(port_valid_s0[FIRST_PORT]),
      .lane_arbiter_slot_s0 (port_slot_s0[FIRST_PORT]),
      .lane_arbiter_row_s0  (port_row_s0[FIRST_PORT]),
      .arbiter_lane_grant_s0(port_grant_s0[FIRST_PORT])
  );

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_bank_s0[port] = port_row_s0[port][BANK_W-1:0];
    end
  end

  bank_t write_bank_s0;

  assign write_bank_s0 = assembler_cwbuf_wr.row[BANK_W-1:0];

  // ===========================================================================
  // Engine bank holds
  // ===========================================================================

  // Short packets can keep a bank busy on both assembler lanes, so an engine
  // read that has waited ENGINE_HOLD_CYCLES cycles at the head of its lane
  // holds its bank against new assembler rows. The first-pass lane never
  // holds a bank.
  localparam int ENGINE_HOLD_CYCLES = 8;

  logic                  engine_hold_active_s0[NUM_ENGINES];
  bank_t                 engine_hold_bank_s0  [NUM_ENGINES];
  logic                  engine_hold_illegal  [NUM_ENGINES];
  logic  [   SLOT_W-1:0] engine_hold_slot     [NUM_ENGINES];
  logic  [NUM_BANKS-1:0] bank_hold_s0;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_hold
    lsh_cwbuf_hold #(
        .NUM_BANKS  (NUM_BANKS),
        .HOLD_CYCLES(ENGINE_HOLD_CYCLES)
    ) u_hold (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .lane_hold_valid_s0    (port_valid_s0[engine+1]),
        .lane_hold_wait_s0     (port_valid_s0[engine+1] && !port_grant_s0[engine+1]),
        .lane_hold_bank_s0     (port_bank_s0[engine+1]),
        .lane_hold_slot_s0     (port_slot_s0[engine+1]),
        .hold_arbiter_active_s0(engine_hold_active_s0[engine]),
        .hold_arbiter_bank_s0  (engine_hold_bank_s0[engine]),
        .hold_event_illegal    (engine_hold_illegal[engine]),
        .hold_event_slot       (engine_hold_slot[engine])
    );
  end

  always_comb begin
    bank_hold_s0 = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_hold_active_s0[engine]) begin
        bank_hold_s0[engine_hold_bank_s0[engine]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bank arbitration
  // ===========================================================================

  // The write lane always wins its bank, so the assembler never holds a
  // merged row. Ready also answers for the read-lane row while its valid is
  // low, because the assembler keeps a plain write back until the bank is not
  // held.
  logic [ENGINE_IDX_W-1:0] engine_first_q;
  logic [ENGINE_IDX_W-1:0] engine_first_next_s0;
  logic                    engine_conflict_s0;
  logic [   NUM_BANKS-1:0] bank_taken_s0;
  logic [   NUM_BANKS-1:0] bank_engine_s0;

  always_comb begin
    bank_taken_s0 = '0;
    if (assembler_cwbuf_wr_valid) begin
      bank_taken_s0[write_bank_s0] = 1'b1;
    end

    cwbuf_assembler_req_ready = !bank_hold_s0[port_bank_s0[0]]
                                && !(port_valid_s0[0] && bank_taken_s0[port_bank_s0[0]]);
    port_grant_s0[0] = port_valid_s0[0] && cwbuf_assembler_req_ready;
    if (port_grant_s0[0]) begin
      bank_taken_s0[port_bank_s0[0]] = 1'b1;
    end

    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      port_grant_s0[engine+1] = 1'b0;
    end
    bank_engine_s0 = '0;
    engine_conflict_s0 = 1'b0;
    engine_first_next_s0 = engine_first_q;
    for (int pass = 0; pass < 2; pass++) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if ((pass == 0) == (engine >= int'(engine_first_q))) begin
          port_grant_s0[engine+1] = port_valid_s0[engine+1]
                                    && !bank_taken_s0[port_bank_s0[engine+1]];
          if (port_valid_s0[engine+1] && bank_engine_s0[port_bank_s0[engine+1]]
              && !engine_conflict_s0) begin
            engine_conflict_s0   = 1'b1;
            engine_first_next_s0 = ENGINE_IDX_W'(engine);
          end
          if (port_grant_s0[engine+1]) begin
            bank_taken_s0[port_bank_s0[engine+1]]  = 1'b1;
            bank_engine_s0[port_bank_s0[engine+1]] = 1'b1;
          end
        end
      end
    end

    // The first-pass lane takes only a bank that no other lane asked for
    port_grant_s0[FIRST_PORT] = port_valid_s0[FIRST_PORT]
                                && !bank_taken_s0[port_bank_s0[FIRST_PORT]];
  end

  // The engine that lost to another engine goes first next time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_first_q <= '0;
    end else if (engine_conflict_s0) begin
      engine_first_q <= engine_first_next_s0;
    end
  end

  // ===========================================================================
  // Bank commands
  // ===========================================================================

  // Each bank takes its address from one source, the write lane or a port.
  localparam int NUM_SOURCES = NUM_PORTS + 1;
  localparam int SOURCE_W = $clog2(NUM_SOURCES);
  localparam int WRITE_SOURCE = NUM_PORTS;

  typedef logic [SOURCE_W-1:0] source_t;

  logic    bank_en_s0    [NUM_BANKS];
  logic    bank_we_s0    [NUM_BANKS];
  source_t bank_source_s0[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_en_s0[bank]     = 1'b0;
      bank_we_s0[bank]     = 1'b0;
      bank_source_s0[bank] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_grant_s0[port]) begin
        bank_en_s0[port_bank_s0[port]]     = 1'b1;
        bank_source_s0[port_bank_s0[port]] = source_t'(port);
      end
    end
    if (assembler_cwbuf_wr_valid) begin
      bank_en_s0[write_bank_s0]     = 1'b1;
      bank_we_s0[write_bank_s0]     = 1'b1;
      bank_source_s0[write_bank_s0] = source_t'(WRITE_SOURCE);
    end
  end

  logic    bank_en_s1    [NUM_BANKS];
  logic    bank_we_s1    [NUM_BANKS];
  source_t bank_source_s1[NUM_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_en_s1[bank]     <= 1'b0;
        bank_we_s1[bank]     <= 1'b0;
        bank_source_s1[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_en_s1[bank] <= bank_en_s0[bank];
        if (bank_en_s0[bank]) begin
          bank_we_s1[bank]     <= bank_we_s0[bank];
          bank_source_s1[bank] <= bank_source_s0[bank];
        end
      end
    end
  end

  // The slot and row of every source load in every cycle, and the bank
  // addresses are formed behind these registers. The buffer's inputs need
  // hold buffers against its late clock tree, and an enable or an adder ahead
  // of a register would add its delay to theirs.
  logic [SLOT_W-1:0] source_slot_s1[NUM_SOURCES];
  logic [ ROW_W-1:0] source_row_s1 [NUM_SOURCES];

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      source_slot_s1[port] <= port_slot_s0[port];
      source_row_s1[port]  <= port_row_s0[port];
    end
    source_slot_s1[WRITE_SOURCE] <= assembler_cwbuf_wr.slot;
    source_row_s1[WRITE_SOURCE]  <= assembler_cwbuf_wr.row;
  end

  // The source select is decoded against each source, because its code has
  // more values than there are sources.
  bank_addr_t              bank_addr_s1[NUM_BANKS];
  logic       [SLOT_W-1:0] bank_slot_s1[NUM_BANKS];
  logic       [ ROW_W-1:0] bank_row_s1 [NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_slot_s1[bank] = '0;
      bank_row_s1[bank]  = '0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (bank_source_s1[bank] == source_t'(source)) begin
          bank_slot_s1[bank] = source_slot_s1[source];
          bank_row_s1[bank]  = source_row_s1[source];
        end
      end
      bank_addr_s1[bank] = bank_address(bank_slot_s1[bank], bank_row_s1[bank]);
    end
  end

  // Only the write lane writes, so one data register feeds all four banks.
  // It loads in every cycle as the source registers do, and the parity is
  // formed behind it, to keep the row-parity tree off the input paths. A
  // poisoned row is stored with parity bit 0 inverted.
  logic    [SENSE_ROW_W-1:0] write_data_s1;
  logic                      write_poison_s1;
  parity_t                   write_parity_s1;

  always_ff @(posedge clk) begin
    write_data_s1   <= assembler_cwbuf_wr.data;
    write_poison_s1 <= assembler_cwbuf_wr_poison;
  end

  assign write_parity_s1 = row_parity(write_data_s1) ^ parity_t'(write_poison_s1);

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic    [SENSE_ROW_W-1:0] bank_rdata_s2  [NUM_BANKS];
  parity_t                   bank_rparity_s2[NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    lsh_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SENSE_ROW_W)
    ) u_data_ram (
        .clk  (clk),
        .en   (bank_en_s1[bank]),
        .we   (bank_we_s1[bank]),
        .addr (bank_addr_s1[bank]),
        .wdata(write_data_s1),
        .rdata(bank_rdata_s2[bank])
    );

    lsh_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PARITY_W)
    ) u_parity_ram (
        .clk  (clk),
        .en   (bank_en_s1[bank]),
        .we   (bank_we_s1[bank]),
        .addr (bank_addr_s1[bank]),
        .wdata(write_parity_s1),
        .rdata(bank_rparity_s2[bank])
    );
  end

  // ===========================================================================
  // Read tracking
  // ===========================================================================

  logic               port_valid_s1[NUM_PORTS];
  logic               port_valid_s2[NUM_PORTS];
  bank_t              port_bank_s2 [NUM_PORTS];
  logic  [SLOT_W-1:0] port_slot_s2 [NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_valid_s1[port] <= 1'b0;
        port_valid_s2[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_valid_s1[port] <= port_grant_s0[port];
        port_valid_s2[port] <= port_valid_s1[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_valid_s1[port]) begin
        port_bank_s2[port] <= source_row_s1[port][BANK_W-1:0];
        port_slot_s2[port] <= source_slot_s1[port];
      end
    end
  end

  // ===========================================================================
  // Parity check and responses
  // ===========================================================================

  // Each bank checks its own read, and only the error bit goes through the
  // port multiplexer. The row-parity tree then starts at the bank output and
  // not behind the 768-bit multiplexer and its fan-out to every port.
  logic bank_parity_error_s2[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_parity_error_s2[bank] = |(row_parity(bank_rdata_s2[bank]) ^ bank_rparity_s2[bank]);
    end
  end

  // The first-pass lane takes the hard decision of each bin (any strobe bit
  // set), formed at every bank, so its multiplexer and response register are
  // 256 bits wide and not 768.
  logic [Z-1:0] bank_hard_s2[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int z = 0; z < Z; z++) begin
        bank_hard_s2[bank][z] = |bank_rdata_s2[bank][z*BIN_W+:BIN_W];
      end
    end
  end

  logic [SENSE_ROW_W-1:0] port_data_s2        [NUM_ROW_PORTS];
  logic                   port_parity_error_s2[    NUM_PORTS];
  logic [          Z-1:0] first_hard_s2;

  always_comb begin
    for (int port = 0; port < NUM_ROW_PORTS; port++) begin
      port_data_s2[port] = bank_rdata_s2[port_bank_s2[port]];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_parity_error_s2[port] = bank_parity_error_s2[port_bank_s2[port]];
    end
    first_hard_s2 = bank_hard_s2[port_bank_s2[FIRST_PORT]];
  end

  logic                   port_rsp_valid_s3   [    NUM_PORTS];
  logic                   port_parity_error_s3[    NUM_PORTS];
  logic [     SLOT_W-1:0] port_slot_s3        [    NUM_PORTS];
  logic [SENSE_ROW_W-1:0] port_data_s3        [NUM_ROW_PORTS];
  logic [          Z-1:0] first_hard_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_rsp_valid_s3[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_rsp_valid_s3[port] <= port_valid_s2[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_valid_s2[port]) begin
        port_parity_error_s3[port] <= port_parity_error_s2[port];
        port_slot_s3[port]         <= port_slot_s2[port];
      end
    end
    for (int port = 0; port < NUM_ROW_PORTS; port++) begin
      if (port_valid_s2[port]) begin
        port_data_s3[port] <= port_data_s2[port];
      end
    end
    if (port_valid_s2[FIRST_PORT]) begin
      first_hard_s3 <= first_hard_s2;
    end
  end

  assign cwbuf_assembler_rsp_valid = port_rsp_valid_s3[0];
  assign cwbuf_assembler_rsp = '{data: port_data_s3[0], parity_error: port_parity_error_s3[0]};

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      cwbuf_engine_rsp_valid[engine] = port_rsp_valid_s3[engine+1];
      cwbuf_engine_rsp[engine] = '{
          data: port_data_s3[engine+1],
          parity_error: port_parity_error_s3[engine+1]
      };
    end
  end

  assign cwbuf_bf_rsp_valid = port_rsp_valid_s3[FIRST_PORT];
  assign cwbuf_bf_rsp = '{hard: first_hard_s3, parity_error: port_parity_error_s3[FIRST_PORT]};

  // ===========================================================================
  // Events
  // ===========================================================================

  // Events of several sources in one cycle wait here and leave one per
  // cycle, faults of the engine hold FSMs first and then parity errors,
  // lowest port first. A second event of a source that is still waiting is
  // merged into the first.
  localparam int NUM_EVENT_SOURCES = NUM_ENGINES + NUM_PORTS;
  localparam int EVENT_SOURCE_W = $clog2(NUM_EVENT_SOURCES);

  logic                            event_raise_s0    [NUM_EVENT_SOURCES];
  logic       [        SLOT_W-1:0] event_raise_slot  [NUM_EVENT_SOURCES];
  lsh_event_e                      event_raise_code  [NUM_EVENT_SOURCES];
  logic                            event_pending_q   [NUM_EVENT_SOURCES];
  logic       [        SLOT_W-1:0] event_slot_q      [NUM_EVENT_SOURCES];
  logic                            event_pick_valid;
  logic       [EVENT_SOURCE_W-1:0] event_pick_source;
  logic       [        SLOT_W-1:0] event_pick_slot;
  lsh_event_e                      event_pick_code;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      event_raise_s0[engine]   = engine_hold_illegal[engine];
      event_raise_slot[engine] = engine_hold_slot[engine];
      event_raise_code[engine] = EV_FSM_ILLEGAL;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      event_raise_s0[NUM_ENGINES+port]   = port_rsp_valid_s3[port] && port_parity_error_s3[port];
      event_raise_slot[NUM_ENGINES+port] = port_slot_s3[port];
      event_raise_code[NUM_ENGINES+port] = EV_BUF_PARITY;
    end
  end

  always_comb begin
    event_pick_valid  = 1'b0;
    event_pick_source = '0;
    event_pick_slot   = '0;
    event_pick_code   = EV_NONE;
    for (int source = NUM_EVENT_SOURCES - 1; source >= 0; source--) begin
      if (event_pending_q[source]) begin
        event_pick_valid  = 1'b1;
        event_pick_source = EVENT_SOURCE_W'(source);
        event_pick_slot   = event_slot_q[source];
        event_pick_code   = event_raise_code[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
        event_pending_q[source] <= 1'b0;
        event_slot_q[source]    <= '0;
      end
    end else begin
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
        if (event_raise_s0[source]) begin
          event_pending_q[source] <= 1'b1;
          if (!event_pending_q[source] || (event_pick_source == EVENT_SOURCE_W'(source))) begin
            event_slot_q[source] <= event_raise_slot[source];
          end
        end else if (event_pick_valid && (event_pick_source == EVENT_SOURCE_W'(source))) begin
          event_pending_q[source] <= 1'b0;
        end
      end
    end
  end

  logic       [SLOT_W-1:0] event_slot_out_q;
  lsh_event_e              event_code_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwbuf_regs_event_valid <= 1'b0;
      event_slot_out_q       <= '0;
      event_code_out_q       <= EV_NONE;
    end else begin
      cwbuf_regs_event_valid <= event_pick_valid;
      if (event_pick_valid) begin
        event_slot_out_q <= event_pick_slot;
        event_code_out_q <= event_pick_code;
      end
    end
  end

  assign cwbuf_regs_event = '{unit: UNIT_CWBUF, slot: event_slot_out_q, code: event_code_out_q};

endmodule

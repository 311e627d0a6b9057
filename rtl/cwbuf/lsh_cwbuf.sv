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

  // Port 0 is the assembler read lane and port 1 + e is engine e.
  localparam int NUM_PORTS = NUM_ENGINES + 1;
  localparam int PORT_W = $clog2(NUM_PORTS);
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
  // Engine request queues
  // ===========================================================================

  // Each engine lane takes its reads into a queue of two entries, so its
  // ready comes from the queue's own flops and never from the assembler's
  // requests of the same cycle. The head entry goes into the bank arbitration.
  // While the queue is empty, an engine read goes straight into the
  // arbitration and is queued only when it loses its bank. It then returns in
  // three cycles as on the assembler lane, and a codeword load takes no longer
  // than with a plain handshake, because the scheduler's dispatch order
  // depends on the load time.
  localparam int ENGINE_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_W-1:0]  row;
  } queue_entry_t;

  queue_entry_t                          queue_entry_q[NUM_ENGINES] [ENGINE_QUEUE_DEPTH];
  logic         [ENGINE_QUEUE_DEPTH-1:0] queue_valid_q[NUM_ENGINES];
  logic                                  queue_write_q[NUM_ENGINES];
  logic                                  queue_read_q [NUM_ENGINES];
  logic                                  queue_head_s0[NUM_ENGINES];
  logic                                  queue_push_s0[NUM_ENGINES];
  logic                                  queue_pop_s0 [NUM_ENGINES];
  logic                                  port_grant_s0[  NUM_PORTS];

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      cwbuf_engine_req_ready[engine] = !queue_valid_q[engine][queue_write_q[engine]];
      queue_head_s0[engine] = queue_valid_q[engine][queue_read_q[engine]];
    end
  end

  // Queue moves
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      queue_pop_s0[engine]  = queue_head_s0[engine] && port_grant_s0[engine+1];
      queue_push_s0[engine] = engine_cwbuf_req_valid[engine] && cwbuf_engine_req_ready[engine]
                              && (queue_head_s0[engine] || !port_grant_s0[engine+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        queue_valid_q[engine] <= '0;
        queue_write_q[engine] <= 1'b0;
        queue_read_q[engine]  <= 1'b0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (queue_push_s0[engine]) begin
          queue_valid_q[engine][queue_write_q[engine]] <= 1'b1;
          queue_write_q[engine] <= !queue_write_q[engine];
        end
        if (queue_pop_s0[engine]) begin
          queue_valid_q[engine][queue_read_q[engine]] <= 1'b0;
          queue_read_q[engine] <= !queue_read_q[engine];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      for (int entry = 0; entry < ENGINE_QUEUE_DEPTH; entry++) begin
        if (queue_push_s0[engine] && (queue_write_q[engine] == 1'(entry))) begin
          queue_entry_q[engine][entry] <= '{
              slot: engine_cwbuf_req[engine].slot,
              row: engine_cwbuf_req[engine].row
          };
        end
      end
    end
  end

  // ===========================================================================
  // Request lanes
  // ===========================================================================

  logic               port_valid_s0[NUM_PORTS];
  logic  [SLOT_W-1:0] port_slot_s0 [NUM_PORTS];
  logic  [ ROW_W-1:0] port_row_s0  [NUM_PORTS];
  bank_t              port_bank_s0 [NUM_PORTS];

  always_comb begin
    port_valid_s0[0] = assembler_cwbuf_req_valid;
    port_slot_s0[0]  = assembler_cwbuf_req.slot;
    port_row_s0[0]   = assembler_cwbuf_req.row;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (queue_head_s0[engine]) begin
        port_valid_s0[engine+1] = 1'b1;
        port_slot_s0[engine+1]  = queue_entry_q[engine][queue_read_q[engine]].slot;
        port_row_s0[engine+1]   = queue_entry_q[engine][queue_read_q[engine]].row;
      end else begin
        port_valid_s0[engine+1] = engine_cwbuf_req_valid[engine];
        port_slot_s0[engine+1]  = engine_cwbuf_req[engine].slot;
        port_row_s0[engine+1]   = engine_cwbuf_req[engine].row;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_bank_s0[port] = port_row_s0[port][BANK_W-1:0];
    end
  end

  bank_t write_bank_s0;

  assign write_bank_s0 = assembler_cwbuf_wr.row[BANK_W-1:0];

  // ===========================================================================
  // Engine wait tracking
  // ===========================================================================

  // An engine request that has waited ENGINE_HOLD_CYCLES cycles at the head
  // of its queue holds its bank against new assembler rows, because short
  // packets can otherwise keep a bank busy on both assembler lanes. Only flops
  // feed the hold, to keep the engine request out of the assembler's ready
  // path.
  localparam int ENGINE_HOLD_CYCLES = 8;
  localparam int WAIT_COUNT_W = $clog2(ENGINE_HOLD_CYCLES + 1);

  typedef logic [WAIT_COUNT_W-1:0] wait_count_t;

  wait_count_t                 engine_wait_count_q[NUM_ENGINES];
  bank_t                       engine_wait_bank_q [NUM_ENGINES];
  logic        [NUM_BANKS-1:0] bank_hold_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_wait_count_q[engine] <= '0;
        engine_wait_bank_q[engine]  <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (port_valid_s0[engine+1] && !port_grant_s0[engine+1]) begin
          if (engine_wait_count_q[engine] != wait_count_t'(ENGINE_HOLD_CYCLES)) begin
            engine_wait_count_q[engine] <= engine_wait_count_q[engine] + 1'b1;
          end
          engine_wait_bank_q[engine] <= port_bank_s0[engine+1];
        end else begin
          engine_wait_count_q[engine] <= '0;
        end
      end
    end
  end

  always_comb begin
    bank_hold_s0 = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_wait_count_q[engine] == wait_count_t'(ENGINE_HOLD_CYCLES)) begin
        bank_hold_s0[engine_wait_bank_q[engine]] = 1'b1;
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

  bank_addr_t bank_addr_s1[NUM_BANKS];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_addr_s1[bank] =
          bank_address(source_slot_s1[bank_source_s1[bank]], source_row_s1[bank_source_s1[bank]]);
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

  lsh_buf_rsp_t port_rsp_s2[NUM_PORTS];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_rsp_s2[port].data = bank_rdata_s2[port_bank_s2[port]];
      port_rsp_s2[port].parity_error =
          |(row_parity(bank_rdata_s2[port_bank_s2[port]]) ^ bank_rparity_s2[port_bank_s2[port]]);
    end
  end

  logic                      port_rsp_valid_s3[NUM_PORTS];
  lsh_buf_rsp_t              port_rsp_s3      [NUM_PORTS];
  logic         [SLOT_W-1:0] port_slot_s3     [NUM_PORTS];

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
        port_rsp_s3[port]  <= port_rsp_s2[port];
        port_slot_s3[port] <= port_slot_s2[port];
      end
    end
  end

  assign cwbuf_assembler_rsp_valid = port_rsp_valid_s3[0];
  assign cwbuf_assembler_rsp       = port_rsp_s3[0];

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      cwbuf_engine_rsp_valid[engine] = port_rsp_valid_s3[engine+1];
      cwbuf_engine_rsp[engine]       = port_rsp_s3[engine+1];
    end
  end

  // ===========================================================================
  // Parity events
  // ===========================================================================

  // Errors of several ports in one cycle wait here and leave one per cycle,
  // lowest port first. A second error of a port that is still waiting is
  // merged into the first.
  logic              event_pending_q  [NUM_PORTS];
  logic [SLOT_W-1:0] event_slot_q     [NUM_PORTS];
  logic              event_pick_valid;
  logic [PORT_W-1:0] event_pick_port;
  logic [SLOT_W-1:0] event_pick_slot;

  always_comb begin
    event_pick_valid = 1'b0;
    event_pick_port  = '0;
    event_pick_slot  = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (event_pending_q[port]) begin
        event_pick_valid = 1'b1;
        event_pick_port  = PORT_W'(port);
        event_pick_slot  = event_slot_q[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        event_pending_q[port] <= 1'b0;
        event_slot_q[port]    <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_rsp_valid_s3[port] && port_rsp_s3[port].parity_error) begin
          event_pending_q[port] <= 1'b1;
          if (!event_pending_q[port] || (event_pick_port == PORT_W'(port))) begin
            event_slot_q[port] <= port_slot_s3[port];
          end
        end else if (event_pick_valid && (event_pick_port == PORT_W'(port))) begin
          event_pending_q[port] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwbuf_regs_event_valid <= 1'b0;
      cwbuf_regs_event       <= '{unit: UNIT_CWBUF, slot: '0, code: EV_NONE};
    end else begin
      cwbuf_regs_event_valid <= event_pick_valid;
      if (event_pick_valid) begin
        cwbuf_regs_event <= '{unit: UNIT_CWBUF, slot: event_pick_slot, code: EV_BUF_PARITY};
      end
    end
  end

endmodule

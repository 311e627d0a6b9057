// =============================================================================
// lsh_regs_axil.sv : AXI4-Lite write and read channel FSMs
// =============================================================================

module lsh_regs_axil
  import lsh_pkg::*;
#(
    localparam int WORD_W = AXIL_ADDR_W - 2,
    localparam int AXIL_STRB_W = AXIL_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes come from WSTRB, and protection is not checked.
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reads are of whole words.
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Write to the register decode
    output logic                   write_go,
    output logic [     WORD_W-1:0] write_word,
    output logic [AXIL_DATA_W-1:0] write_data,
    output logic [AXIL_STRB_W-1:0] write_strb,
    input  logic                   write_error,

    // Read from the register decode
    output logic                   read_go,
    output logic [     WORD_W-1:0] read_word,
    input  logic [AXIL_DATA_W-1:0] read_data,
    input  logic                   read_error,

    output logic axil_fsm_illegal
);

  // ===========================================================================
  // States
  // ===========================================================================

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [4:0] {
    WR_IDLE = 5'b00001,
    WR_ADDR = 5'b00010,
    WR_DATA = 5'b00100,
    WR_EXEC = 5'b01000,
    WR_RESP = 5'b10000
  } write_state_e;

  typedef enum logic [2:0] {
    RD_IDLE = 3'b001,
    RD_EXEC = 3'b010,
    RD_RESP = 3'b100
  } read_state_e;

  // ===========================================================================
  // Write channel
  // ===========================================================================

  write_state_e                   write_state_q;
  write_state_e                   write_state_next;
  logic                           write_illegal;
  logic                           aw_held_q;
  logic                           w_held_q;
  logic                           b_valid_q;
  logic                           b_error_q;
  logic         [     WORD_W-1:0] aw_word_q;
  logic         [AXIL_DATA_W-1:0] w_data_q;
  logic         [AXIL_STRB_W-1:0] w_strb_q;
  logic                           aw_take;
  logic                           w_take;
  logic                           b_take;
  logic                           aw_held_next;
  logic                           w_held_next;
  logic                           b_valid_next;

  lsh_fsm_check #(
      .WIDTH($bits(write_state_e))
  ) u_write_check (
      .state  (write_state_q),
      .illegal(write_illegal)
  );

  // Gate the readies with the synchronized reset, so that nothing is taken in
  // reset and the port opens in the first cycle after it.
  assign s_axil_awready = rst_n && ((write_state_q == WR_IDLE) || (write_state_q == WR_DATA));
  assign s_axil_wready = rst_n && ((write_state_q == WR_IDLE) || (write_state_q == WR_ADDR));
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_error_q ? RESP_SLVERR : RESP_OKAY;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign write_go = (write_state_q == WR_EXEC);

  // Checkpoint of the write in hand, kept apart from the state register
  assign aw_held_next = (aw_held_q || aw_take) && !write_go;
  assign w_held_next = (w_held_q || w_take) && !write_go;
  assign b_valid_next = (b_valid_q || write_go) && !b_take;

  always_comb begin
    write_state_next = write_state_q;
    unique case (write_state_q)
      WR_IDLE: begin
        if (aw_take && w_take) begin
          write_state_next = WR_EXEC;
        end else if (aw_take) begin
          write_state_next = WR_ADDR;
        end else if (w_take) begin
          write_state_next = WR_DATA;
        end
      end
      WR_ADDR: if (w_take) write_state_next = WR_EXEC;
      WR_DATA: if (aw_take) write_state_next = WR_EXEC;
      WR_EXEC: write_state_next = WR_RESP;
      WR_RESP: if (b_take) write_state_next = WR_IDLE;
      default: write_state_next = WR_IDLE;
    endcase
  end

  // An illegal state takes no handshake and runs no write for a cycle. The
  // state is then rebuilt from the checkpoint, so a write that ran answers
  // with its own response and a write that did not run goes ahead once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WR_IDLE;
    end else if (write_illegal) begin
      if (b_valid_next) begin
        write_state_q <= WR_RESP;
      end else if (aw_held_next && w_held_next) begin
        write_state_q <= WR_EXEC;
      end else if (aw_held_next) begin
        write_state_q <= WR_ADDR;
      end else if (w_held_next) begin
        write_state_q <= WR_DATA;
      end else begin
        write_state_q <= WR_IDLE;
      end
    end else begin
      write_state_q <= write_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      aw_held_q <= aw_held_next;
      w_held_q  <= w_held_next;
      b_valid_q <= b_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_error_q <= 1'b0;
    end else if (write_go) begin
      b_error_q <= write_error;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_word_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign write_word = aw_word_q;
  assign write_data = w_data_q;
  assign write_strb = w_strb_q;

  // ===========================================================================
  // Read channel
  // ===========================================================================

  read_state_e                   read_state_q;
  read_state_e                   read_state_next;
  logic                          read_illegal;
  logic                          ar_held_q;
  logic                          r_valid_q;
  logic                          r_error_q;
  logic        [AXIL_DATA_W-1:0] r_data_q;
  logic        [     WORD_W-1:0] ar_word_q;
  logic                          ar_take;
  logic                          r_take;
  logic                          ar_held_next;
  logic                          r_valid_next;

  lsh_fsm_check #(
      .WIDTH($bits(read_state_e))
  ) u_read_check (
      .state  (read_state_q),
      .illegal(read_illegal)
  );

  assign s_axil_arready = rst_n && (read_state_q == RD_IDLE);
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_error_q ? RESP_SLVERR : RESP_OKAY;

  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take = s_axil_rvalid && s_axil_rready;
  assign read_go = (read_state_q == RD_EXEC);
  assign read_word = ar_word_q;

  // Checkpoint of the read in hand. A read of ERRLOG removes an entry, so it
  // must run once.
  assign ar_held_next = (ar_held_q || ar_take) && !read_go;
  assign r_valid_next = (r_valid_q || read_go) && !r_take;

  always_comb begin
    read_state_next = read_state_q;
    unique case (read_state_q)
      RD_IDLE: if (ar_take) read_state_next = RD_EXEC;
      RD_EXEC: read_state_next = RD_RESP;
      RD_RESP: if (r_take) read_state_next = RD_IDLE;
      default: read_state_next = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= RD_IDLE;
    end else if (read_illegal) begin
      if (r_valid_next) begin
        read_state_q <= RD_RESP;
      end else if (ar_held_next) begin
        read_state_q <= RD_EXEC;
      end else begin
        read_state_q <= RD_IDLE;
      end
    end else begin
      read_state_q <= read_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      ar_held_q <= ar_held_next;
      r_valid_q <= r_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_error_q <= 1'b0;
    end else if (read_go) begin
      r_error_q <= read_error;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_word_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (read_go) begin
      r_data_q <= read_data;
    end
  end

  assign axil_fsm_illegal = write_illegal || read_illegal;

endmodule

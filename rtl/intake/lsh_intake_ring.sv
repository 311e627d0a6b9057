// =============================================================================
// lsh_intake_ring.sv : completion ring indices and interrupt coalescing
// =============================================================================

module lsh_intake_ring
  import lsh_pkg::*;
#(
    localparam int RING_IDX_W = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the base is 32-byte aligned
    input  logic [    ADDR_W-1:0] regs_intake_ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           3:0] regs_intake_ring_size,
    input  logic [RING_IDX_W-1:0] regs_intake_ring_cons,
    input  logic                  regs_intake_ring_clear,
    input  logic [          31:0] regs_intake_coalesce,
    input  logic                  output_intake_ring_advance,
    output logic [RING_IDX_W-1:0] intake_regs_ring_prod,
    output logic                  intake_regs_irq_completion,
    output logic [    ADDR_W-1:0] intake_output_ring_addr,
    output logic                  intake_output_ring_phase,
    output logic                  intake_output_ring_space
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam int RECORD_SHIFT = 5;
  localparam int RING_SIZE_W = 4;
  localparam int PROD_W = (1 << RING_SIZE_W) - 1;
  localparam int COAL_COUNT_W = 8;
  localparam int COAL_TIMER_W = 24;

  logic [COAL_COUNT_W-1:0] coalesce_count;
  logic [COAL_TIMER_W-1:0] coalesce_timer;

  assign coalesce_count = regs_intake_coalesce[COAL_COUNT_W-1:0];
  assign coalesce_timer = regs_intake_coalesce[COAL_COUNT_W+:COAL_TIMER_W];

  // ===========================================================================
  // Producer index, phase and record address
  // ===========================================================================

  logic [           PROD_W-1:0] ring_mask;
  logic [           PROD_W-1:0] prod_q;
  logic [           PROD_W-1:0] prod_next;
  logic                         phase_q;
  logic [ADDR_W-1:RECORD_SHIFT] addr_q;
  logic                         prod_wrap;

  // The largest ring has 2^15 entries, so the top index bit is never set.
  assign ring_mask = PROD_W'((17'd1 << regs_intake_ring_size) - 17'd1);
  assign prod_wrap = (prod_q == ring_mask);
  assign prod_next = (prod_q + 1'b1) & ring_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q  <= '0;
      phase_q <= 1'b1;
      addr_q  <= '0;
    end else if (regs_intake_ring_clear) begin
      prod_q  <= '0;
      phase_q <= 1'b1;
      addr_q  <= regs_intake_ring_base[ADDR_W-1:RECORD_SHIFT];
    end else if (output_intake_ring_advance) begin
      prod_q  <= prod_next;
      phase_q <= prod_wrap ? !phase_q : phase_q;
      addr_q  <= prod_wrap ? regs_intake_ring_base[ADDR_W-1:RECORD_SHIFT] : addr_q + 1'b1;
    end
  end

  assign intake_regs_ring_prod    = RING_IDX_W'(prod_q);
  assign intake_output_ring_addr  = {addr_q, RECORD_SHIFT'(0)};
  assign intake_output_ring_phase = phase_q;
  assign intake_output_ring_space = (RING_IDX_W'(prod_next) != regs_intake_ring_cons);

  // ===========================================================================
  // Completion coalescing
  // ===========================================================================

  logic [COAL_COUNT_W-1:0] pending_q;
  logic [COAL_COUNT_W-1:0] pending_next;
  logic [COAL_COUNT_W-1:0] count_limit;
  logic [COAL_TIMER_W-1:0] elapsed_q;
  logic                    count_fire;
  logic                    timer_fire;
  logic                    irq_fire;
  logic                    irq_completion_q;

  // A COUNT of 0 behaves as 1.
  assign count_limit = (coalesce_count == '0) ? COAL_COUNT_W'(1) : coalesce_count;
  assign pending_next = (pending_q == '1) ? pending_q : pending_q + 1'b1;
  assign count_fire = output_intake_ring_advance && (pending_next >= count_limit);
  assign timer_fire = (pending_q != '0) && (coalesce_timer != '0) && (elapsed_q >= coalesce_timer);
  assign irq_fire = count_fire || timer_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else if (regs_intake_ring_clear || irq_fire) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else if (output_intake_ring_advance || (pending_q != '0)) begin
      if (output_intake_ring_advance) begin
        pending_q <= pending_next;
      end
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_completion_q <= 1'b0;
    end else begin
      irq_completion_q <= irq_fire;
    end
  end

  assign intake_regs_irq_completion = irq_completion_q;

endmodule

// =============================================================================
// lsh_absent_engine_monitor.sv : no activity on an engine left out
// =============================================================================

`timescale 1ns / 1ps

// Models keep their bookkeeping in blocking variables, updated in clock order
/* verilator lint_off BLKSEQ */
module lsh_absent_engine_monitor
  import lsh_tb_pkg::*;
#(
    parameter int ENGINE = 1
) (
    input logic clk,
    input logic checking,

    // scheduler to the engine
    input logic dispatch_valid,
    input logic revoke_valid,

    // engine outputs
    input logic revoke_ack_valid,
    input logic start_valid,
    input logic end_valid,
    input logic result_valid,
    input logic unload_valid,
    input logic buffer_request_valid,
    input logic event_valid,

    // host reads, for the event log
    input logic [15:0] araddr,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic        rvalid,
    input logic        rready
);

  localparam logic [15:0] REG_ERRLOG = 16'h0060;
  localparam int ENGINE_UNIT = 6 + ENGINE;
  localparam int REPORT_LIMIT = 8;
  localparam int NUM_SIGNALS = 9;

  logic [NUM_SIGNALS-1:0] signals;
  int active_cycles[NUM_SIGNALS];
  int reports;
  int errlog_reads;
  int errlog_entries;
  logic [15:0] read_address;

  assign signals = {
    event_valid,
    buffer_request_valid,
    unload_valid,
    result_valid,
    end_valid,
    start_valid,
    revoke_ack_valid,
    revoke_valid,
    dispatch_valid
  };

  initial begin
    reports = 0;
    errlog_reads = 0;
    errlog_entries = 0;
    read_address = '0;
    for (int s = 0; s < NUM_SIGNALS; s++) active_cycles[s] = 0;
  end

  function automatic string signal_name(int index);
    case (index)
      0: return "sched_engine_dispatch_valid";
      1: return "sched_engine_revoke_valid";
      2: return "engine_sched_revoke_ack_valid";
      3: return "engine_sched_start_valid";
      4: return "engine_sched_end_valid";
      5: return "engine_retry_result_valid";
      6: return "engine_output_unload_valid";
      7: return "engine_cwbuf_req_valid";
      default: return "engine_regs_event_valid";
    endcase
  endfunction

  function automatic void fail(string message);
    errors++;
    reports++;
    if (reports <= REPORT_LIMIT) $error("%s", message);
  endfunction

  // Signals to and from the engine

  // An unknown value counts as activity, because the scheduler and the retry
  // sequencer sample these signals for every engine slot.
  always @(posedge clk) begin
    if (checking) begin
      for (int s = 0; s < NUM_SIGNALS; s++) begin
        if (signals[s] !== 1'b0) begin
          active_cycles[s]++;
          fail($sformatf(
               "%0d: absent engine %0d shows %s = %b", cycle, ENGINE, signal_name(s), signals[s]));
        end
      end
    end
  end

  // Event log entries of the engine's unit

  always @(posedge clk) begin
    if (arvalid && arready) read_address = araddr;
    if (rvalid && rready && read_address == REG_ERRLOG) begin
      errlog_reads++;
      if (rdata[31]) errlog_entries++;
      if (rdata[31] && int'(rdata[19:16]) == ENGINE_UNIT)
        fail($sformatf("%0d: event log entry %08h from absent engine %0d", cycle, rdata, ENGINE));
    end
  end

  final begin
    int total;
    total = 0;
    for (int s = 0; s < NUM_SIGNALS; s++) total += active_cycles[s];
    $display("ABSENT engine %0d: %0d active signal cycles, %0d event log reads, %0d entries",
             ENGINE, total, errlog_reads, errlog_entries);
  end

endmodule

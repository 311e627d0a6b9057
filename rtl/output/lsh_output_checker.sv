// =============================================================================
// lsh_output_checker.sv : unload, verdict and record rules of the output unit
// =============================================================================

module lsh_output_checker
  import lsh_pkg::*;
  import lsh_output_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            source_output_unload_valid  [NUM_SOURCES],
    input logic                            output_source_unload_ready  [NUM_SOURCES],
    input logic            [   DATA_W-1:0] source_output_unload_data   [NUM_SOURCES],
    input logic                            source_output_unload_last   [NUM_SOURCES],
    input lsh_unload_hdr_t                 source_output_unload_hdr    [NUM_SOURCES],
    input logic                            source_output_unload_discard[NUM_SOURCES],
    input logic                            output_retry_verdict_valid,
    input lsh_verdict_t                    output_retry_verdict,
    input logic                            retry_output_end_valid,
    input logic                            retry_output_end_ready,
    input lsh_job_end_t                    retry_output_end,
    input logic                            intake_output_reject_valid,
    input logic                            intake_output_reject_ready,
    input lsh_reject_t                     intake_output_reject,
    input logic                            intake_output_ring_space,
    input logic                            output_intake_ring_advance,
    input logic                            output_retry_end_done_valid,
    input logic                            output_regs_busy,
    input logic                            output_regs_count_valid,
    input logic            [NUM_SLOTS-1:0] slot_busy_q,
    input logic                            record_writer_valid,
    input lsh_out_record_t                 record_writer_record
);

  // ===========================================================================
  // Unload stream
  // ===========================================================================

  // Unloads completed and not yet answered, by slot
  logic [NUM_SLOTS-1:0] completed_q;
  logic [NUM_SLOTS-1:0] completed_set;

  for (genvar e = 0; e < NUM_SOURCES; e++) begin : g_source

    logic            [BEAT_W-1:0] beat_q;
    logic                         valid;
    logic                         ready;
    logic            [DATA_W-1:0] data;
    logic                         last;
    lsh_unload_hdr_t              hdr;
    logic                         discard;

    assign valid   = source_output_unload_valid[e];
    assign ready   = output_source_unload_ready[e];
    assign data    = source_output_unload_data[e];
    assign last    = source_output_unload_last[e];
    assign hdr     = source_output_unload_hdr[e];
    assign discard = source_output_unload_discard[e];

    // The previous cycle is kept by hand, because $stable of a wide signal
    // inside a generate loop misfires in one simulator.
    logic                         held_q;
    logic            [DATA_W-1:0] data_q;
    logic                         last_q;
    lsh_unload_hdr_t              hdr_q;

    always_ff @(posedge clk) begin
      data_q <= data;
      last_q <= last;
      hdr_q  <= hdr;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= valid && !ready;
      end
    end

    // A discard restarts the count at column 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (discard) begin
        beat_q <= '0;
      end else if (valid && ready) begin
        beat_q <= last ? '0 : beat_q + 1'b1;
      end
    end

    assign completed_set[e] = valid && ready && last;

    a_unload_quiet :
    assert property (@(posedge clk) !rst_n |-> !ready);

    // A source may withdraw a waiting beat only with a discard
    a_unload_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q && !discard |-> valid && data == data_q && last == last_q && hdr == hdr_q);

    a_unload_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !discard |-> last == (beat_q == BEAT_W'(DATA_BEATS - 1)));

    a_unload_hdr :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ready && beat_q == '0 |-> hdr.dest_addr[BEAT_SHIFT-1:0] == '0);

    a_discard_no_beat :
    assert property (@(posedge clk) disable iff (!rst_n) discard |-> !ready);

    // A completed unload gets its verdict before its job unloads again
    a_completed_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ready && last |-> !completed_q[hdr.jid.slot]);

    c_discard_staged :
    cover property (@(posedge clk) disable iff (!rst_n) discard && beat_q != '0);

    c_discard_then_complete :
    cover property (@(posedge clk) disable iff (!rst_n)
        discard && beat_q != '0 ##[1:$] valid && ready && last);

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic set;
        set = 1'b0;
        for (int e = 0; e < NUM_SOURCES; e++) begin
          set = set || (completed_set[e] && source_output_unload_hdr[e].jid.slot == SLOT_W'(s));
        end
        if (set) begin
          completed_q[s] <= 1'b1;
        end else if (output_retry_verdict_valid && output_retry_verdict.jid.slot == SLOT_W'(s)) begin
          completed_q[s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Verdicts and records
  // ===========================================================================

  a_verdict_for_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid |-> slot_busy_q[output_retry_verdict.jid.slot]);

  // One verdict per completed unload, and none for a discarded one
  a_verdict_for_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid |-> completed_q[output_retry_verdict.jid.slot]);

  a_verdict_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_verdict_valid |-> output_retry_verdict.verdict inside {VERDICT_OK, VERDICT_CRC,
          VERDICT_DMA});

  a_record_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid |-> intake_output_ring_space);

  a_record_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && record_writer_record.slot_valid |->
          !slot_busy_q[record_writer_record.slot]);

  a_record_stalls_within_decodes :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid |-> record_writer_record.data.stalls <= record_writer_record.data.decodes);

  // Records of rejected descriptors carry no decode fields
  a_reject_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && !record_writer_record.slot_valid |->
          record_writer_record.data.iterations == '0 && record_writer_record.data.stage == '0
          && record_writer_record.data.decodes == '0 && record_writer_record.data.stalls == '0
          && !record_writer_record.data.fp_ran && !record_writer_record.data.fp_decoded);

  // A first-pass decode that succeeded ran before it
  a_record_fp_decoded_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_writer_valid && record_writer_record.data.fp_decoded |->
          record_writer_record.data.fp_ran);

  a_record_single_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(retry_output_end_ready && intake_output_reject_ready));

  a_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_output_end_valid && !retry_output_end_ready |=>
          retry_output_end_valid && $stable(
      retry_output_end
  ));

  a_reject_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_output_reject_valid && !intake_output_reject_ready |=>
          intake_output_reject_valid && $stable(
      intake_output_reject
  ));

  a_advance_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_intake_ring_advance |-> output_regs_count_valid);

  a_end_done_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_retry_end_done_valid |-> output_intake_ring_advance);

  a_busy_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_intake_ring_advance |-> output_regs_busy);

endmodule

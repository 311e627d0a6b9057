// =============================================================================
// lsh_sched_rr.sv : round-robin pick over request lines
// =============================================================================

module lsh_sched_rr #(
    parameter  int N = 32,
    localparam int W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic         grant_valid,
    output logic [W-1:0] grant_index
);

  logic [W-1:0] last_q;
  logic [N-1:0] above_last;
  logic [N-1:0] request_above;
  logic [W-1:0] index_above;
  logic [W-1:0] index_any;

  // Requests after the last grant go first.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      above_last[i] = i > int'(last_q);
    end
  end

  assign request_above = request & above_last;

  always_comb begin
    index_above = '0;
    index_any   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (request_above[i]) begin
        index_above = W'(i);
      end
      if (request[i]) begin
        index_any = W'(i);
      end
    end
  end

  assign grant_valid = |request;
  assign grant_index = (|request_above) ? index_above : index_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= W'(N - 1);
    end else if (advance && grant_valid) begin
      last_q <= grant_index;
    end
  end

endmodule

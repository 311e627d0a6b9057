// =============================================================================
// lsh_fsm_check.sv : flags a state register that is not one-hot
// =============================================================================

module lsh_fsm_check #(
    parameter int WIDTH = 4
) (
    input  logic [WIDTH-1:0] state,
    output logic             illegal
);

  logic [WIDTH-1:0] seen_one;
  logic [WIDTH-1:0] seen_two;

  // Set-bit count flags
  assign seen_one[0] = state[0];
  assign seen_two[0] = 1'b0;

  for (genvar i = 1; i < WIDTH; i++) begin : g_bit
    assign seen_one[i] = seen_one[i-1] || state[i];
    assign seen_two[i] = seen_two[i-1] || (seen_one[i-1] && state[i]);
  end

  assign illegal = !seen_one[WIDTH-1] || seen_two[WIDTH-1];

endmodule

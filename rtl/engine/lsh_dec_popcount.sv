// =============================================================================
// lsh_dec_popcount.sv : two-stage population count
// =============================================================================

module lsh_dec_popcount #(
    parameter int WIDTH = lsh_pkg::Z,
    parameter int GROUP = 16,
    localparam int Groups = (WIDTH + GROUP - 1) / GROUP,
    localparam int GroupCountW = $clog2(GROUP + 1),
    localparam int CountW = $clog2(WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             stage1_enable,
    input logic [WIDTH-1:0] bits_in,

    input  logic              stage2_enable,
    output logic [CountW-1:0] count_out
);

  // ===========================================================================
  // Group counts
  // ===========================================================================

  logic [GroupCountW-1:0] group_count  [Groups];
  logic [GroupCountW-1:0] group_count_q[Groups];

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_count[group] = '0;
      for (int bit_index = 0; bit_index < GROUP; bit_index++) begin
        if (group * GROUP + bit_index < WIDTH) begin
          group_count[group] = group_count[group]
              + GroupCountW'(bits_in[(group*GROUP+bit_index)%WIDTH]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= '{default: '0};
    end else if (stage1_enable) begin
      group_count_q <= group_count;
    end
  end

  // ===========================================================================
  // Sum of groups
  // ===========================================================================

  logic [CountW-1:0] total;
  logic [CountW-1:0] total_q;

  always_comb begin
    total = '0;
    for (int group = 0; group < Groups; group++) begin
      total = total + CountW'(group_count_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (stage2_enable) begin
      total_q <= total;
    end
  end

  assign count_out = total_q;

endmodule

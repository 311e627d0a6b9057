// =============================================================================
// lsh_dup_ptrs.sv : duplicated FIFO pointers with count and repair
// =============================================================================

module lsh_dup_ptrs #(
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic              pop,
    output logic [ADDR_W-1:0] wr_ptr,
    output logic [ADDR_W-1:0] rd_ptr,
    output logic [ CNT_W-1:0] count,
    output logic              empty,
    output logic              full,
    output logic              ptr_repaired,
    output logic              ptr_fatal
);

  // Pointers run over two laps of the array, so the distance from the read
  // pointer to the write pointer equals the count, full and empty included.
  localparam int LAP = 2 * DEPTH;
  localparam int PTR_W = $clog2(LAP);
  localparam int DIST_W = PTR_W + 1;
  localparam bit LAP_IS_POW2 = (LAP & (LAP - 1)) == 0;
  localparam logic [DIST_W-1:0] LAP_DIST = DIST_W'(LAP);
  localparam logic [DIST_W-1:0] DEPTH_DIST = DIST_W'(DEPTH);
  localparam logic [PTR_W-1:0] DEPTH_PTR = PTR_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(LAP - 1);
  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);

  // ===========================================================================
  // Pointer arithmetic
  // ===========================================================================

  function automatic logic ptr_in_range(logic [PTR_W-1:0] ptr);
    return LAP_IS_POW2 || (DIST_W'(ptr) < LAP_DIST);
  endfunction

  function automatic logic [DIST_W-1:0] ptr_distance(logic [PTR_W-1:0] wr, logic [PTR_W-1:0] rd);
    logic [DIST_W-1:0] distance;
    distance = DIST_W'(wr) - DIST_W'(rd);
    if (wr < rd) begin
      distance = distance + LAP_DIST;
    end
    return distance;
  endfunction

  function automatic logic ptrs_fit(logic [PTR_W-1:0] wr, logic [PTR_W-1:0] rd,
                                    logic [CNT_W-1:0] occupancy);
    return ptr_in_range(wr) && ptr_in_range(rd) && (DIST_W'(occupancy) <= DEPTH_DIST) &&
        (ptr_distance(wr, rd) == DIST_W'(occupancy));
  endfunction

  function automatic logic [PTR_W-1:0] ptr_increment(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [ADDR_W-1:0] ptr_address(logic [PTR_W-1:0] ptr);
    return (DIST_W'(ptr) >= DEPTH_DIST) ? ADDR_W'(ptr - DEPTH_PTR) : ADDR_W'(ptr);
  endfunction

  // ===========================================================================
  // Copies
  // ===========================================================================

  // Synthesis must keep both copies of each pointer. Their next states are
  // identical, so register merging would otherwise fold them into one flop.
  (* keep *) logic [PTR_W-1:0] wr_ptr_copy_a_q;
  (* keep *) logic [PTR_W-1:0] wr_ptr_copy_b_q;
  (* keep *) logic [PTR_W-1:0] rd_ptr_copy_a_q;
  (* keep *) logic [PTR_W-1:0] rd_ptr_copy_b_q;
  logic [CNT_W-1:0] count_q;

  logic wr_copies_agree;
  logic rd_copies_agree;
  logic fit_wa_ra;
  logic fit_wa_rb;
  logic fit_wb_ra;
  logic fit_wb_rb;
  logic any_fit;
  logic ambiguous;
  logic [DIST_W-1:0] copy_a_distance;
  logic count_repair;
  logic [PTR_W-1:0] wr_ptr_voted;
  logic [PTR_W-1:0] rd_ptr_voted;
  logic [CNT_W-1:0] count_voted;
  logic update_en;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr_next;
  logic [CNT_W-1:0] count_next;

  // ===========================================================================
  // Vote
  // ===========================================================================

  assign wr_copies_agree = wr_ptr_copy_a_q == wr_ptr_copy_b_q;
  assign rd_copies_agree = rd_ptr_copy_a_q == rd_ptr_copy_b_q;

  // Copy pairings against the count
  assign fit_wa_ra = ptrs_fit(wr_ptr_copy_a_q, rd_ptr_copy_a_q, count_q);
  assign fit_wa_rb = ptrs_fit(wr_ptr_copy_a_q, rd_ptr_copy_b_q, count_q);
  assign fit_wb_ra = ptrs_fit(wr_ptr_copy_b_q, rd_ptr_copy_a_q, count_q);
  assign fit_wb_rb = ptrs_fit(wr_ptr_copy_b_q, rd_ptr_copy_b_q, count_q);
  assign any_fit = fit_wa_ra || fit_wa_rb || fit_wb_ra || fit_wb_rb;

  // With both pointers split, two diagonal pairings can fit the same count.
  assign ambiguous = !wr_copies_agree && !rd_copies_agree &&
      ((fit_wa_ra && fit_wb_rb) || (fit_wa_rb && fit_wb_ra));

  // Count repair
  assign copy_a_distance = ptr_distance(wr_ptr_copy_a_q, rd_ptr_copy_a_q);
  assign count_repair = wr_copies_agree && rd_copies_agree && !any_fit && ptr_in_range(
      wr_ptr_copy_a_q
  ) && ptr_in_range(
      rd_ptr_copy_a_q
  ) && (copy_a_distance <= DEPTH_DIST);

  assign ptr_fatal = ambiguous || (!any_fit && !count_repair);
  assign ptr_repaired = !ptr_fatal && (!wr_copies_agree || !rd_copies_agree || count_repair);

  assign wr_ptr_voted = (fit_wa_ra || fit_wa_rb) ? wr_ptr_copy_a_q : wr_ptr_copy_b_q;
  assign rd_ptr_voted = (fit_wa_ra || fit_wb_ra) ? rd_ptr_copy_a_q : rd_ptr_copy_b_q;
  assign count_voted = count_repair ? CNT_W'(copy_a_distance) : count_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Both flags are raised in a fatal cycle so that no transfer takes place.
  assign wr_ptr = ptr_address(wr_ptr_voted);
  assign rd_ptr = ptr_address(rd_ptr_voted);
  assign count = count_voted;
  assign empty = ptr_fatal || (count_voted == '0);
  assign full = ptr_fatal || (count_voted == FULL_COUNT);

  // ===========================================================================
  // Update
  // ===========================================================================

  assign update_en = push || pop || ptr_repaired || ptr_fatal;

  // A fatal mismatch empties the FIFO.
  always_comb begin
    wr_ptr_next = wr_ptr_voted;
    rd_ptr_next = rd_ptr_voted;
    count_next  = count_voted;
    if (push) begin
      wr_ptr_next = ptr_increment(wr_ptr_voted);
    end
    if (pop) begin
      rd_ptr_next = ptr_increment(rd_ptr_voted);
    end
    if (push && !pop) begin
      count_next = count_voted + 1'b1;
    end else if (pop && !push) begin
      count_next = count_voted - 1'b1;
    end
    if (ptr_fatal) begin
      wr_ptr_next = '0;
      rd_ptr_next = '0;
      count_next  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_copy_a_q <= '0;
      wr_ptr_copy_b_q <= '0;
      rd_ptr_copy_a_q <= '0;
      rd_ptr_copy_b_q <= '0;
      count_q         <= '0;
    end else if (update_en) begin
      wr_ptr_copy_a_q <= wr_ptr_next;
      wr_ptr_copy_b_q <= wr_ptr_next;
      rd_ptr_copy_a_q <= rd_ptr_next;
      rd_ptr_copy_b_q <= rd_ptr_next;
      count_q         <= count_next;
    end
  end

endmodule

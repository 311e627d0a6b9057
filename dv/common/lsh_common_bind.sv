// =============================================================================
// lsh_common_bind.sv : binds the checkers of the common cells
// =============================================================================

bind lsh_dup_ptrs lsh_dup_ptrs_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .push           (push),
    .pop            (pop),
    .wr_ptr         (wr_ptr),
    .rd_ptr         (rd_ptr),
    .count          (count),
    .empty          (empty),
    .full           (full),
    .ptr_repaired   (ptr_repaired),
    .ptr_fatal      (ptr_fatal),
    .wr_ptr_copy_a_q(wr_ptr_copy_a_q),
    .wr_ptr_copy_b_q(wr_ptr_copy_b_q),
    .rd_ptr_copy_a_q(rd_ptr_copy_a_q),
    .rd_ptr_copy_b_q(rd_ptr_copy_b_q)
);

bind lsh_fifo_dup lsh_fifo_dup_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_data   (push_data),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_data    (pop_data),
    .count       (count),
    .ptr_repaired(ptr_repaired),
    .ptr_fatal   (ptr_fatal)
);

bind lsh_ram_1rw lsh_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

bind lsh_ram_1r1w lsh_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk  (clk),
    .ren  (ren),
    .raddr(raddr),
    .wen  (wen),
    .waddr(waddr),
    .wdata(wdata)
);

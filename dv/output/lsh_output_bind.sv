// =============================================================================
// lsh_output_bind.sv : output unit checker bindings
// =============================================================================

bind lsh_output lsh_output_checker u_checker (.*);
bind lsh_axi_writer lsh_axi_writer_checker u_checker (.*);
bind lsh_output_fifo lsh_output_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_checker (.*);

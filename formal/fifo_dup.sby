# =============================================================================
# fifo_dup.sby : duplicated-pointer FIFO, order, loss and repair
# =============================================================================

[tasks]
depth4
depth3
depth8

[options]
timeout 900
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -DFORMAL --top lsh_fifo_dup_formal -G DEPTH=4 -G WIDTH=4 lsh_ram_1r1w.sv lsh_dup_ptrs.sv lsh_fifo_dup.sv lsh_fifo_dup_formal.sv
depth8: read_slang -DFORMAL --top lsh_fifo_dup_formal -G DEPTH=8 -G WIDTH=4 lsh_ram_1r1w.sv lsh_dup_ptrs.sv lsh_fifo_dup.sv lsh_fifo_dup_formal.sv
depth3: read_slang -DFORMAL --top lsh_fifo_dup_formal -G DEPTH=3 -G WIDTH=4 lsh_ram_1r1w.sv lsh_dup_ptrs.sv lsh_fifo_dup.sv lsh_fifo_dup_formal.sv
prep -top lsh_fifo_dup_formal
flatten
select -assert-count 1 lsh_fifo_dup_formal/w:u_fifo.u_ptrs.wr_ptr_copy_a_q
abstract -state -enable corrupt_wr_a lsh_fifo_dup_formal/w:u_fifo.u_ptrs.wr_ptr_copy_a_q
select -assert-count 1 lsh_fifo_dup_formal/w:u_fifo.u_ptrs.wr_ptr_copy_b_q
abstract -state -enable corrupt_wr_b lsh_fifo_dup_formal/w:u_fifo.u_ptrs.wr_ptr_copy_b_q
select -assert-count 1 lsh_fifo_dup_formal/w:u_fifo.u_ptrs.rd_ptr_copy_a_q
abstract -state -enable corrupt_rd_a lsh_fifo_dup_formal/w:u_fifo.u_ptrs.rd_ptr_copy_a_q
select -assert-count 1 lsh_fifo_dup_formal/w:u_fifo.u_ptrs.rd_ptr_copy_b_q
abstract -state -enable corrupt_rd_b lsh_fifo_dup_formal/w:u_fifo.u_ptrs.rd_ptr_copy_b_q
select -assert-count 1 lsh_fifo_dup_formal/w:u_fifo.u_ptrs.count_q
abstract -state -enable corrupt_count lsh_fifo_dup_formal/w:u_fifo.u_ptrs.count_q
prep -top lsh_fifo_dup_formal

[files]
rtl/common/lsh_ram_1r1w.sv
rtl/common/lsh_dup_ptrs.sv
rtl/common/lsh_fifo_dup.sv
formal/lsh_fifo_dup_formal.sv

-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/output/output.f
rtl/output/lsh_output_checker.sv
rtl/output/lsh_axi_writer_checker.sv
rtl/output/lsh_output_fifo_checker.sv
dv/output/lsh_output_bind.sv
dv/output/tb_lsh_output_rebuild.sv

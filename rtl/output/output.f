rtl/output/lsh_output_pkg.sv
rtl/output/lsh_output_fifo.sv
rtl/output/lsh_crc32c.sv
rtl/output/lsh_output_stage.sv
rtl/output/lsh_axi_writer.sv
rtl/output/lsh_output_rebuild.sv
rtl/output/lsh_output_records.sv
rtl/output/lsh_output.sv

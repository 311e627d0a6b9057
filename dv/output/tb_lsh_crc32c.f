rtl/common/lsh_pkg.sv
rtl/output/lsh_output_pkg.sv
rtl/output/lsh_crc32c.sv
dv/output/tb_lsh_crc32c.sv

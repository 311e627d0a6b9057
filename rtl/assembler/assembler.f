rtl/assembler/lsh_assembler.sv

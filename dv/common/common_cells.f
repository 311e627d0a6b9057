-f rtl/common/common.f
dv/common/tb_common_cells.sv

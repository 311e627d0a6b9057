-f rtl/common/common.f
rtl/bf/lsh_bf_pkg.sv
rtl/bf/lsh_bf_rotate.sv
rtl/bf/lsh_bf_walk.sv
rtl/bf/lsh_bf_profile.sv
rtl/bf/lsh_bf_datapath.sv
rtl/bf/lsh_bf_decode.sv
rtl/bf/lsh_bf_load.sv
rtl/bf/lsh_bf_unload.sv
rtl/bf/lsh_bf_banks.sv
rtl/bf/lsh_bf.sv

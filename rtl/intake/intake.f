rtl/intake/lsh_intake_ring.sv
rtl/intake/lsh_intake.sv

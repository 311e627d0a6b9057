// =============================================================================
// layout_waivers.vlt : lint waivers of the layout builds
// =============================================================================

`verilator_config

// The shared file list compiles every unit's package, and a unit linted as
// its own top reads only some of their constants
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// At 8 queues (LSH_REDUCED_TOP) the queue field of the descriptor has 3 bits,
// so the descriptor is 126 bits and the top two bits of the 128-bit port and
// of the queue RAM word are never read
lint_off -rule UNUSEDSIGNAL -file "*/lsh_intake.sv" -match "*'s_axis_desc_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/lsh_intake.sv" -match "*'qram_rdata'*"

// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Package constants are shared by every unit, so not every unit reads each one
lint_off -rule UNUSEDPARAM -file "*/lsh_pkg.sv"

// The descriptor and message fields keep the specification's name queue
lint_off -rule SYMRSVDWORD -file "*/lsh_pkg.sv"

// The engine's internal package is shared by its submodules and checkers
lint_off -rule UNUSEDPARAM -file "*/lsh_dec_pkg.sv"

// The synchronized reset also gates the port readies, so no port takes a transfer in reset
lint_off -rule SYNCASYNCNET -file "*/lsh_reset_sync.sv"

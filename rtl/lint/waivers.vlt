`verilator_config

// Package constants are shared by all units, and a file list that builds one
// unit reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/um_pkg.sv"

// The disable iff of each concurrent assertion is counted as a synchronous
// use of the asynchronous reset. No logic uses rst_ni, or the staged reset
// core_rst_n of um_mdp, synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*core_rst_n'*"

// The step package holds the sequence limits that only the testbenches read,
// and a file list that builds one unit reads only some of its constants.
lint_off -rule UNUSEDPARAM -file "*/um_step_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/um_seq_*_pkg.sv"

// The group descriptions and generator state are structs, and each helper
// of the descriptor and sequence packages reads only the fields its group
// kind uses.
lint_off -rule UNUSEDSIGNAL -file "*/um_step_desc_pkg.sv" -match "*Bits of function variable are not used*"
lint_off -rule UNUSEDSIGNAL -file "*/um_seq_*_pkg.sv" -match "*Bits of function variable are not used*"

// Each level of the carry-save tree reads only the level before it, but the
// levels share one array, which Verilator takes for a combinational loop.
lint_off -rule UNOPTFLAT -file "*/um_pe_csa_tree.sv"

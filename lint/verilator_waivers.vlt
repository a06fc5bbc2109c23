`verilator_config

// The unit interfaces are defined together in one interface file
lint_off -rule DECLFILENAME -file "*rtl/flg_lsu_if.sv"

// The package keeps complete encodings and the sizes of units that are not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/flg_pkg.sv"

// The way-predictor hash takes the whole address and folds only the bits above the set index
lint_off -rule UNUSEDSIGNAL -file "*rtl/flg_pkg.sv" -match "*'va'*"

// A flush is defined by the restored tails, so the flushed ROB id is not needed inside the block
lint_off -rule UNUSEDSIGNAL -file "*rtl/flg_lsu.sv" -match "*'flush_rob_id'*"

// Forwarding compares 8-byte words, so the byte offset of the load's address is not used there
lint_off -rule UNUSEDSIGNAL -file "*rtl/flg_lsu_if.sv" -match "*'data_pa'*"

// One always_comb block that computes a request and its handshake together cannot be ordered
// by the simulator. Yosys finds no bit-level combinational loop in the same design (make elab).
lint_off -rule UNOPTFLAT -file "*rtl/flg_lsu_if.sv"
lint_off -rule UNOPTFLAT -file "*rtl/flg_dcache_tags.sv"
lint_off -rule UNOPTFLAT -file "*rtl/flg_sb.sv"

// Signals read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/flg_mshr.sv" -match "*'ack_pending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/flg_dcache.sv" -match "*'probe_hits'*"

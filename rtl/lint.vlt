`verilator_config

// Assertions sample the synchronized reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset net. No flop uses a reset synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/sme_rst_sync.sv" -match "*sync_q*"

// SA table depth of the configuration package, read once the SA side is built.
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*" -match "*SadRows*"

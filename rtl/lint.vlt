`verilator_config

// Assertions sample the synchronized reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset net. No flop uses a reset synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/sme_rst_sync.sv" -match "*sync_q*"

// SA update pipeline. Ops and commands travel as whole records, and each stage or unit reads
// only its own fields: the compute stage leaves the limits, sme_life the answer fields and, a
// stage before compute, all but the kind and length, the limit compares all but the counts, the
// kind and the number, and the write stage the op's inputs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_compute.sv" -match "*'op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_compute.sv" -match "*'command_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/life/sme_life.sv" -match "*'read_op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/life/sme_life.sv" -match "*'command_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/life/sme_life.sv" -match "*'decode_op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_reach.sv" -match "*'op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_reach.sv" -match "*'state_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_update.sv" -match "*'write_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_answer.sv" -match "*'write_op_i'*"

// The window check takes only the bits of T - S above the window position.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sme_seq_check.sv" -match "*'back_low'*"

// The codec's width limit is read only by the codec modules, which the lint of a RAM wrapper
// or FIFO on its own does not elaborate.
lint_off -rule UNUSEDPARAM -file "*rtl/ecc/sme_ecc_pkg.sv" -match "*SecdedMaxWordWidth*"

// The RAM package serves the flat and the grouped wrappers, and the lint of one wrapper on its
// own leaves the other's tile constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/sme_ram_pkg.sv" -match "*"

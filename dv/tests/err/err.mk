# Error injection tests of sme_top, run by the rules of dv/tests/top/top.mk

ERR_TESTS := \
  err_single_bank \
  err_single_other \
  err_double_bank \
  err_delete_modify \
  err_double_stash \
  err_double_action \
  err_slot_clear \
  err_move \
  err_load \
  err_sa_hash \
  err_sa_state \
  err_table_action \
  err_table_counter \
  err_table_descriptor \
  err_table_sad \
  err_table_master \
  err_table_replica \
  err_table_limits \
  err_hot_slot \
  err_counter_hot \
  err_scrub_race \
  err_scrub_measure \
  err_repair_codes \
  err_repair_counter \
  err_repair_modify \
  err_repair_delete \
  err_repair_clear \
  err_repair_big_batch \
  err_repair_free_id \
  err_repair_cleared_delete \
  err_repair_cleared_modify \
  err_repair_abort \
  err_event_merge \
  err_report_burst \
  err_merge_meet \
  err_merge_full \
  err_merge_clear \
  err_merge_raise \
  err_merge_owed \
  err_queue_ecc \
  err_seq_end \
  err_repair_lost_row \
  err_first_report \
  err_scrub_repair \
  err_move_lookups

# test.seed
ERR_RUNS := $(addsuffix .1,$(ERR_TESTS)) err_double_bank.2 err_load.2 err_move_lookups.2

TOP_ARGS_err_seq_end := +max_cycles=100000

TOP_RUNS += $(ERR_RUNS)
TOP46_RUNS += $(ERR_RUNS)

# A limit event into the full queue, and an SA state row going bad between two commits
TOP_RUNS += err_limit_full_merge.1 err_master_window.1

# The simulator runs these too in make test, for the properties Verilator does not evaluate
TOP_SIM_RUNS += err_double_bank.1 err_move.1 err_sa_state.1 err_first_report.1 err_scrub_repair.1
TOP46_SIM_RUNS += err_double_bank.1 err_sa_hash.1

.PHONY: test-err-sim test-err-vl test-err46-sim test-err46-vl
test-err-sim: $(addprefix test-top-sim-,$(ERR_RUNS))
test-err-vl: $(addprefix test-top-vl-,$(ERR_RUNS))
test-err46-sim: $(addprefix test-top46-sim-,$(ERR_RUNS))
test-err46-vl: $(addprefix test-top46-vl-,$(ERR_RUNS))

# The slowest table's scrub pass under full load, as a figure in cycles and ms
.PHONY: test-scrub-measure
test-scrub-measure: test-top-sim-err_scrub_measure.1
	@grep '^FIGURE scrub_pass' $(LOG_DIR)/err_scrub_measure.1_sim.log
	@grep -q '^PASS err_scrub_measure' $(LOG_DIR)/err_scrub_measure.1_sim.log

.PHONY: test-scrub-measure46
test-scrub-measure46: test-top46-sim-err_scrub_measure.1
	@grep '^FIGURE scrub_pass' $(LOG_DIR)/err_scrub_measure.1_gw46_sim.log
	@grep -q '^PASS err_scrub_measure' $(LOG_DIR)/err_scrub_measure.1_gw46_sim.log

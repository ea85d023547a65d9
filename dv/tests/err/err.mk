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
  err_sa_state

# test.seed
ERR_RUNS := $(addsuffix .1,$(ERR_TESTS)) err_double_bank.2 err_load.2

TOP_RUNS += $(ERR_RUNS)

.PHONY: test-err-sim test-err-vl
test-err-sim: $(addprefix test-top-sim-,$(ERR_RUNS))
test-err-vl: $(addprefix test-top-vl-,$(ERR_RUNS))

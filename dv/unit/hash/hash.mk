# Unit test of sme_hash, in the simulator and in Verilator

HASH_FILES := dv/unit/hash/hash.f
HASH_SEED := 1

# Its Verilator runs take seconds, so it compiles unoptimized (test plan, CI time).
test-hash: VERILATOR_TB_FLAGS += -CFLAGS -O0

TEST_TARGETS += test-hash

.PHONY: test-hash
test-hash:
	$(call sim_test,hash_sim,$(HASH_FILES),tb_hash,$(HASH_SEED),+seed=$(HASH_SEED))
	$(call vl_build,$(BUILD_DIR)/hash/vl,$(HASH_FILES),tb_hash)
	$(call vl_test,hash_vl,$(BUILD_DIR)/hash/vl,tb_hash,$(HASH_SEED),+seed=$(HASH_SEED))

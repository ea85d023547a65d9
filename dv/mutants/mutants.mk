# Mutant runs of the units whose own tests pass, rows and results in doc/mutants.rst

MUTANT_UNITS := csr r2p hash tss pri act ins common ecc sad log scrub seq life
MUTANT_TABLE ?= doc/mutants.rst
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 3600

.PHONY: mutants
mutants:
	dv/mutants/run --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --work $(BUILD_DIR)/mutants all

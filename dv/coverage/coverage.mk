# Line and branch coverage of the RTL and the testbench's cover points, from the
# Verilator runs of make test

COVERAGE_FLOOR := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT = dv/coverage/report --runs $(COVERAGE_DIR)/runs --exclusions $(COVERAGE_EXCLUSIONS) \
  --out $(COVERAGE_DIR) --floor $(COVERAGE_FLOOR) --cover-file dv/tb/tb_cover.svh

.PHONY: coverage coverage-report
coverage: test
	$(COVERAGE_REPORT)

# the same judgement of whatever runs are already in place
coverage-report:
	$(COVERAGE_REPORT)

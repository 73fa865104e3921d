# dv/coverage/coverage.mk: make coverage, included by the top Makefile. Runs every test of
# make test (the test builds carry Verilator line, branch and covergroup coverage, see
# dv/coverage/coverage.vlt for what is excluded and why), merges the coverage data of all
# runs and both configurations with verilator_coverage into build/coverage/merged.dat
# (and merged.info, lcov format; a failed run that wrote no data is named and left out, a
# passing run without data fails the target), and prints the per-file table, every cover-point bin
# below its goal (dv/coverage/cover_goals.txt) and the figures; a shortfall fails.

COVERAGE_DIR := $(BUILD)/coverage

.PHONY: coverage
coverage: $(TEST_RUNS)
	@start=$$(date +%s); missing=""; dats=""; \
	for r in $(TEST_RUNS); do \
	  if [ -s $(COVERAGE_DIR)/$$r.dat ]; then dats="$$dats $(COVERAGE_DIR)/$$r.dat"; \
	  elif grep -qs ' FAIL' $(BUILD)/results/$$r.result; then \
	    echo "coverage: $$r failed and wrote no coverage data (left out)"; \
	  else missing="$$missing $$r"; fi; \
	done; \
	if [ -n "$$missing" ]; then echo "coverage: no coverage data of:$$missing"; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  --write-info $(COVERAGE_DIR)/merged.info $$dats && \
	$(PYTHON) dv/coverage/cov_report.py $(COVERAGE_DIR)/merged.dat dv/coverage/cover_goals.txt; \
	rc=$$?; echo "time: coverage-merge $$(( $$(date +%s) - start )) s"; \
	test $$rc -eq 0 -a -z "$$missing"

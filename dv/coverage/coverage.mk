# dv/coverage/coverage.mk: make coverage, included by the top Makefile. Runs every test of
# make test (the test builds carry Verilator line, branch and covergroup coverage, see
# dv/coverage/coverage.vlt for what is excluded and why), merges the coverage data of all
# runs and both configurations with verilator_coverage into build/coverage/merged.dat
# (and merged.info, lcov format; a failed run that wrote no data is named and left out, a
# passing run without data fails the target), and prints the per-file table, every cover-point bin
# below its goal (dv/coverage/cover_goals.txt) and the figures; a shortfall fails.
# make coverage-boot and make coverage-datacenter do the same for the runs of one
# configuration (merged_<config>.dat), for the figures of each: line or branch coverage
# below 90 % fails them; their bins below goal are printed only. The test builds carry the
# coverage (TOP_COVERAGE, CODEC_COVERAGE, XOR_COVERAGE), so these targets run nothing the
# test runs of make test have not run: in CI they merge the data of make test's runs.

COVERAGE_DIR := $(BUILD)/coverage

# $(1): name of the merged database, $(2): the test runs merged into it, $(3): options of
# cov_report.py (--one-config for one configuration's runs: its cover-point bins below goal
# are printed, not gated, since the goals are set over both configurations).
define coverage_merge
@start=$$(date +%s); missing=""; dats=""; \
for r in $(2); do \
  if [ -s $(COVERAGE_DIR)/$$r.dat ]; then dats="$$dats $(COVERAGE_DIR)/$$r.dat"; \
  elif grep -qs ' FAIL' $(BUILD)/results/$$r.result; then \
    echo "coverage: $$r failed and wrote no coverage data (left out)"; \
  else missing="$$missing $$r"; fi; \
done; \
if [ -n "$$missing" ]; then echo "coverage: no coverage data of:$$missing"; fi; \
verilator_coverage --write $(COVERAGE_DIR)/$(1).dat \
  --write-info $(COVERAGE_DIR)/$(1).info $$dats && \
$(PYTHON) dv/coverage/cov_report.py $(3) $(COVERAGE_DIR)/$(1).dat dv/coverage/cover_goals.txt; \
rc=$$?; echo "time: $@-merge $$(( $$(date +%s) - start )) s"; \
test $$rc -eq 0 -a -z "$$missing"
endef

COVERAGE_RUNS_OF = $(call CODEC_RUN_NAMES,$(1)) $(call TOP_RUN_NAMES,$(1))

.PHONY: coverage $(addprefix coverage-,$(CONFIGS))
coverage: $(TEST_RUNS)
	$(call coverage_merge,merged,$(TEST_RUNS))

define coverage_cfg_rule
coverage-$(1): $(call COVERAGE_RUNS_OF,$(1))
	$$(call coverage_merge,merged_$(1),$(call COVERAGE_RUNS_OF,$(1)),--one-config)
endef
$(foreach c,$(CONFIGS),$(eval $(call coverage_cfg_rule,$(c))))

# dv/mutants/mutants.mk: make mutants, included by the top Makefile (run from the
# repository root). The one-line faults of dv/mutants/mutants.tsv (deliberate test bugs),
# each applied to its own copy of the tree under build/mutants/<id>/, built there and run
# against the test of its line; one make target per mutant (mutant-<id>), so make -j runs
# them side by side. Prints "figure: mutants_killed <n> mutants target >= 28" and fails
# below the target. MUTANT_JOBS: Verilator jobs of each mutant build.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_IDS   := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE))
MUTANT_JOBS  ?= 2

.PHONY: mutants print-runs-top_boot print-runs-codec_boot

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@$(PYTHON) dv/mutants/mutate.py summary $(MUTANT_TABLE) $(MUTANT_BUILD)

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@mkdir -p $(MUTANT_BUILD)
	@MUTANT_JOBS=$(MUTANT_JOBS) $(PYTHON) dv/mutants/mutate.py run $(MUTANT_TABLE) $* \
	  $(MUTANT_BUILD)

# The test runs of a bench, for a mutant whose test is not chosen yet ("-").
print-runs-top_boot:
	@echo $(TOP_TESTS_boot)

print-runs-codec_boot:
	@echo $(CODEC_TESTS)

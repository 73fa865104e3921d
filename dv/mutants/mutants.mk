# dv/mutants/mutants.mk: make mutants, included by the top Makefile (run from the
# repository root). The one-line faults of dv/mutants/mutants.tsv (deliberate test bugs),
# each applied to its own copy of the tree under build/mutants/<id>/, built there and run
# against the test of its line; one make target per mutant (mutant-<id>), so make -j runs
# them side by side. mutants-check first checks the table against the tree (a vanished
# line fails it). Every mutant build waits for the unmutated build of the benches, whose
# objects the compiler cache (CCACHE in the top Makefile) then serves to the copies: a
# mutant recompiles the model files its line changes. Verilator's DFG optimizer numbers
# its temporaries across the whole model, so a line that changes its graph changes most
# files (all of them recompile); builds made with -fno-dfg keep the change to the files of
# the line. A mutant of bench proof runs its dv/formal proof on the unmutated tree. Prints
# "figure: mutants_killed <n> mutants" and "figure: mutants_killed_or_proved <n> mutants
# target >= 28" (killed plus proved equivalent) and fails below the target.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_IDS   := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE))
MUTANT_BENCHES := $(BUILD)/top_boot/sim $(BUILD)/codec_boot/obj/Vtb_codec \
                  $(BUILD)/xor_boot/built

.PHONY: mutants mutants-check print-runs-top_boot print-runs-codec_boot print-runs-xor_boot

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@$(PYTHON) dv/mutants/mutate.py summary $(MUTANT_TABLE) $(MUTANT_BUILD)

mutants-check:
	@$(PYTHON) dv/mutants/mutate.py check $(MUTANT_TABLE)

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: mutants-check $(MUTANT_BENCHES)
	@mkdir -p $(MUTANT_BUILD)
	@$(PYTHON) dv/mutants/mutate.py run $(MUTANT_TABLE) $* $(MUTANT_BUILD) $(BUILD)

# The test runs of a bench, for a mutant whose test is not chosen yet ("-").
print-runs-top_boot:
	@echo $(TOP_TESTS_boot)

print-runs-codec_boot:
	@echo $(CODEC_TESTS)

print-runs-xor_boot:
	@echo $(XOR_TESTS)

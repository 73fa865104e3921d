# Idaho-NFC: lint, test and elaboration of the shipped configurations.
#   make lint   Verilator -Wall and slang per configuration, Verible format check, sw check
#   make test   self-checking codec and top-level tests (Verilator), both configurations
#   make elab   Yosys read_slang elaboration check per configuration
#   make formal, make formal-sim   proofs of the small control blocks (dv/formal)
#   make synth, make synth-units, make pnr   ASAP7 flow (syn/syn.mk, outside CI)
# Build products go to build/.

SHELL       := /bin/bash
CONFIGS     := datacenter boot
BUILD       := build
JOBS        ?= 4
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE_FMT ?= verible-verilog-format
PYTHON      ?= python3

SV_SOURCES  := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: all lint test elab ci clean
all: lint test elab
ci: lint test elab formal formal-sim

# --------------------------------------------------------------------------------------
# lint
# --------------------------------------------------------------------------------------
LINT_TARGETS := $(foreach c,$(CONFIGS),lint-verilator-$(c) lint-slang-$(c)) lint-format lint-sw

lint: $(LINT_TARGETS)

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/idn_$*.f --top-module idn_top_$*

lint-slang-%:
	$(SLANG) -f rtl/idn_$*.f --top idn_top_$* -Werror -Wno-unused-but-set-variable -q

lint-format:
	$(VERIBLE_FMT) --flagfile=lint/verible.flags --verify --inplace $(SV_SOURCES)

lint-sw:
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only sw/idn_driver.c

# --------------------------------------------------------------------------------------
# elab
# --------------------------------------------------------------------------------------
elab: $(foreach c,$(CONFIGS),elab-$(c))

elab-%:
	@mkdir -p $(BUILD)
	CONFIG=$* $(YOSYS) -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl

# --------------------------------------------------------------------------------------
# test: the codec bench and the top-level environment add their targets here.
# --------------------------------------------------------------------------------------
include dv/codec/codec.mk
include dv/top.mk
include dv/formal/formal.mk
include syn/syn.mk

TEST_TARGETS := $(foreach c,$(CONFIGS),test-codec-$(c) test-top-$(c))

test:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/*.result
	@status=0; for t in $(TEST_TARGETS); do \
	  $(MAKE) --no-print-directory $$t || status=1; \
	done; \
	$(PYTHON) dv/summarize.py $(BUILD)/results dv/known_failures.txt || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Idaho-NFC: lint, test and elaboration of the shipped configurations.
#   make lint   Verilator -Wall and slang per configuration, Verible format check, sw check
#   make test   self-checking codec and top-level tests (Verilator), both configurations
#   make elab   Yosys read_slang elaboration check per configuration (in four parts)
#   make coverage   line, branch and cover-point coverage of the test runs (dv/coverage)
#   make formal, make formal-sim   proofs of the small control blocks (dv/formal)
#   make mutants    one-line RTL faults against their tests (dv/mutants)
#   make synth, make synth-units, make pnr   ASAP7 flow (syn/syn.mk, outside CI)
#   make regs   regenerate the register-map outputs from rtl/regs/idn_regs.rdl (outside CI)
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

# Compiler cache of the Verilator model builds (ccache; .ci/run installs it). Paths are
# taken relative to the tree, so a mutant's copy of the tree (make mutants) reuses every
# object of the test builds that its one changed line leaves alone. Without ccache the
# builds run uncached.
CCACHE           ?= $(shell command -v ccache)
CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR   := $(CURDIR)
CCACHE_NOHASHDIR := 1
export CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR
CCACHE_VARS       = $(if $(CCACHE),OBJCACHE=$(CCACHE))

# $(call timed,<command>): runs the command, then prints "time: <target> <s> s"; keeps the
# command's exit status.
timed = t0=$$(date +%s); $(1); rc=$$?; \
        echo "time: $@ $$(( $$(date +%s) - t0 )) s"; exit $$rc

.PHONY: all lint test elab ci clean regs
all: lint test elab
# The CI command (.ci/run). The datacenter top-level model, the longest build, comes first,
# then the boot one, so make -j starts them before the short targets. The coverage targets
# merge the coverage data of the runs of make test (coverage builds): coverage-<config>
# gates line and branch coverage of each configuration, coverage the cover-point goals over
# both; make mutants applies each one-line fault of dv/mutants/mutants.tsv to its own copy
# and fails below its target.
ci: $(BUILD)/top_datacenter/sim $(BUILD)/top_boot/sim lint test elab formal formal-sim \
    coverage-boot coverage-datacenter coverage mutants

# --------------------------------------------------------------------------------------
# lint
# --------------------------------------------------------------------------------------
LINT_TARGETS := $(foreach c,$(CONFIGS),lint-verilator-$(c) lint-slang-$(c)) lint-format lint-sw
# The XOR parity unit is not yet in the top: it is linted and elaborated alone through
# lint/idn_elab_units.sv with the top's types (lint/idn_xor_unit.f lists the cells it uses).
XOR_UNIT_F   := -f lint/idn_xor_unit.f -f rtl/xor/idn_xor.f
xor_cfg       = CFG_$(shell echo $(1) | tr a-z A-Z)
LINT_TARGETS += $(foreach c,$(CONFIGS),lint-verilator-xor-$(c) lint-slang-xor-$(c))

# The top-level bench (dv/top) on each configuration's file list, with the RTL's waivers and
# the bench's own (lint/tb.vlt).
LINT_TARGETS += $(foreach c,$(CONFIGS),lint-tb-$(c))
# Common cells that no configuration's top instantiates (so they are not in its file list):
# each linted alone with its default parameters.
LINT_SPARE_CELLS := idn_clk_gate idn_credit_cnt idn_wrr_arb idn_pulse_sync:idn_sync
LINT_TARGETS += lint-verilator-cells

# The synthesis wrappers of syn/units, each on both configurations' file lists: every port of
# the wrapped unit connected (an unconnected input would change the logic that is timed).
LINT_SYN_UNITS := frontend die_sched phy_adapter chan_seq dma codec bufmgr regfile bch_encsyn \
                  kes_ibm chien corr
LINT_TARGETS += $(foreach c,$(CONFIGS),lint-syn-units-$(c))

lint: $(LINT_TARGETS)

lint-syn-units-%:
	@$(call timed,for u in $(LINT_SYN_UNITS); do \
	  $(SLANG) -D SYNTHESIS -D IDN_UNIT_CFG=CFG_$(shell echo $* | tr a-z A-Z) -f rtl/idn_$*.f \
	    syn/units/idn_unit_pkg.sv syn/units/idn_unit_$$u.sv --top idn_unit_$$u -Werror \
	    -Wno-unused-but-set-variable -q || exit 1; done)

lint-tb-%:
	@$(call timed,$(VERILATOR) --lint-only -Wall --timing --assert lint/verilator.vlt lint/tb.vlt \
	  -f rtl/idn_$*.f $(TOP_DV_SRCS) -I$(TOP_DV_DIR) $(if $(filter boot,$*),+define+IDN_DV_BOOT) \
	  --top-module idn_tb_top)

# <cell>[:<cell it instantiates>...]
lint-verilator-cells:
	@$(call timed,for c in $(LINT_SPARE_CELLS); do top=$${c%%:*}; \
	  files=$$(echo $$c | tr ':' ' ' | sed 's#[a-z0-9_]*#rtl/common/&.sv#g'); \
	  $(VERILATOR) --lint-only -Wall lint/verilator.vlt rtl/pkg/idn_cfg_pkg.sv $$files \
	    --top-module $$top || exit 1; done)

lint-verilator-%:
	@$(call timed,$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f rtl/idn_$*.f \
	  --top-module idn_top_$*)

lint-slang-%:
	@$(call timed,$(SLANG) -f rtl/idn_$*.f --top idn_top_$* -Werror \
	  -Wno-unused-but-set-variable -q)

lint-verilator-xor-%:
	@$(call timed,$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(XOR_UNIT_F) \
	  +define+IDN_ELAB_CFG=$(call xor_cfg,$*) +define+IDN_ELAB_UNIT_XOR \
	  lint/idn_elab_units.sv --top-module idn_elab_units)

lint-slang-xor-%:
	@$(call timed,$(SLANG) $(XOR_UNIT_F) -DIDN_ELAB_CFG=$(call xor_cfg,$*) \
	  -DIDN_ELAB_UNIT_XOR lint/idn_elab_units.sv --top idn_elab_units -Werror \
	  -Wno-unused-but-set-variable -Wno-unconnected-input-port -Wno-unconnected-output-port -q)

lint-format:
	@$(call timed,$(VERIBLE_FMT) --flagfile=lint/verible.flags --verify --inplace \
	  $(SV_SOURCES))

# The driver builds as C99 and as C11, on the host and, freestanding, for the three
# architectures whose barriers idn_driver.h gives (clang's targets; a missing clang fails).
SW_CLANG   ?= $(firstword $(shell command -v clang-14 clang 2>/dev/null))
SW_TARGETS := aarch64-linux-gnu riscv64-linux-gnu x86_64-linux-gnu
SW_WARN    := -pedantic -Wall -Wextra -Werror
lint-sw:
	@$(call timed,for std in c99 c11; do \
	  gcc -std=$$std $(SW_WARN) -fsyntax-only sw/idn_driver.c || exit 1; \
	  test -n "$(SW_CLANG)" || { echo "lint-sw: clang not found"; exit 1; }; \
	  for t in $(SW_TARGETS); do \
	    $(SW_CLANG) --target=$$t -ffreestanding -std=$$std $(SW_WARN) -fsyntax-only \
	      sw/idn_driver.c || exit 1; \
	  done; \
	done)

# --------------------------------------------------------------------------------------
# regs: rtl/regs/gen_regs.py writes the C header, the register chapter's map, the IP-XACT
# description and the register test's constant table; its PyPI packages live in a venv.
# --------------------------------------------------------------------------------------
RDL_VENV := $(BUILD)/venv-rdl
RDL_PKGS := systemrdl-compiler peakrdl peakrdl-cheader peakrdl-ipxact

$(RDL_VENV)/bin/peakrdl:
	$(PYTHON) -m venv $(RDL_VENV)
	$(RDL_VENV)/bin/pip install --quiet $(RDL_PKGS)

regs: $(RDL_VENV)/bin/peakrdl
	@$(call timed,$(RDL_VENV)/bin/python rtl/regs/gen_regs.py)

# --------------------------------------------------------------------------------------
# elab
# --------------------------------------------------------------------------------------
# Four parts per configuration, side by side (syn/elab.tcl): the top with the per-lane codec
# units as shells, and each of those units once.
ELAB_PARTS := top encsyn chien kes
ELAB_RUNS  := $(foreach c,$(CONFIGS),$(foreach p,$(ELAB_PARTS),elab-$(c)-$(p)))

.PHONY: $(ELAB_RUNS) $(addprefix elab-,$(CONFIGS))
elab: $(ELAB_RUNS)

$(foreach c,$(CONFIGS),$(eval elab-$(c): $(addprefix elab-$(c)-,$(ELAB_PARTS))))

# The XOR parity unit alone (see lint above), with the checks of syn/elab.tcl.
ELAB_XOR_RUNS := $(foreach c,$(CONFIGS),elab-$(c)-xor)
.PHONY: $(ELAB_XOR_RUNS)
elab: $(ELAB_XOR_RUNS)
$(foreach c,$(CONFIGS),$(eval elab-$(c): elab-$(c)-xor))

$(ELAB_XOR_RUNS): elab-%-xor:
	@mkdir -p $(BUILD)
	@$(call timed,$(YOSYS) -q -l $(BUILD)/elab_$*_xor.log -p "read_slang -D SYNTHESIS \
	  --keep-hierarchy --max-constexpr-steps 1000000000 $(XOR_UNIT_F) \
	  -D IDN_ELAB_CFG=$(call xor_cfg,$*) -D IDN_ELAB_UNIT_XOR -Wno-unconnected-input-port \
	  -Wno-unconnected-output-port lint/idn_elab_units.sv --top idn_elab_units; \
	  hierarchy -check -top idn_elab_units; select -assert-min 1 idn_xor*; \
	  select -assert-none p:*; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert; stat -top idn_elab_units")

$(ELAB_RUNS): elab-%:
	@mkdir -p $(BUILD)
	@$(call timed,CONFIG=$(word 1,$(subst -, ,$*)) PART=$(word 2,$(subst -, ,$*)) \
	  $(YOSYS) -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl)

# --------------------------------------------------------------------------------------
# test: the codec bench and the top-level environment add their targets here.
# --------------------------------------------------------------------------------------
include dv/codec/codec.mk
include dv/top.mk
include dv/formal/formal.mk
# Every test run is its own make target (see dv/codec/codec.mk and dv/top.mk), so make -j
# runs them side by side; make test judges exactly these runs. make -j starts the runs of a
# build in this order once the build is done: the longest runs (datacenter, longest first
# as measured on a loaded machine: order_insert_event about 2,500 s, flush_results and
# flush_decode_phases about 1,700 s each, t_clr_ar and the credit tests about 1,200 s)
# come first, so that the short ones run beside them, not after them.
TEST_RUNS_LONG := $(addprefix top-datacenter-,order_insert_event flush_results \
  flush_decode_phases t_clr_ar credit_late_flush credit_lost_flush suspend_near_timeout \
  cache_program fig_program_2plane ctrl_ecc_copies ctrl_ecc fig_read_2plane cache_wait \
  rb_fault faults_axi_no_response_read cache_late axi_timeout suspend_latency \
  order_chain_collide random hol suspend_race)
TEST_RUNS_ALL  := $(call CODEC_RUN_NAMES,$(CONFIGS)) $(call TOP_RUN_NAMES,$(CONFIGS)) \
                  $(call top_macro_names,$(CONFIGS))
TEST_RUNS := $(filter-out $(filter-out $(TEST_RUNS_ALL),$(TEST_RUNS_LONG)),$(TEST_RUNS_LONG)) \
             $(filter-out $(TEST_RUNS_LONG),$(TEST_RUNS_ALL))

test: $(TEST_RUNS)
	@$(PYTHON) dv/summarize.py $(BUILD)/results dv/known_failures.txt $(TEST_RUNS)

include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include syn/syn.mk

clean:
	rm -rf $(BUILD)

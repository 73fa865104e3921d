# dv/xor/xor.mk: the XOR unit bench (dv/xor), included by dv/top.mk (run from the repository
# root). Its runs are part of make test through TOP_RUN_NAMES.
#   make xor-<config>-<test>   one test on XOR_SEED (the tests of XOR_RANDOM_TESTS also as
#                              <test>-s<seed> on every seed of XOR_RANDOM_SEEDS)
#   make test-xor-<config>     every XOR run of the configuration, summarized
# The bench is written from the unit's specification (the XOR parity chapter) and builds against
# the unit's RTL in $(XOR_RTL_ROOT)/rtl/xor with the shared packages, includes and common
# cells of $(XOR_RTL_ROOT) (the tree itself unless given). A build that fails (the RTL is
# missing or does not compile) writes FAIL results for every run of the configuration, with
# the reason in the run's log. The builds carry line and branch coverage like the other
# benches; each run writes build/coverage/xor-<config>-<run>.dat for make coverage.

XOR_RTL_ROOT     ?= .
XOR_BUILD        ?= $(BUILD)
XOR_SEED         ?= 1
XOR_TESTS        := stripes rebuild errors reset
XOR_RANDOM_TESTS ?= stripes rebuild
XOR_RANDOM_SEEDS ?= 7 13
XOR_JOBS         ?= $(if $(JOBS),$(JOBS),2)
XOR_OPT          ?= -O1
XOR_COVERAGE     ?= --coverage-line dv/coverage/coverage.vlt
XOR_ARGS         ?=

XOR_RTL_FILES = $(sort $(wildcard $(XOR_RTL_ROOT)/rtl/pkg/*.sv)) \
                $(sort $(wildcard $(XOR_RTL_ROOT)/rtl/common/*.sv)) \
                $(sort $(wildcard $(XOR_RTL_ROOT)/rtl/xor/*.sv))
XOR_TB_FILES  := dv/top/idn_dv_cfg_pkg.sv dv/xor/xor_tb_pkg.sv dv/xor/xor_if.sv dv/xor/tb_xor.sv
XOR_TB_DEPS   := $(wildcard dv/xor/*.sv dv/xor/*.svh) dv/top/idn_dv_cfg_pkg.sv
XOR_VFLAGS     = --cc --exe --main --timing --assert $(XOR_COVERAGE) --timescale 1ns/100ps \
                 --x-assign unique --x-initial unique -j $(XOR_JOBS) --top-module tb_xor \
                 -I$(XOR_RTL_ROOT)/rtl/include -I$(XOR_RTL_ROOT)/rtl/xor -Idv/xor

xor_runs = $(XOR_TESTS) $(foreach t,$(XOR_RANDOM_TESTS),$(addprefix $(t)-s,$(XOR_RANDOM_SEEDS)))
XOR_RUN_NAMES = $(foreach c,$(1),$(addprefix xor-$(c)-,$(xor_runs)))

.PHONY: $(call XOR_RUN_NAMES,$(CONFIGS)) $(addprefix test-xor-,$(CONFIGS))
.PRECIOUS: $(XOR_BUILD)/xor_%/built

# Builds the simulator, or records why it could not be built (no simulator then).
$(XOR_BUILD)/xor_%/built: $(XOR_TB_DEPS) $(XOR_RTL_FILES) dv/xor/xor.mk
	@mkdir -p $(XOR_BUILD)/xor_$*; rm -f $(XOR_BUILD)/xor_$*/sim
	@start=$$(date +%s); log=$(XOR_BUILD)/xor_$*/build.log; \
	if [ ! -f $(XOR_RTL_ROOT)/rtl/xor/idn_xor.sv ]; then \
	  echo "xor: $(XOR_RTL_ROOT)/rtl/xor/idn_xor.sv is missing" | tee $$log; \
	elif $(VERILATOR) $(XOR_VFLAGS) $(if $(filter boot,$*),-DIDN_DV_BOOT) \
	    --Mdir $(XOR_BUILD)/xor_$*/obj $(XOR_RTL_FILES) $(XOR_TB_FILES) > $$log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(XOR_BUILD)/xor_$*/obj -f Vtb_xor.mk \
	    OPT_FAST="$(XOR_OPT)" OPT_SLOW="$(XOR_OPT)" OPT_GLOBAL="$(XOR_OPT)" $(CCACHE_VARS) \
	    >> $$log 2>&1; then \
	  cp $(XOR_BUILD)/xor_$*/obj/Vtb_xor $(XOR_BUILD)/xor_$*/sim; \
	else tail -30 $$log; echo "xor: $* build FAILED ($$log)"; fi; \
	echo "time: build xor_$* $$(( $$(date +%s) - start )) s"; touch $@

# $(1): configuration, $(2): run name (<test> or <test>-s<seed>).
define xor_run
mkdir -p $(XOR_BUILD)/results $(XOR_BUILD)/coverage; \
run=$(2); test=$${run%-s[0-9]*}; seed=$(XOR_SEED); \
if [ "$$test" != "$$run" ]; then seed=$${run##*-s}; fi; \
sim=$(XOR_BUILD)/xor_$(1)/sim; log=$(XOR_BUILD)/xor_$(1)/$$run.log; \
res=$(XOR_BUILD)/results/xor-$(1)-$$run.result; rm -f $$res; start=$$(date +%s); \
rm -f $(XOR_BUILD)/coverage/xor-$(1)-$$run.dat; \
if [ ! -x $$sim ]; then \
  cp $(XOR_BUILD)/xor_$(1)/build.log $$log; verdict=FAIL; \
elif $$sim +TEST=$$test +verilator+rand+reset+2 +verilator+seed+$$seed $(XOR_ARGS) \
    +verilator+coverage+file+$(XOR_BUILD)/coverage/xor-$(1)-$$run.dat \
    > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then verdict=PASS; else verdict=FAIL; fi; \
echo "xor-$(1)-$$run $$verdict" > $$res; \
echo "$$verdict xor-$(1) $$run (seed $$seed, $$(( $$(date +%s) - start )) s, $$log)"; \
if [ $$verdict = FAIL ]; then grep -m 5 -E 'ERROR|Error|missing|FAILED' $$log | sed 's/^/    /'; fi
endef

define xor_cfg_rules
$(XOR_BUILD)/results/xor-$(1)-%.result: $(XOR_BUILD)/xor_$(1)/built
	@$$(call xor_run,$(1),$$*)

$(call XOR_RUN_NAMES,$(1)): xor-$(1)-%: $(XOR_BUILD)/results/xor-$(1)-%.result

test-xor-$(1): $(call XOR_RUN_NAMES,$(1))
	@$(PYTHON) dv/summarize.py $(XOR_BUILD)/results dv/known_failures.txt $(call XOR_RUN_NAMES,$(1))
endef
$(foreach c,$(CONFIGS),$(eval $(call xor_cfg_rules,$(c))))

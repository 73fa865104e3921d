# dv/codec/codec.mk: codec testbench targets, included by the top Makefile (run from the
# repository root).
#   make test-codec-datacenter   build with Verilator and run every codec test, datacenter
#   make test-codec-boot         the same for the boot configuration
#   make codec-<config>-<test>   one test (one make target per test, so make -j runs them
#                                side by side on the one build of the configuration)
#   make gen-codec-vectors       regenerate dv/tests/cases/codec_*.hex (needs galois)
# Verilator writes the C++ model, then a sub-make compiles it in the jobs of the calling
# make (its -j), at CODEC_OPT. A test fails on any mismatch, assertion, watchdog or missing
# file; every test runs, each prints its wall time and writes
# build/results/codec-<config>-<test>.result ("codec-<config>-<test> PASS|FAIL") and its
# galois and figure lines and its error lines to codec-<config>-<test>.log (for
# dv/summarize.py: the figures of dv/figures.txt, the error lines of known failures);
# test-codec-<config> fails if any test failed or a declared figure is missing or missed. The builds carry line and branch coverage; each run writes
# build/coverage/codec-<config>-<test>.dat for make coverage.

CODEC_VERILATOR ?= verilator
CODEC_PYTHON    ?= $(if $(PYTHON),$(PYTHON),python3)
CODEC_BUILD_JOBS ?= $(if $(JOBS),$(JOBS),2)
CODEC_SEED      ?= 7
CODEC_TESTS     ?= galois t_switch beyond_t erased stress reset latency throughput overlap \
                   failed_slot cluster galois_other_t
# Receive-stream pairing, flush and load (codec_rx_driver): new in this tree.
CODEC_TESTS     += flush_phases discard pair_mismatch stream_overlap clean_loaded t_switch_busy
CODEC_BUILD     ?= $(if $(BUILD),$(BUILD),build)
CODEC_EXTRA_VFLAGS ?=
# C++ optimization of the model (Verilator's default is -Os).
CODEC_OPT       ?= -O1

# Design files: the codec unit and what it uses, taken from the boot file list (the same
# files in both configurations): the packages, the common cells and rtl/codec, in the list's
# order (packages first).
CODEC_RTL_FILES ?= $(filter rtl/pkg/% rtl/common/% rtl/codec/%,$(shell sed -e '/^+incdir+/d' \
                     -e '/^-/d' rtl/idn_boot.f))
CODEC_RTL_TOP   ?= rtl/codec/idn_codec.sv
CODEC_TB_FILES  := dv/codec/codec_tb_pkg.sv dv/codec/codec_if.sv dv/codec/codec_hs_checker.sv \
                   dv/codec/tb_codec.sv
CODEC_TB_DEPS   := $(wildcard dv/codec/*.sv)
CODEC_VECTORS_datacenter := $(foreach t,4 17 40 72,dv/tests/cases/codec_datacenter_t$(t).hex)
CODEC_VECTORS_boot       := $(foreach t,4 8,dv/tests/cases/codec_boot_t$(t).hex)

# Verilator's default warnings stay fatal, for the design and the bench alike (no waiver).
# Line and branch coverage of the RTL for make coverage (dv/coverage/coverage.vlt).
CODEC_COVERAGE ?= --coverage-line dv/coverage/coverage.vlt
# C++ compile units of the model (Verilator's default is its -j: a few giant units).
CODEC_GROUPS   ?= 8
CODEC_VFLAGS := --cc --exe --main --timing --assert $(CODEC_COVERAGE) --timescale 1ns/100ps \
                --output-groups $(CODEC_GROUPS) \
                --x-assign unique --x-initial unique \
                -j $(CODEC_BUILD_JOBS) --top-module tb_codec -Irtl/include -Idv/codec
CODEC_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(CODEC_SEED)
# pair_mismatch: the codec fires an assertion at each mismatch it is given (interface
# contract, "Sector sequence numbers"), so that run keeps going past assertion failures
# and its verdict requires the pairing assertion (assert_pairing_in_sequence) and no error
# of any other kind, another assertion of the codec included.
CODEC_ERRLIMIT_TESTS := pair_mismatch
CODEC_RUN_NAMES = $(foreach c,$(1),$(addprefix codec-$(c)-,$(CODEC_TESTS)))
# TRACE=1: a traced build in $(CODEC_BUILD)/codec_<config>_trace/ writes <test>.fst there; its
# results go to $(CODEC_BUILD)/results_trace/ (coverage to coverage_trace/).
CODEC_SFX       := $(if $(filter-out 0,$(TRACE)),_trace)
CODEC_RESULTS   := $(CODEC_BUILD)/results$(CODEC_SFX)
CODEC_COV_DIR   := $(CODEC_BUILD)/coverage$(CODEC_SFX)
CODEC_TRACE_VFLAGS := --trace-fst --trace-structs +define+IDN_DV_TRACE

.PHONY: test-codec-datacenter test-codec-boot gen-codec-vectors \
        $(call CODEC_RUN_NAMES,datacenter boot)
.PRECIOUS: $(CODEC_RESULTS)/%.result

gen-codec-vectors:
	$(CODEC_PYTHON) dv/codec/gen_codec_vectors.py --out dv/tests/cases

$(CODEC_BUILD)/codec_%/obj/Vtb_codec: rtl/idn_boot.f $(CODEC_RTL_FILES) $(CODEC_TB_DEPS) \
                                      dv/coverage/coverage.vlt
	@mkdir -p $(CODEC_BUILD)/codec_$*
	@test -f $(CODEC_RTL_TOP) || { echo "codec: $(CODEC_RTL_TOP) is missing"; exit 1; }
	@start=$$(date +%s); \
	$(CODEC_VERILATOR) $(CODEC_VFLAGS) $(CODEC_EXTRA_VFLAGS) \
	  $(if $(filter boot boot_trace,$*),-DCODEC_TB_BOOT) \
	  $(if $(filter %_trace,$*),$(CODEC_TRACE_VFLAGS)) \
	  --Mdir $(CODEC_BUILD)/codec_$*/obj $(CODEC_RTL_FILES) $(CODEC_TB_FILES) \
	  > $(CODEC_BUILD)/codec_$*/build.log 2>&1 \
	  || { tail -40 $(CODEC_BUILD)/codec_$*/build.log; echo "codec: $* build FAILED"; exit 1; }; \
	echo "time: verilate codec_$* $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(CODEC_BUILD)/codec_$*/obj -f Vtb_codec.mk \
	  OPT_FAST="$(CODEC_OPT)" OPT_SLOW="$(CODEC_OPT)" OPT_GLOBAL="$(CODEC_OPT)" $(CCACHE_VARS) \
	  >> $(CODEC_BUILD)/codec_$*/build.log 2>&1 \
	  || { tail -40 $(CODEC_BUILD)/codec_$*/build.log; echo "codec: $* build FAILED"; exit 1; }; \
	echo "time: compile codec_$* $$(( $$(date +%s) - start )) s"

# $(1): configuration, $(2): test. Keeps the log, writes the result file and the galois and
# figure lines; a failing test does not stop make (test-codec-<config> judges the results).
define codec_run
mkdir -p $(CODEC_RESULTS); \
res=$(CODEC_RESULTS)/codec-$(1)-$(2).result; sum=$(CODEC_RESULTS)/codec-$(1)-$(2).log; \
log=$(CODEC_BUILD)/codec_$(1)$(CODEC_SFX)/$(2).log; rm -f $$res; : > $$sum; start=$$(date +%s); \
mkdir -p $(CODEC_COV_DIR); rm -f $(CODEC_COV_DIR)/codec-$(1)-$(2).dat; \
missing=""; \
for f in $(CODEC_VECTORS_$(1)); do test -f $$f || missing="$$missing $$f"; done; \
if [ -n "$$missing" ]; then echo "codec: vector files missing:$$missing" > $$log; verdict=FAIL; \
elif $(CODEC_BUILD)/codec_$(1)$(CODEC_SFX)/obj/Vtb_codec $(CODEC_RUN_FLAGS) +TEST=$(2) \
     $(if $(filter $(2),$(CODEC_ERRLIMIT_TESTS)),+verilator+error+limit+1000) \
     +verilator+coverage+file+$(CODEC_COV_DIR)/codec-$(1)-$(2).dat \
     $(if $(CODEC_SFX),+IDN_TRACE_FILE=$(CODEC_BUILD)/codec_$(1)$(CODEC_SFX)/$(2).fst) \
     > $$log 2>&1 \
   && grep -q "PASSED" $$log; then verdict=PASS; else verdict=FAIL; fi; \
$(if $(filter $(2),$(CODEC_ERRLIMIT_TESTS)), \
if ! grep -q "Assertion failed in tb_codec.u_dut.*assert_pairing_in_sequence" $$log; then \
  echo "codec: no assertion of the codec fired at the pairing mismatches" >> $$log; verdict=FAIL; \
elif grep -E "%Error|%Fatal|ERROR" $$log \
     | grep -v "Assertion failed in tb_codec.u_dut.*assert_pairing_in_sequence" \
     | grep -qv "Verilog .stop"; then \
  echo "codec: errors other than the codec's assertions" >> $$log; verdict=FAIL; fi;) \
grep -E "^(galois|figure|beyond_t|erased|t_switch|stress|reset|latency|throughput):" $$log \
  | tee -a $$sum; \
grep -E "ERROR|%Error|%Fatal|Assertion failed" $$log >> $$sum; \
echo "codec-$(1)-$(2) $$verdict" > $$res; \
echo "$$verdict codec-$(1) $(2) ($$(( $$(date +%s) - start )) s, log $$log)"; \
if [ $$verdict = FAIL ]; then grep -m 8 -E "ERROR|Error|FAILED|fatal|Assertion|missing" $$log; fi; \
true
endef

# Per configuration: one target per test (its result file, made again when the simulator
# is rebuilt or the file is removed), and the target that checks them all.
define codec_cfg_rules
$(CODEC_RESULTS)/codec-$(1)-%.result: $(CODEC_BUILD)/codec_$(1)$(CODEC_SFX)/obj/Vtb_codec
	@$$(call codec_run,$(1),$$*)

$(call CODEC_RUN_NAMES,$(1)): codec-$(1)-%: $(CODEC_RESULTS)/codec-$(1)-%.result

test-codec-$(1): $(call CODEC_RUN_NAMES,$(1))
	@$(CODEC_PYTHON) dv/summarize.py $(CODEC_RESULTS) dv/known_failures.txt \
	  $(call CODEC_RUN_NAMES,$(1))
endef
$(foreach c,datacenter boot,$(eval $(call codec_cfg_rules,$(c))))

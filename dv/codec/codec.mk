# dv/codec/codec.mk: codec testbench targets, included by the top Makefile (run from the
# repository root).
#   make test-codec-datacenter   build with Verilator and run every codec test, datacenter
#   make test-codec-boot         the same for the boot configuration
#   make gen-codec-vectors       regenerate dv/tests/cases/codec_*.hex (needs galois)
# A test fails the target on any mismatch, assertion, watchdog or missing file; every test
# runs, the failures are listed, and the target exits non-zero if any failed.

CODEC_VERILATOR ?= verilator
CODEC_PYTHON    ?= $(if $(PYTHON),$(PYTHON),python3)
CODEC_BUILD_JOBS ?= $(if $(JOBS),$(JOBS),2)
CODEC_SEED      ?= 7
CODEC_TESTS     ?= galois t_switch beyond_t erased stress reset latency throughput overlap \
                   failed_slot cluster galois_other_t
CODEC_BUILD     ?= $(if $(BUILD),$(BUILD),build)
CODEC_EXTRA_VFLAGS ?=

# Design files: shared packages, common cells and the codec unit. Verilator resolves
# package order itself.
CODEC_RTL_FILES ?= $(sort $(wildcard rtl/pkg/*.sv)) $(sort $(wildcard rtl/common/*.sv)) \
                   $(sort $(wildcard rtl/codec/*.sv))
CODEC_RTL_TOP   ?= rtl/codec/idn_codec.sv
CODEC_TB_FILES  := dv/codec/codec_tb_pkg.sv dv/codec/codec_if.sv dv/codec/codec_hs_checker.sv \
                   dv/codec/tb_codec.sv
CODEC_TB_DEPS   := $(wildcard dv/codec/*.sv)
CODEC_VECTORS_datacenter := $(foreach t,4 17 40 72,dv/tests/cases/codec_datacenter_t$(t).hex)
CODEC_VECTORS_boot       := $(foreach t,4 8,dv/tests/cases/codec_boot_t$(t).hex)

# Verilator's default warnings stay fatal, for the design and the bench alike (no waiver).
CODEC_VFLAGS := --binary --timing --assert --timescale 1ns/100ps \
                --x-assign unique --x-initial unique \
                -j $(CODEC_BUILD_JOBS) --top-module tb_codec -Irtl/include -Idv/codec
CODEC_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(CODEC_SEED)

.PHONY: test-codec-datacenter test-codec-boot gen-codec-vectors

test-codec-datacenter: $(CODEC_BUILD)/codec_datacenter/obj/Vtb_codec
	@$(call codec_run,datacenter)

test-codec-boot: $(CODEC_BUILD)/codec_boot/obj/Vtb_codec
	@$(call codec_run,boot)

gen-codec-vectors:
	$(CODEC_PYTHON) dv/codec/gen_codec_vectors.py --out dv/tests/cases

$(CODEC_BUILD)/codec_%/obj/Vtb_codec: $(CODEC_RTL_FILES) $(CODEC_TB_DEPS)
	@mkdir -p $(CODEC_BUILD)/codec_$* $(CODEC_BUILD)/results
	@echo "codec-$*-build FAIL" > $(CODEC_BUILD)/results/codec_$*.result
	@test -f $(CODEC_RTL_TOP) || { echo "codec: $(CODEC_RTL_TOP) is missing"; exit 1; }
	@start=$$(date +%s); \
	$(CODEC_VERILATOR) $(CODEC_VFLAGS) $(CODEC_EXTRA_VFLAGS) $(if $(filter boot,$*),-DCODEC_TB_BOOT) \
	  --Mdir $(CODEC_BUILD)/codec_$*/obj $(CODEC_RTL_FILES) $(CODEC_TB_FILES) \
	  > $(CODEC_BUILD)/codec_$*/build.log 2>&1 \
	  || { tail -40 $(CODEC_BUILD)/codec_$*/build.log; echo "codec: $* build FAILED"; exit 1; }; \
	echo "codec: $* build $$(( $$(date +%s) - start )) s"

# $(1): configuration. Runs every test, keeps a log per test, prints the result lines, and
# writes $(CODEC_BUILD)/results/codec_$(1).result ("codec-<config>-<test> PASS|FAIL") and
# codec_$(1).log (the galois and figure lines) for the summary of make test.
define codec_run
for f in $(CODEC_VECTORS_$(1)); do \
  test -f $$f || { echo "codec: vector file $$f is missing"; exit 1; }; \
done; \
mkdir -p $(CODEC_BUILD)/results; \
res_file=$(CODEC_BUILD)/results/codec_$(1).result; \
sum_file=$(CODEC_BUILD)/results/codec_$(1).log; \
: > $$res_file; : > $$sum_file; \
failed=""; \
for t in $(CODEC_TESTS); do \
  log=$(CODEC_BUILD)/codec_$(1)/$$t.log; \
  start=$$(date +%s); \
  if $(CODEC_BUILD)/codec_$(1)/obj/Vtb_codec $(CODEC_RUN_FLAGS) +TEST=$$t > $$log 2>&1 \
     && grep -q "PASSED" $$log; then res=PASS; else res=FAIL; failed="$$failed $$t"; fi; \
  grep -E "^(galois|figure|beyond_t|erased|t_switch|stress|reset|latency|throughput):" $$log \
    | tee -a $$sum_file; \
  echo "codec-$(1)-$$t $$res" >> $$res_file; \
  echo "codec: $(1) $$t $$res ($$(( $$(date +%s) - start )) s, log $$log)"; \
  if [ $$res = FAIL ]; then grep -m 8 -E "ERROR|Error|FAILED|fatal|Assertion" $$log; fi; \
done; \
if [ -n "$$failed" ]; then echo "codec: $(1) FAILED:$$failed"; exit 1; fi; \
echo "codec: $(1) all tests PASSED"
endef

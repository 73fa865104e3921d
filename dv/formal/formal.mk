# dv/formal/formal.mk: proofs of the small control blocks and their SVA benches, included
# by the top Makefile (run from the repository root). See doc/formal.rst.
#   make formal           every task of every dv/formal/<block>.sby with SymbiYosys; a task
#                         that fails, times out or ends undecided fails the target.
#                         Outputs under build/formal/: <block>_<task>/ (sby work folders
#                         with counterexample traces), <block>.log, <block>.csv (status of
#                         every property), formal.result ("formal-<block>-<task> PASS|FAIL").
#   make formal-sim       builds and runs dv/formal/tb_<block>.sv with Verilator (the same
#                         properties as concurrent SVA) on a fixed seed; fails on any
#                         assertion or a missing "TEST PASSED". Outputs under
#                         build/formal_sim/<block>/, results in formal_sim.result.
#   make formal-<block>, make formal-sim-<block>   one block.
# Every block runs even after a failure; the failures are listed at the end.

BUILD            ?= build
VERILATOR        ?= verilator
SBY              ?= sby
FORMAL_DIR       := dv/formal
FORMAL_BUILD     := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal_sim
FORMAL_SEED      ?= 1
FORMAL_JOBS      ?= $(if $(JOBS),$(JOBS),2)

FORMAL_BLOCKS := idn_fifo_sync idn_stream_reg idn_rr_arb idn_wrr_arb idn_credit_cnt \
                 idn_buf_freelist

# Design files of each block (its .sby file names the same ones).
FORMAL_RTL_idn_fifo_sync    := rtl/common/idn_fifo_sync.sv
FORMAL_RTL_idn_stream_reg   := rtl/common/idn_stream_reg.sv
FORMAL_RTL_idn_rr_arb       := rtl/common/idn_rr_arb.sv
FORMAL_RTL_idn_wrr_arb      := rtl/common/idn_wrr_arb.sv
FORMAL_RTL_idn_credit_cnt   := rtl/common/idn_credit_cnt.sv
FORMAL_RTL_idn_buf_freelist := rtl/pkg/idn_cfg_pkg.sv rtl/common/idn_fifo_sync.sv \
                               rtl/common/idn_rr_arb.sv rtl/common/idn_stream_arb.sv \
                               rtl/bufmgr/idn_buf_freelist.sv

# The benches are built with -Wall and every warning is fatal; lint/verilator.vlt and
# dv/formal/formal_sim.vlt hold the waivers, each with its reason.
FORMAL_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
                 --x-assign unique --x-initial unique -j $(FORMAL_JOBS) \
                 lint/verilator.vlt $(FORMAL_DIR)/formal_sim.vlt
FORMAL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SEED)

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_BLOCKS)) \
        $(addprefix formal-sim-,$(FORMAL_BLOCKS))

formal:
	@mkdir -p $(FORMAL_BUILD)
	@: > $(FORMAL_BUILD)/formal.result; status=0; \
	for b in $(FORMAL_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-$$b || status=1; \
	done; \
	echo "formal: $$(grep -c ' PASS' $(FORMAL_BUILD)/formal.result) passed," \
	  "$$(grep -c ' FAIL' $(FORMAL_BUILD)/formal.result) failed"; \
	grep ' FAIL' $(FORMAL_BUILD)/formal.result || true; \
	exit $$status

formal-sim:
	@mkdir -p $(FORMAL_SIM_BUILD)
	@: > $(FORMAL_SIM_BUILD)/formal_sim.result; status=0; \
	for b in $(FORMAL_BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-sim-$$b || status=1; \
	done; \
	echo "formal-sim: $$(grep -c ' PASS' $(FORMAL_SIM_BUILD)/formal_sim.result) passed," \
	  "$$(grep -c ' FAIL' $(FORMAL_SIM_BUILD)/formal_sim.result) failed"; \
	grep ' FAIL' $(FORMAL_SIM_BUILD)/formal_sim.result || true; \
	exit $$status

# One block: every task of its .sby file. A task passes only with status PASS.
$(addprefix formal-,$(FORMAL_BLOCKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@prefix=$(abspath $(FORMAL_BUILD))/$*; status=0; \
	rm -rf $$prefix $${prefix}_*; \
	echo "formal: $*"; \
	( cd $(FORMAL_DIR) && $(SBY) -f $*.sby --prefix $$prefix ) > $$prefix.log 2>&1; \
	( cd $(FORMAL_DIR) && $(SBY) --statusfmt csv --latest --prefix $$prefix $*.sby ) \
	  > $$prefix.csv 2>/dev/null; \
	tasks=$$(cd $(FORMAL_DIR) && $(SBY) --dumptasks $*.sby); \
	test -n "$$tasks" || { echo "  no task found in $*.sby"; status=1; }; \
	for t in $$tasks; do \
	  verdict=$$(cat $${prefix}_$$t/status 2>/dev/null || echo "NO STATUS"); \
	  echo "  $$t: $$verdict"; \
	  if [ "$${verdict%% *}" = "PASS" ]; then \
	    echo "formal-$*-$$t PASS" >> $(FORMAL_BUILD)/formal.result; \
	  else \
	    echo "formal-$*-$$t FAIL" >> $(FORMAL_BUILD)/formal.result; \
	    grep -E 'failed assertion|ERROR|TIMEOUT|UNKNOWN' $${prefix}_$$t/logfile.txt \
	      2>/dev/null | sed 's/^.*summary: */    /' | head -20; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# One bench: build, run on the fixed seed, require "TEST PASSED" and no error line.
$(addprefix formal-sim-,$(FORMAL_BLOCKS)): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	@out=$(FORMAL_SIM_BUILD)/$*; \
	if $(VERILATOR) $(FORMAL_VFLAGS) --top-module tb_$* --Mdir $$out/obj -o ../sim \
	     $(FORMAL_RTL_$*) $(FORMAL_DIR)/$*_props.sv $(FORMAL_DIR)/tb_$*.sv \
	     > $$out/build.log 2>&1 \
	   && $$out/sim $(FORMAL_RUN_FLAGS) > $$out/run.log 2>&1 \
	   && grep -q '^TEST PASSED' $$out/run.log && ! grep -q '%Error' $$out/run.log; then \
	  echo "formal-sim-$* PASS" >> $(FORMAL_SIM_BUILD)/formal_sim.result; \
	  echo "formal-sim: $* PASS, $$(grep '^figure:' $$out/run.log)"; \
	else \
	  echo "formal-sim-$* FAIL" >> $(FORMAL_SIM_BUILD)/formal_sim.result; \
	  echo "formal-sim: $* FAIL"; \
	  tail -n 5 $$out/build.log $$out/run.log 2>/dev/null | sed 's/^/    /'; \
	  exit 1; \
	fi

# dv/formal/formal.mk: proofs of the small control blocks and their SVA benches, included
# by the top Makefile (run from the repository root). See doc/formal.rst.
#   make formal           every task of every dv/formal/<block>.sby with SymbiYosys; a task
#                         that fails, times out or ends undecided fails the target.
#                         Outputs under build/formal/: <block>_<task>/ (sby work folders
#                         with counterexample traces), <block>.log, <block>.csv (status of
#                         every property), <block>.result ("formal-<block>-<task> PASS|FAIL"),
#                         all of them in formal.result.
#   make formal-sim       builds and runs dv/formal/tb_<block>.sv with Verilator (the same
#                         properties as concurrent SVA) on a fixed seed; fails on any
#                         assertion or a missing "TEST PASSED". Outputs under
#                         build/formal_sim/<block>/, results in <block>.result and
#                         formal_sim.result.
#   make formal-<block>, make formal-sim-<block>   one block.
# Every block runs even after a failure; the failures are listed at the end. A block target
# records its result and does not stop make; make formal and make formal-sim judge them.

BUILD            ?= build
VERILATOR        ?= verilator
SBY              ?= sby
FORMAL_DIR       := dv/formal
FORMAL_BUILD     := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal_sim
FORMAL_SEED      ?= 1
FORMAL_JOBS      ?= $(if $(JOBS),$(JOBS),2)

FORMAL_BLOCKS := idn_fifo_sync idn_stream_reg idn_rr_arb idn_wrr_arb idn_credit_cnt \
                 idn_buf_freelist idn_buf_credit idn_sched_cam idn_buf_bank idn_secded \
                 idn_secded_wide idn_fe_tagtab idn_phy_tx idn_sched_dieq

# Design files of each block (its .sby file names the same ones), and a package of its
# proof where it has one.
FORMAL_RTL_idn_fifo_sync    := rtl/common/idn_fifo_sync.sv
FORMAL_RTL_idn_stream_reg   := rtl/common/idn_stream_reg.sv
FORMAL_RTL_idn_rr_arb       := rtl/common/idn_rr_arb.sv
FORMAL_RTL_idn_wrr_arb      := rtl/common/idn_wrr_arb.sv
FORMAL_RTL_idn_credit_cnt   := rtl/common/idn_credit_cnt.sv
FORMAL_RTL_idn_buf_freelist := rtl/pkg/idn_cfg_pkg.sv rtl/common/idn_fifo_sync.sv \
                               rtl/common/idn_rr_arb.sv rtl/common/idn_stream_arb.sv \
                               rtl/bufmgr/idn_buf_freelist.sv
FORMAL_RTL_idn_buf_credit   := $(FORMAL_RTL_idn_buf_freelist) rtl/bufmgr/idn_buf_credit.sv
FORMAL_RTL_idn_sched_cam    := rtl/pkg/idn_cfg_pkg.sv rtl/sched/idn_sched_cam.sv
FORMAL_RTL_idn_sched_dieq   := rtl/pkg/idn_cfg_pkg.sv rtl/pkg/idn_enc_pkg.sv \
                               rtl/sched/idn_sched_cam.sv rtl/sched/idn_sched_dieq.sv
FORMAL_RTL_idn_buf_bank     := rtl/pkg/idn_cfg_pkg.sv rtl/common/idn_rr_arb.sv \
                               rtl/common/idn_ram_1p.sv rtl/common/idn_secded_pkg.sv \
                               rtl/common/idn_secded_enc.sv rtl/common/idn_secded_dec.sv \
                               rtl/bufmgr/idn_buf_bank.sv
FORMAL_RTL_idn_secded       := rtl/common/idn_secded_pkg.sv rtl/common/idn_secded_enc.sv \
                               rtl/common/idn_secded_dec.sv
# The wide proof reuses the 64-bit wrapper (its PART_PAT) and bench (with WIDE set).
FORMAL_RTL_idn_secded_wide  := $(FORMAL_RTL_idn_secded) dv/formal/idn_secded_props.sv \
                               dv/formal/tb_idn_secded.sv
FORMAL_RTL_idn_fe_tagtab    := rtl/pkg/idn_cfg_pkg.sv rtl/pkg/idn_enc_pkg.sv \
                               rtl/frontend/idn_fe_pkg.sv rtl/common/idn_rr_arb.sv \
                               rtl/common/idn_stream_arb.sv rtl/common/idn_stream_reg.sv \
                               rtl/common/idn_ram_2clk.sv rtl/common/idn_ram_2p.sv \
                               rtl/common/idn_secded_pkg.sv rtl/common/idn_secded_enc.sv \
                               rtl/common/idn_secded_dec.sv rtl/frontend/idn_fe_tagtab.sv
FORMAL_RTL_idn_phy_tx       := rtl/pkg/idn_cfg_pkg.sv rtl/pkg/idn_enc_pkg.sv \
                               rtl/common/idn_fifo_sync.sv rtl/phy/idn_scrambler.sv \
                               rtl/phy/idn_phy_tx_timing.sv rtl/phy/idn_phy_tx.sv \
                               dv/formal/idn_phy_tx_props_pkg.sv

# The benches are built with -Wall and every warning is fatal; lint/verilator.vlt and
# dv/formal/formal_sim.vlt hold the waivers, each with its reason.
FORMAL_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
                 --x-assign unique --x-initial unique -j $(FORMAL_JOBS) -Irtl/include \
                 lint/verilator.vlt $(FORMAL_DIR)/formal_sim.vlt
FORMAL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SEED)

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_BLOCKS)) \
        $(addprefix formal-sim-,$(FORMAL_BLOCKS))

# Every block is its own make target (make -j runs them side by side); each writes its
# result lines to <block>.result, and the summary fails on a failure or a missing result.
# $(1): result folder, $(2): blocks, $(3): name.
define formal_summary
@status=0; : > $(1)/$(3).result; \
for b in $(2); do \
  if [ -s $(1)/$$b.result ]; then cat $(1)/$$b.result >> $(1)/$(3).result; \
  else echo "$(3)-$$b FAIL" >> $(1)/$(3).result; echo "$(3): $$b has no result"; fi; \
done; \
echo "$(3): $$(grep -c ' PASS' $(1)/$(3).result) passed," \
  "$$(grep -c ' FAIL' $(1)/$(3).result) failed"; \
if grep ' FAIL' $(1)/$(3).result; then status=1; fi; \
exit $$status
endef

formal: $(addprefix formal-,$(FORMAL_BLOCKS))
	$(call formal_summary,$(FORMAL_BUILD),$(FORMAL_BLOCKS),formal)

formal-sim: $(addprefix formal-sim-,$(FORMAL_BLOCKS))
	$(call formal_summary,$(FORMAL_SIM_BUILD),$(FORMAL_BLOCKS),formal_sim)

# One block: every task of its .sby file. A task passes only with status PASS.
$(addprefix formal-,$(FORMAL_BLOCKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@prefix=$(abspath $(FORMAL_BUILD))/$*; start=$$(date +%s); \
	rm -rf $$prefix $${prefix}_* $$prefix.result; \
	echo "formal: $*"; \
	( cd $(FORMAL_DIR) && $(SBY) -f $*.sby --prefix $$prefix ) > $$prefix.log 2>&1; \
	( cd $(FORMAL_DIR) && $(SBY) --statusfmt csv --latest --prefix $$prefix $*.sby ) \
	  > $$prefix.csv 2>/dev/null; \
	tasks=$$(cd $(FORMAL_DIR) && $(SBY) --dumptasks $*.sby); \
	test -n "$$tasks" || { echo "  no task found in $*.sby"; \
	  echo "formal-$* FAIL" >> $$prefix.result; }; \
	for t in $$tasks; do \
	  verdict=$$(cat $${prefix}_$$t/status 2>/dev/null || echo "NO STATUS"); \
	  echo "  $$t: $$verdict"; \
	  if [ "$${verdict%% *}" = "PASS" ]; then \
	    echo "formal-$*-$$t PASS" >> $$prefix.result; \
	  else \
	    echo "formal-$*-$$t FAIL" >> $$prefix.result; \
	    grep -E 'failed assertion|ERROR|TIMEOUT|UNKNOWN' $${prefix}_$$t/logfile.txt \
	      2>/dev/null | sed 's/^.*summary: */    /' | head -20; \
	  fi; \
	done; \
	echo "time: formal-$* $$(( $$(date +%s) - start )) s"

# One bench: build, run on the fixed seed, require "TEST PASSED" and no error line.
$(addprefix formal-sim-,$(FORMAL_BLOCKS)): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	@out=$(FORMAL_SIM_BUILD)/$*; start=$$(date +%s); rm -f $$out.result; \
	if $(VERILATOR) $(FORMAL_VFLAGS) --top-module tb_$* --Mdir $$out/obj -o ../sim \
	     $(FORMAL_RTL_$*) $(FORMAL_DIR)/$*_props.sv $(FORMAL_DIR)/tb_$*.sv \
	     > $$out/build.log 2>&1 \
	   && $$out/sim $(FORMAL_RUN_FLAGS) > $$out/run.log 2>&1 \
	   && grep -q '^TEST PASSED' $$out/run.log && ! grep -q '%Error' $$out/run.log; then \
	  echo "formal-sim-$* PASS" > $(FORMAL_SIM_BUILD)/$*.result; \
	  echo "formal-sim: $* PASS, $$(grep '^figure:' $$out/run.log)"; \
	else \
	  echo "formal-sim-$* FAIL" > $(FORMAL_SIM_BUILD)/$*.result; \
	  echo "formal-sim: $* FAIL"; \
	  tail -n 5 $$out/build.log $$out/run.log 2>/dev/null | sed 's/^/    /'; \
	fi; \
	echo "time: formal-sim-$* $$(( $$(date +%s) - start )) s"

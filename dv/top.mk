# dv/top.mk: the class-based top-level environment of Idaho-NFC on Verilator.
#   make test-top-datacenter   build and run the top-level tests in CFG_DATACENTER
#   make test-top-boot         the same in CFG_BOOT
#   make random-20             random_full on its 20 named seeds, both configurations
#   make seeds                 the random tests on every TOP_RANDOM_SEEDS in datacenter
#   make top-<config>-<test>   one test (one make target per test, so make -j runs them side
#                              by side on the one build of the configuration)
# Builds go to build/top_<config>/: Verilator writes the C++ model, then a sub-make compiles
# it in the jobs of the calling make (its -j), at TOP_OPT. Every test runs as its own
# process from random initial state (+verilator+rand+reset+2) on a fixed seed (TOP_SEED);
# the tests of TOP_RANDOM_TESTS also run on every seed of TOP_RANDOM_SEEDS, as
# <test>-s<seed>. Each test prints its figures as "figure: ..." lines. Results go to
# build/results/top-<config>-<test>.result ("top-<config>-<test> PASS|FAIL"), with the logs
# of the figure tests and of failing runs beside them for dv/summarize.py (the figures of
# dv/figures.txt, the error lines of known failures); each run prints its wall time. The
# builds carry line, branch and covergroup coverage; each run writes
# build/coverage/top-<config>-<test>.dat for make coverage.
# The design is the configuration's shipped file list, rtl/idn_<config>.f, given to Verilator
# with -f; the model is rebuilt when the list, a file it names or a header in one of its
# include directories changes. Test builds waive Verilator's lint and style warnings: make
# lint checks the RTL (lint-verilator-<config>) and the bench (lint-tb-<config>, waivers in
# lint/tb.vlt) with -Wall; every other warning is printed.
#   TRACE=1      on any top-<config>-<test> or test-top-<config> target: a traced build in
#                build/top_<config>_trace/ writes <run>.fst there (FST waveform of the whole
#                bench); its results go to build/results_trace/, the normal build is untouched.
#   TOP_ARGS=+IDN_VERBOSE=1   prints every command posted, every NAND array operation the
#                die models start and every completion (dv/top/idn_dv_log.svh).
#   make run-boot   a boot simulation of block_walk with +IDN_VERBOSE=1 (see below).

TOP_DV_DIR       := dv/top
TOP_SEED         ?= 1
TOP_RANDOM_TESTS ?= random
TOP_RANDOM_SEEDS ?= 7 13 20 25 33
# The named seeds of TOP_RANDOM_TESTS that make test runs per configuration: all of them in
# boot; none in datacenter, where those runs (about 7,000 s of simulation, over a third of
# the datacenter suite) go to make seeds (outside CI, every TOP_RANDOM_SEEDS in
# datacenter). Every such test runs in datacenter on TOP_SEED in make test.
TOP_SEEDS_CI_boot       ?= $(TOP_RANDOM_SEEDS)
TOP_SEEDS_CI_datacenter ?=
# The broadened random test (random_full, dv/top/idn_test_random_full.svh) runs only on
# named seeds, as random_full-s<seed>: make test runs the first TOP_FULL_CI_<config> of
# TOP_FULL_SEEDS in each configuration, make random-20 every one of them in both. None in
# datacenter in make test: a datacenter run (seed 1 or 2) was stopped after 35 minutes
# without ending.
TOP_FULL_SEEDS   ?= 1 2 3 5 8 13 21 34 55 89 101 211 307 401 503 601 701 809 907 997
TOP_FULL_CI_boot       ?= 4
TOP_FULL_CI_datacenter ?= 0
TOP_JOBS         ?= $(if $(JOBS),$(JOBS),4)
TOP_ARGS         ?=
# C++ optimization of the model (Verilator's default is -Os).
TOP_OPT          ?= -O1
# Code Verilator marks slow (construction, initial set-up, coverage-point registration) is
# compiled at TOP_OPT_SLOW: it runs once per simulation, and at -O1 the coverage set-up
# function of a coverage build takes minutes to compile.
TOP_OPT_SLOW     ?= -O0

# Design files of a configuration from its file list: the files (packages first), the
# include directories, and the make dependencies of the model (list, files, headers).
top_f_files   = $(shell sed -e '/^+incdir+/d' -e '/^-/d' -e '/^[[:space:]]*$$/d' rtl/idn_$(1).f)
top_f_incdirs = $(shell sed -n 's/^+incdir+//p' rtl/idn_$(1).f)
top_f_deps    = rtl/idn_$(1).f $(call top_f_files,$(1)) \
                $(foreach d,$(call top_f_incdirs,$(1)),$(wildcard $(d)/*.svh))
# The packages and include directories of the file lists (the same in both configurations),
# for benches that replace the RTL by a netlist (syn/syn.mk).
TOP_RTL_PKGS      := rtl/pkg/idn_cfg_pkg.sv rtl/pkg/idn_enc_pkg.sv
TOP_RTL_UNIT_PKGS := $(filter-out $(TOP_RTL_PKGS),$(filter %_pkg.sv,$(call top_f_files,boot)))
TOP_RTL_INCS      := $(addprefix -I,$(call top_f_incdirs,boot))

# The register map table (generated from rtl/regs/idn_regs.rdl, read by the register test;
# not part of the design) and the bench.
TOP_DV_SRCS := rtl/regs/idn_regs_map_pkg.sv $(addprefix $(TOP_DV_DIR)/, \
  idn_dv_cfg_pkg.sv idn_axi_if.sv idn_apb_if.sv idn_phy_if.sv idn_irq_if.sv idn_clkrst_if.sv \
  idn_axi_checker.sv idn_apb_checker.sv idn_phy_checker.sv idn_dv_binds.sv idn_dv_pkg.sv) \
  $(TOP_DV_DIR)/idn_tb_top.sv
# The bound probes (idn_dv_res_probe.sv, idn_dv_rel_probe.sv, idn_dv_buf_flip.sv,
# idn_dv_cov_probe.sv, idn_dv_cmem_flip.sv, idn_dv_order_probe.sv, idn_dv_hand_probe.sv,
# idn_dv_flush_probe.sv) are found through -I (bound, not listed): dependencies only.
TOP_DV_INCS := $(wildcard $(TOP_DV_DIR)/*.svh) $(TOP_DV_DIR)/idn_dv_res_probe.sv \
  $(TOP_DV_DIR)/idn_dv_rel_probe.sv $(TOP_DV_DIR)/idn_dv_buf_flip.sv \
  $(TOP_DV_DIR)/idn_dv_cov_probe.sv $(TOP_DV_DIR)/idn_dv_cmem_flip.sv \
  $(TOP_DV_DIR)/idn_dv_order_probe.sv $(TOP_DV_DIR)/idn_dv_hand_probe.sv \
  $(TOP_DV_DIR)/idn_dv_flush_probe.sv

# The C driver against the RTL (the test "driver", dv/top/idn_test_driver.svh): the driver
# sw/idn_driver.c and the firmware program dv/top/idn_drv_prog.c, compiled as C99 with the
# bench's platform header (register accesses to the APB agent), linked into every model
# with the DPI-C bridge dv/top/idn_drv_dpi.cpp. TOP_DV_CSRCS is what a Verilator build of
# the bench adds to its command line; TOP_DRV_OBJS its dependencies (Verilator's own
# makefile does not relink for a changed object, so top_build removes the executable first).
TOP_DRV_DIR    := $(BUILD)/top_drv
TOP_DRV_CFLAGS := -std=c99 -pedantic -Wall -Wextra -Werror -O1 -I$(CURDIR)/sw \
  -I$(CURDIR)/$(TOP_DV_DIR) -include $(CURDIR)/$(TOP_DV_DIR)/idn_drv_plat.h
TOP_DRV_OBJS   := $(TOP_DRV_DIR)/idn_driver.o $(TOP_DRV_DIR)/idn_drv_prog.o
TOP_DV_CSRCS    = $(abspath $(TOP_DRV_OBJS)) $(CURDIR)/$(TOP_DV_DIR)/idn_drv_dpi.cpp \
  -CFLAGS -I$(CURDIR)/$(TOP_DV_DIR) -LDFLAGS -pthread

$(TOP_DRV_DIR)/idn_driver.o: sw/idn_driver.c $(wildcard sw/*.h) $(TOP_DV_DIR)/idn_drv_plat.h
	@mkdir -p $(@D)
	$(CC) $(TOP_DRV_CFLAGS) -c -o $@ $<
$(TOP_DRV_DIR)/idn_drv_prog.o: $(TOP_DV_DIR)/idn_drv_prog.c $(wildcard sw/*.h) \
                               $(TOP_DV_DIR)/idn_drv_plat.h
	@mkdir -p $(@D)
	$(CC) $(TOP_DRV_CFLAGS) -c -o $@ $<

# Line and branch coverage of the RTL for make coverage (dv/coverage/coverage.vlt).
TOP_COVERAGE     ?= --coverage-line dv/coverage/coverage.vlt
# C++ files of the model: Verilator concatenates its output into this many compile units
# (by default as many as its -j, which leaves a few giant units on the critical path of the
# build); more and smaller units spread over the make jobs and need less memory each.
TOP_GROUPS       ?= 8
TOP_VFLAGS := --cc --exe --main --timing --assert --coverage-user $(TOP_COVERAGE) -j $(TOP_JOBS) \
  --output-groups $(TOP_GROUPS) \
  --x-assign unique --x-initial unique --timescale 1ps/1ps \
  -Wno-lint -Wno-style -Wno-fatal --top-module idn_tb_top -I$(TOP_DV_DIR)
TOP_EXTRA_VFLAGS ?=
# TRACE=1: the traced build and its own build, result and coverage folders (suffix _trace).
TOP_TRACE_SFX    := $(if $(filter-out 0,$(TRACE)),_trace)
TOP_TRACE_VFLAGS := --trace-fst --trace-structs +define+IDN_DV_TRACE
TOP_RESULTS      := $(BUILD)/results$(TOP_TRACE_SFX)
TOP_COV_DIR      := $(BUILD)/coverage$(TOP_TRACE_SFX)

TOP_TESTS_COMMON := ref_selftest die_selftest smoke prog_read_errors mixed_t erase raw bad_desc \
  doorbell_err axi_error retry retry_slverr status_fail suspend abort reset_traffic random \
  irq_coal axi_meta_error cache_read cache_program plane_status suspend_race suspend_aging \
  suspend_timeout hol rx_timing fig_wrr regs fig_decode_latency fig_random_4k fig_read_2plane \
  fig_program_2plane meta prog_buf_ecc
TOP_TESTS_COMMON += mut_dout_split
TOP_TESTS_COMMON += mut_desc_beat_error
TOP_TESTS_COMMON += mut_ring_page_cross
TOP_TESTS_COMMON += cov_miscorrect
TOP_TESTS_COMMON += order_same_block abort_before_fetch cpl_wr_deadlock cpl_whole
TOP_TESTS_COMMON += order_chain_collide
TOP_TESTS_COMMON += xor_fields_refused
TOP_TESTS_COMMON += die_timeout_local
TOP_TESTS_COMMON += die_offline
TOP_TESTS_COMMON += flush_decode_phases
# The merge window and late-bound cache operations depend on the timing of the host path:
# they also run on every seed of TOP_RANDOM_SEEDS.
TOP_TESTS_COMMON += read_merge cache_late
TOP_RANDOM_TESTS += read_merge cache_late
TOP_TESTS_COMMON += slverr_after_retry
TOP_TESTS_COMMON += fig_axi_writes
# The C driver (sw/) against the RTL through DPI-C.
TOP_TESTS_COMMON += driver
# Late aborts, command-memory check bits, AXI time-outs, read re-issue, the recovery reset
# command and its retry default, suspend decided by status; the ones whose outcome rests
# on timing also run on every seed of TOP_RANDOM_SEEDS.
TOP_TESTS_COMMON += late_abort ctrl_ecc axi_timeout reissue reset_lun retry_default_after_reset \
  suspend_latency
TOP_RANDOM_TESTS += axi_timeout reissue suspend_latency
# The R/B cross-check, AXI stalls, trusted tag-table words, flush results, the
# cache-program confirm wait, and block-order inserts in a chain exit's cycle.
TOP_TESTS_COMMON += rb_fault axi_stall ctrl_ecc_copies flush_results cache_wait
TOP_TESTS_COMMON += order_insert_event
# A read reaching the preempt slot within a few cycles of the program time-out.
TOP_TESTS_COMMON += suspend_near_timeout
# One-plane cache read sequences whose consecutive pages alternate planes.
TOP_TESTS_COMMON += cache_read_plane_switch
# Fail-stop on a progress word lost in both copies, and the per-ring bandwidth regulators
# (fig_wrr, above, measures the ring shares at the same hand-over).
TOP_TESTS_COMMON += ctrl_fatal ring_regulators
# Programmed sectors with few zero bits read back as data (the erased threshold decides only
# among sectors that fail to decode), and REG_STAT_CORR against the completions' counts.
TOP_TESTS_COMMON += programmed_ff stat_corr
# Transmit credits withheld past timeout_misc under a program's data-in, then returned
# within the channel reset's flush (credit_late_flush) or never (credit_lost_flush); the
# outcome rests on timing, so both also run on every seed of TOP_RANDOM_SEEDS.
TOP_TESTS_COMMON += credit_late_flush credit_lost_flush
TOP_RANDOM_TESTS += credit_late_flush credit_lost_flush
# The same stall ended in the cycle after the time-out event, so its credits come back
# while the adapter is stopped by the time-out and not yet flushing (the end is keyed to
# the event, not to the seed's timing).
TOP_TESTS_COMMON += credit_at_timeout
# tCLR and tAR past the other waits before a read strobe; the retries of a read aborted
# between its attempts (its outcome rests on timing: also on every seed of
# TOP_RANDOM_SEEDS).
TOP_TESTS_COMMON += t_clr_ar abort_retry_count
TOP_RANDOM_TESTS += abort_retry_count
# A read retry cut by a channel reset in its feature busy wait or its tR: the retries
# counted are those whose array read reached the die.
TOP_TESTS_COMMON += retry_cut_reset
# Reads with Change Read Column Enhanced, two-plane read and (for a phase) cache read not
# valid in the opcode table; programs and erases of both planes with the two-plane confirms
# and read status enhanced not valid (the die models refuse an opcode whose entry is not
# valid).
TOP_TESTS_COMMON += opc_rcol_enh_off opc_two_plane_off
# A read retry that hangs in its feature write (not counted in retries) or in its array
# read (counted): ST_TIMEOUT, the die reset alone, the retry default written back.
TOP_TESTS_COMMON += retry_feat_hang retry_read_hang
# The fault campaign runs in make test in both configurations, each kind in a simulation of
# its own (faults_<kind>, so make -j runs the kinds side by side): two rounds per kind in
# boot, one in datacenter (a datacenter round takes about a minute of simulation); make
# faults runs it at length.
TOP_TESTS_datacenter = $(TOP_TESTS_COMMON) $(addprefix faults_,$(TOP_FAULT_KINDS))
# block_walk (every page of a block programmed and read back) runs in boot: a datacenter
# block of 16 KiB pages takes longer than the bench's watchdog allows.
TOP_TESTS_boot = $(TOP_TESTS_COMMON) block_walk $(addprefix faults_,$(TOP_FAULT_KINDS))
# make faults: the fault campaign outside CI, TOP_FAULTS_PER_KIND rounds of every fault kind
# of the test faults, one process per kind (make -j runs them side by side), in the
# configuration CONFIG (boot unless given: make faults CONFIG=datacenter).
TOP_FAULTS_PER_KIND ?= 1000
TOP_FAULTS_CONFIG ?= $(if $(CONFIG),$(CONFIG),boot)
TOP_FAULT_KINDS := die_stuck_busy die_silent_status die_stop_data_out program_fail_plane0 \
  program_fail_plane1 erase_fail retry_corrected retry_exhausted axi_desc_slverr \
  axi_desc_decerr axi_data_read_slverr axi_data_read_decerr axi_data_write_slverr \
  axi_data_write_decerr axi_cpl_write_slverr axi_cpl_write_decerr slverr_during_retry \
  abort_queued abort_in_array abort_data_out abort_codec_dma abort_program_late \
  abort_erase_late reset_traffic suspend_timeout abort_burst buf_flip_single buf_flip_double \
  cmem_flip_single cmem_flip_double
# The kinds of idn_test_faults_load (host side) and idn_test_faults_bus (NAND side).
TOP_FAULT_KINDS += core_reset_traffic host_reset_traffic doorbell_storm sq_full cq_full \
  desc_corrupt_load abort_program_early slverr_after_retry_start axi_no_response_read \
  axi_no_response_write
TOP_FAULT_KINDS += rb_stuck_low rb_stuck_high phy_credit_loss timeout_retry_feat \
  timeout_two_dies timeout_two_channels flush_decode_phase
.PHONY: faults $(addprefix faults-,$(TOP_FAULT_KINDS))
faults: $(addprefix faults-,$(TOP_FAULT_KINDS))
TOP_FAULTS_DIR = $(BUILD)/top_$(TOP_FAULTS_CONFIG)$(TOP_TRACE_SFX)
$(addprefix faults-,$(TOP_FAULT_KINDS)): faults-%: $(TOP_FAULTS_DIR)/sim
	@$(TOP_FAULTS_DIR)/sim +TEST=faults +FAULT_KIND=$* \
	  +FAULTS_PER_KIND=$(TOP_FAULTS_PER_KIND) \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_ARGS) \
	  $(if $(TOP_TRACE_SFX),+IDN_TRACE_FILE=$(TOP_FAULTS_DIR)/faults_$*.fst) \
	  > $(TOP_FAULTS_DIR)/faults_$*.log 2>&1; \
	  grep '^faults:' $(TOP_FAULTS_DIR)/faults_$*.log; \
	  grep -q '^TEST PASSED' $(TOP_FAULTS_DIR)/faults_$*.log

# Test runs of a configuration: every test on TOP_SEED, the random tests also on the seeds
# of TOP_SEEDS_CI_<config>, random_full on the first TOP_FULL_CI_<config> named seeds.
TOP_FULL_RUNS_ALL := $(addprefix random_full-s,$(TOP_FULL_SEEDS))
top_seed_runs = $(foreach t,$(filter $(TOP_RANDOM_TESTS),$(TOP_TESTS_$(1))), \
                  $(addprefix $(t)-s,$(2)))
top_runs = $(TOP_TESTS_$(1)) $(call top_seed_runs,$(1),$(TOP_SEEDS_CI_$(1))) \
           $(wordlist 1,$(TOP_FULL_CI_$(1)),$(TOP_FULL_RUNS_ALL))
top_run_names = $(foreach c,$(1),$(addprefix top-$(c)-,$(call top_runs,$(c))))
top_full_names = $(foreach c,$(1),$(addprefix top-$(c)-,$(TOP_FULL_RUNS_ALL)))
# make seeds: the random tests on every seed of TOP_RANDOM_SEEDS in datacenter.
top_seed_names = $(foreach c,$(1),$(addprefix top-$(c)-,$(call top_seed_runs,$(c), \
                   $(TOP_RANDOM_SEEDS))))
# Runs with a target of their own that make test may leave out (make random-20, make seeds).
top_extra_names = $(filter-out $(call top_run_names,$(1)), \
                    $(call top_full_names,$(1)) $(call top_seed_names,$(1)))
# What make test judges: the top-level runs and the XOR unit bench's (dv/xor/xor.mk).
TOP_RUN_NAMES = $(call top_run_names,$(1)) $(call XOR_RUN_NAMES,$(1))

.PHONY: test-top-datacenter test-top-boot $(call top_run_names,$(CONFIGS)) random-20 seeds \
        $(call top_full_names,$(CONFIGS)) $(call top_seed_names,$(CONFIGS))
.PRECIOUS: $(BUILD)/top_%/sim $(TOP_RESULTS)/%.result

# $(1): build folder, $(2): the design's file list (-f) and extra Verilator flags. Verilates,
# then compiles in this make's jobs; prints the wall time of both steps.
define top_build
@mkdir -p $(1)
@start=$$(date +%s); \
$(VERILATOR) $(TOP_VFLAGS) $(TOP_EXTRA_VFLAGS) $(2) --Mdir $(1)/obj $(TOP_DV_SRCS) $(TOP_DV_CSRCS) \
  > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }; \
echo "time: verilate $(1) $$(( $$(date +%s) - start )) s"
@start=$$(date +%s); \
rm -f $(1)/obj/Vidn_tb_top; \
$(MAKE) --no-print-directory -C $(1)/obj -f Vidn_tb_top.mk OPT_FAST="$(TOP_OPT)" \
  OPT_SLOW="$(TOP_OPT_SLOW)" OPT_GLOBAL="$(TOP_OPT)" $(CCACHE_VARS) >> $(1)/build.log 2>&1 \
  || { tail -40 $(1)/build.log; exit 1; }; \
cp $(1)/obj/Vidn_tb_top $(1)/sim; \
echo "time: compile $(1) $$(( $$(date +%s) - start )) s"
endef

# $(1): configuration, $(2): build folder suffix ("" or _trace), $(3): its extra flags. The
# model of a configuration depends on its file list and what it names (top_f_deps).
define top_build_rule
$(BUILD)/top_$(1)$(2)/sim: $(call top_f_deps,$(1)) $(TOP_DV_SRCS) $(TOP_DV_INCS) \
                           dv/coverage/coverage.vlt $(TOP_DRV_OBJS) $(TOP_DV_DIR)/idn_drv_dpi.cpp
	$$(call top_build,$(BUILD)/top_$(1)$(2),-f rtl/idn_$(1).f \
	  $(if $(filter boot,$(1)),+define+IDN_DV_BOOT) $(3))
endef
$(foreach c,$(CONFIGS),$(eval $(call top_build_rule,$(c),,)))
$(foreach c,$(CONFIGS),$(eval $(call top_build_rule,$(c),_trace,$(TOP_TRACE_VFLAGS))))
# The RAM configuration that is taped out: the same bench and file list with the RAM
# wrappers' ASAP7 macro tiling (IDN_ASAP7_MACROS_SIM: arrays over 4,096 bits built from
# the platform macros by idn_ram_1p_asap7 and idn_ram_2p_asap7) and the macro models of
# rtl/common/tech/asap7, in build/top_<config>_macro/. make test runs TOP_MACRO_TESTS on it
# in both configurations, as top-<config>_macro-<test> (not merged into make coverage).
TOP_MACRO_TESTS  ?= smoke random prog_read_errors
TOP_MACRO_MODELS := $(sort $(wildcard rtl/common/tech/asap7/*.sv))
TOP_MACRO_VFLAGS := +define+IDN_ASAP7_MACROS_SIM $(TOP_MACRO_MODELS)
$(foreach c,$(CONFIGS),$(eval $(call top_build_rule,$(c),_macro,$(TOP_MACRO_VFLAGS))))
$(foreach c,$(CONFIGS),$(eval $(BUILD)/top_$(c)_macro/sim: $(TOP_MACRO_MODELS)))
top_macro_names = $(foreach c,$(1),$(addprefix top-$(c)_macro-,$(TOP_MACRO_TESTS)))

# $(1): configuration, $(2): run name (<test> or <test>-s<seed>), $(3): simulator. Writes
# the result file; a failing test does not stop make (dv/summarize.py and test-top-<config>
# judge the results).
define top_run
mkdir -p $(TOP_RESULTS); \
run=$(2); test=$${run%-s[0-9]*}; seed=$(TOP_SEED); \
if [ "$$test" != "$$run" ]; then seed=$${run##*-s}; fi; \
dir=$(BUILD)/top_$(1)$(TOP_TRACE_SFX); log=$$dir/$$run.log; \
res=$(TOP_RESULTS)/top-$(1)-$$run.result; \
rm -f $$res $(TOP_RESULTS)/top-$(1)-$$run.log; start=$$(date +%s); \
mkdir -p $(TOP_COV_DIR); rm -f $(TOP_COV_DIR)/top-$(1)-$$run.dat; \
if $(3) +TEST=$$test +verilator+rand+reset+2 +verilator+seed+$$seed $(TOP_ARGS) \
    +verilator+coverage+file+$(TOP_COV_DIR)/top-$(1)-$$run.dat \
    $(if $(TOP_TRACE_SFX),+IDN_TRACE_FILE=$$dir/$$run.fst) \
    > $$log 2>&1 && grep -q '^TEST PASSED' $$log; then verdict=PASS; else verdict=FAIL; fi; \
echo "top-$(1)-$$run $$verdict" > $$res; \
echo "$$verdict top-$(1) $$run (seed $$seed, $$(( $$(date +%s) - start )) s, $$log)"; \
if [ $$verdict = FAIL ]; then grep -m 5 -E 'ERROR|Error|Assertion' $$log | sed 's/^/    /'; fi; \
grep '^figure:' $$log; \
if [ $$verdict = FAIL ] || grep -q '^figure:' $$log; then \
  cp $$log $(TOP_RESULTS)/top-$(1)-$$run.log; \
fi
endef

# Per configuration: one target per run (its result file, made again when the simulator
# is rebuilt or the file is removed, so make coverage after make test runs nothing twice),
# and the target that checks them all.
define top_cfg_rules
$(TOP_RESULTS)/top-$(1)-%.result: $(BUILD)/top_$(1)$(TOP_TRACE_SFX)/sim
	@$$(call top_run,$(1),$$*,$(BUILD)/top_$(1)$(TOP_TRACE_SFX)/sim)

$(call top_run_names,$(1)): top-$(1)-%: $(TOP_RESULTS)/top-$(1)-%.result
$(call top_extra_names,$(1)): top-$(1)-%: $(TOP_RESULTS)/top-$(1)-%.result

test-top-$(1): $(call top_run_names,$(1))
	@$(PYTHON) dv/summarize.py $(TOP_RESULTS) dv/known_failures.txt $(call top_run_names,$(1))
endef
$(foreach c,$(CONFIGS),$(eval $(call top_cfg_rules,$(c))))

# The macro-RAM runs of a configuration (the build above).
define top_macro_rules
$(TOP_RESULTS)/top-$(1)_macro-%.result: $(BUILD)/top_$(1)_macro/sim
	@$$(call top_run,$(1)_macro,$$*,$(BUILD)/top_$(1)_macro/sim)

$(call top_macro_names,$(1)): top-$(1)_macro-%: $(TOP_RESULTS)/top-$(1)_macro-%.result
endef
$(foreach c,$(CONFIGS),$(eval $(call top_macro_rules,$(c))))
.PHONY: $(call top_macro_names,$(CONFIGS))

# make random-20: random_full on all TOP_FULL_SEEDS in both configurations (outside CI).
random-20: $(call top_full_names,$(CONFIGS))
	@$(PYTHON) dv/summarize.py $(TOP_RESULTS) dv/known_failures.txt $(call top_full_names,$(CONFIGS))

# make seeds: the random tests on every TOP_RANDOM_SEEDS in datacenter (outside CI; make test
# runs them there on TOP_SEED only, and on every seed in boot).
seeds: $(call top_seed_names,datacenter)
	@$(PYTHON) dv/summarize.py $(TOP_RESULTS) dv/known_failures.txt \
	  $(call top_seed_names,datacenter)

# make run-boot: a first run of the block. The boot configuration erases one block of die
# 0, programs every page of it and reads every page back (the test block_walk), printing
# every command posted (tag, opcode, die, block, page), every NAND array operation of the
# die models (die, kind, rows, cycle) and every completion (tag, status, die, cycles from
# post); fails unless the test passes. Log: build/top_boot/run-boot.log.
.PHONY: run-boot
run-boot: $(BUILD)/top_boot$(TOP_TRACE_SFX)/sim
	@log=$(BUILD)/top_boot$(TOP_TRACE_SFX)/run-boot.log; \
	$(BUILD)/top_boot$(TOP_TRACE_SFX)/sim +TEST=block_walk +IDN_VERBOSE=1 \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_ARGS) \
	  $(if $(TOP_TRACE_SFX),+IDN_TRACE_FILE=$(BUILD)/top_boot_trace/run-boot.fst) \
	  +verilator+coverage+file+$(BUILD)/top_boot$(TOP_TRACE_SFX)/run-boot.dat > $$log 2>&1; \
	grep -E 'VERBOSE: (post|completion)|INFO: block_walk|TEST (PASSED|FAILED)|ERROR' $$log; \
	echo "log: $$log"; grep -q '^TEST PASSED' $$log

include dv/xor/xor.mk

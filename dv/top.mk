# dv/top.mk: the class-based top-level environment of Idaho-NFC on Verilator.
#   make test-top-datacenter   build and run the top-level tests in CFG_DATACENTER
#   make test-top-boot         the same in CFG_BOOT
# Builds go to build/top_<config>/. Every test runs as its own process from random
# initial state (+verilator+rand+reset+2) on a fixed seed; each prints its figures as
# "figure: ..." lines; the target prints "N passed, N failed" and fails on any failure.
# Results go to build/results/top_<config>.result ("top-<config>-<test> PASS|FAIL"), with
# the logs of the figure tests beside them for dv/summarize.py.
# Test builds waive Verilator's lint and style warnings (make lint checks the RTL with
# -Wall); every other warning is printed.

TOP_DV_DIR   := dv/top
TOP_SEED     ?= 1
TOP_JOBS     ?= $(if $(JOBS),$(JOBS),4)
TOP_ARGS     ?=

TOP_RTL_PKGS      := rtl/pkg/idn_cfg_pkg.sv rtl/pkg/idn_enc_pkg.sv
TOP_RTL_UNIT_PKGS := $(filter-out $(TOP_RTL_PKGS),$(sort $(wildcard rtl/common/*_pkg.sv) \
                       $(wildcard rtl/*/*_pkg.sv)))
TOP_RTL_SRCS      := $(filter-out $(TOP_RTL_PKGS) $(TOP_RTL_UNIT_PKGS), \
                       $(sort $(wildcard rtl/common/*.sv) $(wildcard rtl/*/*.sv)))
TOP_RTL_INC_DIRS  := $(sort $(patsubst %/,%,$(dir $(wildcard rtl/*/*.svh))))
TOP_RTL_INCS      := $(addprefix -I,rtl/include $(TOP_RTL_INC_DIRS))

TOP_DV_SRCS := $(addprefix $(TOP_DV_DIR)/, \
  idn_dv_cfg_pkg.sv idn_axi_if.sv idn_apb_if.sv idn_phy_if.sv idn_irq_if.sv idn_clkrst_if.sv \
  idn_axi_checker.sv idn_apb_checker.sv idn_phy_checker.sv idn_dv_binds.sv idn_dv_pkg.sv) \
  $(TOP_DV_DIR)/idn_tb_top.sv
TOP_DV_INCS := $(wildcard $(TOP_DV_DIR)/*.svh)

TOP_VFLAGS := --binary --timing --assert --coverage-user -j $(TOP_JOBS) \
  --x-assign unique --x-initial unique --timescale 1ps/1ps \
  -Wno-lint -Wno-style -Wno-fatal --top-module idn_tb_top -I$(TOP_DV_DIR) $(TOP_RTL_INCS)

TOP_TESTS_COMMON := ref_selftest die_selftest smoke prog_read_errors mixed_t erase raw bad_desc \
  doorbell_err axi_error retry retry_slverr status_fail suspend abort reset_traffic random \
  irq_coal axi_meta_error cache_read cache_program plane_status suspend_race suspend_aging \
  suspend_timeout hol faults rx_timing fig_wrr regs
TOP_TESTS_datacenter := $(TOP_TESTS_COMMON) fig_decode_latency fig_random_4k \
  fig_read_2plane fig_program_2plane
TOP_TESTS_boot := $(TOP_TESTS_COMMON)
# make faults: the fault campaign outside CI, TOP_FAULTS_PER_KIND rounds of every fault kind
# of the test faults, one process per kind (make -j runs them side by side), in boot.
TOP_FAULTS_PER_KIND ?= 1000
TOP_FAULT_KINDS := die_stuck_busy die_silent_status die_stop_data_out program_fail_plane0 \
  program_fail_plane1 erase_fail retry_corrected retry_exhausted axi_desc_slverr \
  axi_desc_decerr axi_data_read_slverr axi_data_read_decerr axi_data_write_slverr \
  axi_data_write_decerr axi_cpl_write_slverr axi_cpl_write_decerr slverr_during_retry \
  abort_queued abort_in_array abort_data_out abort_codec_dma abort_program_late \
  abort_erase_late reset_traffic suspend_timeout
.PHONY: faults $(addprefix faults-,$(TOP_FAULT_KINDS))
faults: $(addprefix faults-,$(TOP_FAULT_KINDS))
$(addprefix faults-,$(TOP_FAULT_KINDS)): faults-%: $(BUILD)/top_boot/sim
	@$(BUILD)/top_boot/sim +TEST=faults +FAULT_KIND=$* +FAULTS_PER_KIND=$(TOP_FAULTS_PER_KIND) \
	  +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_ARGS) \
	  > $(BUILD)/top_boot/faults_$*.log 2>&1; grep '^faults:' $(BUILD)/top_boot/faults_$*.log; \
	  grep -q '^TEST PASSED' $(BUILD)/top_boot/faults_$*.log

.PHONY: test-top-datacenter test-top-boot
.PRECIOUS: $(BUILD)/top_%/sim

$(BUILD)/top_%/sim: $(TOP_RTL_PKGS) $(TOP_RTL_UNIT_PKGS) $(TOP_RTL_SRCS) $(TOP_DV_SRCS) \
                    $(TOP_DV_INCS)
	@mkdir -p $(BUILD)/top_$*
	$(VERILATOR) $(TOP_VFLAGS) $(if $(filter boot,$*),+define+IDN_DV_BOOT) \
	  --Mdir $(BUILD)/top_$*/obj -o ../sim \
	  $(TOP_RTL_PKGS) $(TOP_RTL_UNIT_PKGS) $(TOP_RTL_SRCS) $(TOP_DV_SRCS) \
	  > $(BUILD)/top_$*/build.log 2>&1 || { tail -40 $(BUILD)/top_$*/build.log; exit 1; }

test-top-datacenter test-top-boot: test-top-%: $(BUILD)/top_%/sim
	@mkdir -p $(BUILD)/results; \
	res=$(BUILD)/results/top_$*.result; pass=0; fail=0; : > $$res; \
	for t in $(TOP_TESTS_$*); do \
	  log=$(BUILD)/top_$*/$$t.log; \
	  if $(BUILD)/top_$*/sim +TEST=$$t +verilator+rand+reset+2 \
	      +verilator+seed+$(TOP_SEED) $(TOP_ARGS) > $$log 2>&1 && \
	      grep -q '^TEST PASSED' $$log; then \
	    pass=$$((pass + 1)); echo "PASS top-$* $$t"; \
	    echo "top-$*-$$t PASS" >> $$res; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL top-$* $$t ($$log)"; \
	    echo "top-$*-$$t FAIL" >> $$res; \
	    grep -m 5 -E 'ERROR|Error|Assertion' $$log | sed 's/^/    /'; \
	  fi; \
	  if grep -q '^figure:' $$log; then \
	    grep '^figure:' $$log; cp $$log $(BUILD)/results/top-$*-$$t.log; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

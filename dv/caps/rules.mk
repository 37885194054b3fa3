CAPS_OUT := build/caps$(if $(COVERAGE),-cov)
CAPS_VERILATOR ?= verilator
CAPS_CXX ?= g++
CAPS_SEEDS ?= 1 2 3
# the testbench tasks take many minutes to compile with optimization, while a run takes seconds
CAPS_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  $(if $(COVERAGE),$(COVERAGE_VFLAGS))
# assertion failures are counted from the log, so the run goes on past the first
CAPS_RUN := +verilator+rand+reset+2 +verilator+error+limit+1000000

CAPS_CAPCTL_RTL := rtl/gw_capctl_epoch.sv rtl/gw_capctl_choice.sv rtl/gw_capctl_judge.sv rtl/gw_capctl_caps.sv \
  rtl/gw_capctl.sv
CAPS_CAPCTL_SRC := rtl/gw_pkg.sv $(CAPS_CAPCTL_RTL) dv/caps/gw_caps_ref_pkg.sv dv/caps/gw_capctl_tb.sv \
  $(if $(COVERAGE),dv/coverage/gw_capctl_cover.sv)
CAPS_CSR_SRC := rtl/gw_pkg.sv rtl/gw_csr.sv dv/caps/gw_caps_ref_pkg.sv dv/caps/gw_csr_tb.sv

# runs one testbench, prints its results and fails on a failed check or assertion
define caps_run
	$(1) $(CAPS_RUN) $(2) +verilator+coverage+file+$(3:.log=.dat) >$(3) 2>&1; status=$$?; \
	grep -E "\] result |tests passed|check failed|random: " $(3); \
	asserts=$$(grep -c "Assertion failed" $(3)); \
	echo "$(3): exit $$status, $$asserts assertion failures"; \
	test $$status -eq 0 -a $$asserts -eq 0
endef

.PHONY: test-capctl test-csr test-csr-wrap test-capctl-saturate test-caps test-capctl-build test-csr-build

test-capctl-build: $(CAPS_OUT)/capctl_full/Vgw_capctl_tb $(CAPS_OUT)/capctl_small/Vgw_capctl_tb

test-csr-build: $(CAPS_OUT)/csr_full/Vgw_csr_tb $(CAPS_OUT)/gw_regs_test

test-caps: test-capctl test-csr

$(CAPS_OUT)/capctl_%/Vgw_capctl_tb: $(CAPS_CAPCTL_SRC) rtl/cfg/%/gw_cfg.svh
	@mkdir -p $(@D)
	$(CAPS_VERILATOR) $(CAPS_VFLAGS) +incdir+rtl/cfg/$* --top-module gw_capctl_tb --Mdir $(@D) $(CAPS_CAPCTL_SRC) \
	  >$(@D)/build.out 2>&1 || (cat $(@D)/build.out; exit 1)

$(CAPS_OUT)/csr_full/Vgw_csr_tb: $(CAPS_CSR_SRC) rtl/cfg/full/gw_cfg.svh
	@mkdir -p $(@D)
	$(CAPS_VERILATOR) $(CAPS_VFLAGS) +incdir+rtl/cfg/full --top-module gw_csr_tb --Mdir $(@D) $(CAPS_CSR_SRC) \
	  >$(@D)/build.out 2>&1 || (cat $(@D)/build.out; exit 1)

$(CAPS_OUT)/gw_regs_test: dv/caps/gw_regs_test.cc sw/include/gw_regs.h
	@mkdir -p $(@D)
	$(CAPS_CXX) -std=c++17 -O2 -Wall -Wextra -Werror -Isw/include -o $@ $<

test-capctl: $(CAPS_OUT)/capctl_full/Vgw_capctl_tb $(CAPS_OUT)/capctl_small/Vgw_capctl_tb
	@failed=0; \
	for seed in $(CAPS_SEEDS); do \
	  ( $(call caps_run,$(CAPS_OUT)/capctl_full/Vgw_capctl_tb,+seed=$$seed,$(CAPS_OUT)/capctl_full_$$seed.log) ) || failed=1; \
	done; \
	( $(call caps_run,$(CAPS_OUT)/capctl_small/Vgw_capctl_tb,+seed=7,$(CAPS_OUT)/capctl_small_7.log) ) || failed=1; \
	exit $$failed

test-csr: $(CAPS_OUT)/csr_full/Vgw_csr_tb $(CAPS_OUT)/gw_regs_test
	$(CAPS_OUT)/gw_regs_test
	@failed=0; \
	for seed in $(CAPS_SEEDS); do \
	  ( $(call caps_run,$(CAPS_OUT)/csr_full/Vgw_csr_tb,+seed=$$seed,$(CAPS_OUT)/csr_full_$$seed.log) ) || failed=1; \
	done; \
	exit $$failed

# a 32-bit wrap takes 2^30 cycles, about six minutes, so it stays out of test-csr
$(CAPS_OUT)/csr_wrap/Vgw_csr: dv/caps/gw_csr_wrap.cc rtl/gw_pkg.sv rtl/gw_csr.sv rtl/cfg/full/gw_cfg.svh
	@mkdir -p $(@D)
	$(CAPS_VERILATOR) --cc --exe --build --assert -j 2 -O3 -CFLAGS -O2 +incdir+rtl/cfg/full --top-module gw_csr \
	  --Mdir $(@D) rtl/gw_pkg.sv rtl/gw_csr.sv $(CURDIR)/dv/caps/gw_csr_wrap.cc >$(@D)/build.out 2>&1 \
	  || (cat $(@D)/build.out; exit 1)

test-csr-wrap: $(CAPS_OUT)/csr_wrap/Vgw_csr
	$(CAPS_OUT)/csr_wrap/Vgw_csr

# a saturated epoch total needs 2^30 cycles of four commits, so it stays out of test-capctl
$(CAPS_OUT)/capctl_saturate/Vgw_capctl_saturate: dv/caps/gw_capctl_saturate.cc dv/caps/gw_capctl_saturate.sv \
  rtl/gw_pkg.sv $(CAPS_CAPCTL_RTL) rtl/cfg/full/gw_cfg.svh
	@mkdir -p $(@D)
	$(CAPS_VERILATOR) --cc --exe --build --assert -j 2 -O3 -CFLAGS -O2 +incdir+rtl/cfg/full \
	  --top-module gw_capctl_saturate --Mdir $(@D) rtl/gw_pkg.sv $(CAPS_CAPCTL_RTL) dv/caps/gw_capctl_saturate.sv \
	  $(CURDIR)/dv/caps/gw_capctl_saturate.cc >$(@D)/build.out 2>&1 || (cat $(@D)/build.out; exit 1)

test-capctl-saturate: $(CAPS_OUT)/capctl_saturate/Vgw_capctl_saturate
	$(CAPS_OUT)/capctl_saturate/Vgw_capctl_saturate

RENAME_OUT := build/vrename$(if $(COVERAGE),-cov)
RENAME_VERILATOR ?= verilator
RENAME_SEEDS ?= 1 2 3 4
RENAME_SMALL_SEEDS ?= 5 6
RENAME_SCALE ?= 3
RENAME_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -CFLAGS -O1 $(if $(COVERAGE),$(COVERAGE_VFLAGS))
RENAME_RUN := +verilator+rand+reset+2
# every run names its own coverage file, read by make coverage
rename_cover = +verilator+coverage+file+$(1:.out=.dat)

# the units under test and their own submodules, taken from the shipped file lists
rename_rtl = $(shell sed -n 's|^$${GW_ROOT}/||p' rtl/gw_$(1).f | grep -E '/gw_(pkg|freelist|rat|acct)[a-z_]*\.sv$$')
RENAME_TB_SRC := dv/common/gw_tb_random_pkg.sv dv/rename/gw_rename_ref_pkg.sv dv/rename/gw_rename_tb.sv
FREELIST_SEEDS ?= 1 2 3
FREELIST_SMALL_SEEDS ?= 4 5
freelist_rtl = $(shell sed -n 's|^$${GW_ROOT}/||p' rtl/gw_$(1).f | grep -E '/gw_(pkg|freelist)[a-z_]*\.sv$$')

.PHONY: test-rename test-rename-build

test-rename-build: $(RENAME_OUT)/full/Vgw_rename_tb $(RENAME_OUT)/small/Vgw_rename_tb \
  $(RENAME_OUT)/full/Vgw_freelist_tb $(RENAME_OUT)/small/Vgw_freelist_tb

$(RENAME_OUT)/%/Vgw_rename_tb: $(RENAME_TB_SRC) rtl/gw_%.f rtl/cfg/%/gw_cfg.svh rtl/gw_pkg.sv \
    $(wildcard rtl/gw_rat*.sv rtl/gw_freelist*.sv rtl/gw_acct*.sv)
	@mkdir -p $(@D)
	$(RENAME_VERILATOR) $(RENAME_VFLAGS) +incdir+rtl/cfg/$* --top-module gw_rename_tb --Mdir $(@D) \
	  $(call rename_rtl,$*) $(RENAME_TB_SRC) >$(@D)/build.out 2>&1 || (cat $(@D)/build.out; exit 1)

$(RENAME_OUT)/%/Vgw_freelist_tb: dv/rename/gw_freelist_tb.sv rtl/gw_%.f rtl/cfg/%/gw_cfg.svh \
    rtl/gw_pkg.sv $(wildcard rtl/gw_freelist*.sv)
	@mkdir -p $(@D)/freelist
	$(RENAME_VERILATOR) $(RENAME_VFLAGS) +incdir+rtl/cfg/$* --top-module gw_freelist_tb \
	  --Mdir $(@D)/freelist -o ../Vgw_freelist_tb $(call freelist_rtl,$*) dv/rename/gw_freelist_tb.sv \
	  >$(@D)/freelist/build.out 2>&1 || (cat $(@D)/freelist/build.out; exit 1)

test-rename: test-rename-build
	@for seed in $(RENAME_SEEDS); do \
	  echo "gw_rename_tb full seed $$seed"; \
	  $(RENAME_OUT)/full/Vgw_rename_tb $(RENAME_RUN) +seed=$$seed +scale=$(RENAME_SCALE) \
	    $(call rename_cover,$(RENAME_OUT)/full/seed$$seed.out) >$(RENAME_OUT)/full/seed$$seed.out 2>&1; status=$$?; \
	  cat $(RENAME_OUT)/full/seed$$seed.out; [ $$status -eq 0 ] || exit 1; \
	done
	@for seed in $(RENAME_SMALL_SEEDS); do \
	  echo "gw_rename_tb small seed $$seed"; \
	  $(RENAME_OUT)/small/Vgw_rename_tb $(RENAME_RUN) +seed=$$seed +scale=$(RENAME_SCALE) \
	    $(call rename_cover,$(RENAME_OUT)/small/seed$$seed.out) >$(RENAME_OUT)/small/seed$$seed.out 2>&1; status=$$?; \
	  cat $(RENAME_OUT)/small/seed$$seed.out; [ $$status -eq 0 ] || exit 1; \
	done
	@for build in full small; do \
	  seeds="$(FREELIST_SEEDS)"; [ $$build = small ] && seeds="$(FREELIST_SMALL_SEEDS)"; \
	  for seed in $$seeds; do \
	    echo "gw_freelist_tb $$build seed $$seed"; \
	    $(RENAME_OUT)/$$build/Vgw_freelist_tb $(RENAME_RUN) +seed=$$seed +scale=$(RENAME_SCALE) \
	      $(call rename_cover,$(RENAME_OUT)/$$build/freelist-seed$$seed.out) \
	      >$(RENAME_OUT)/$$build/freelist-seed$$seed.out 2>&1; status=$$?; \
	    tail -n 3 $(RENAME_OUT)/$$build/freelist-seed$$seed.out; [ $$status -eq 0 ] || exit 1; \
	    grep -q '^PASS' $(RENAME_OUT)/$$build/freelist-seed$$seed.out || exit 1; \
	  done; \
	done

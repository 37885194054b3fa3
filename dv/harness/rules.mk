GW_ROOT ?= $(CURDIR)
export GW_ROOT

TOP_VERILATOR ?= verilator
TOP_HARNESS := $(wildcard dv/harness/tb_*.cc)
TOP_ISS_SRCS := $(wildcard dv/harness/rv_decode.cc dv/harness/commit_log.cc)
TOP_HEADERS := $(wildcard dv/harness/*.h) sw/include/gw_regs.h
TOP_SOURCES := $(TOP_HARNESS) $(TOP_ISS_SRCS)

# ccache keeps the objects that a one-line RTL change leaves alone
OBJCACHE ?= $(shell command -v ccache)
export OBJCACHE
export CCACHE_BASEDIR := $(GW_ROOT)

# random initial state needs unique X values at build time and +verilator+rand+reset+2 at run time
TOP_VFLAGS := --cc --exe -j 2 --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module gw_tb_top -y $(GW_ROOT)/rtl
# gcc levels go through OPT_* alone, because an -O in -CFLAGS comes later on the command line and wins
TOP_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
TOP_MAKEFLAGS := $(TOP_OPT) OBJCACHE=$(OBJCACHE)

# full model in eight groups, four compiled at a time
TOP_VFLAGS_full := --output-groups 8
TOP_BUILD_JOBS ?= 4

# Mutant rows rebuild the small model many times. Its .cpp files are compiled one by one, because
# a one-line fault changes only a few of them and ccache returns the rest.
TOP_VFLAGS_small := --output-groups 0

# coverage builds sit in their own folders, so that make test and make coverage do not rebuild each other
TOP_COV := $(if $(COVERAGE),-cov)
TOP_VFLAGS_COV := $(if $(COVERAGE),$(COVERAGE_VFLAGS))
TOP_COV_SOURCES := $(if $(COVERAGE),$(COVERAGE_BINDS))

# each build has its own folder, and the harness takes every size from that build's gw_cfg.svh
# through a generated gw_cfg.h.  arguments: build name, output folder
define top_model
$(2)/gw_cfg.h: rtl/cfg/$(1)/gw_cfg.svh
	@mkdir -p $(2)
	sed 's/^`/#/' $$< > $$@

$(shell mkdir -p $(2)/obj; echo '$(TOP_SOURCES)' | cmp -s - $(2)/obj/sources.list || echo '$(TOP_SOURCES)' >$(2)/obj/sources.list)

# the harness recompiles alone, and only an RTL change or a new source file runs Verilator again
$(2)/obj/Vgw_tb_top.mk: $(wildcard rtl/*.sv rtl/cfg/$(1)/*.svh) rtl/gw_$(1).f dv/tb/gw_tb_top.sv \
    $(wildcard dv/sva/*) $(2)/obj/sources.list dv/harness/rules.mk $(if $(COVERAGE),$(COVERAGE_BINDS) dv/coverage/rules.mk)
	@mkdir -p $(2)/obj
	$(TOP_VERILATOR) $(TOP_VFLAGS) $(TOP_VFLAGS_$(1)) $(TOP_VFLAGS_COV) -Mdir $(2)/obj \
	  -CFLAGS "-std=c++17 -I$(GW_ROOT)/dv/harness -I$(GW_ROOT)/sw/include -I$(GW_ROOT)/$(2)" \
	  -f rtl/gw_$(1).f -f dv/sva/gw_sva.f dv/tb/gw_tb_top.sv $(TOP_COV_SOURCES) $(abspath $(TOP_SOURCES)) -o Vgw_tb_top >$(2)/verilate.log 2>&1 \
	  || (tail -30 $(2)/verilate.log; exit 1)
	@touch $$@

$(2)/obj/Vgw_tb_top: $(2)/obj/Vgw_tb_top.mk $(2)/gw_cfg.h $(TOP_SOURCES) $(TOP_HEADERS)
	$(MAKE) -s -C $(2)/obj -f Vgw_tb_top.mk -j $(TOP_BUILD_JOBS) $(TOP_MAKEFLAGS) >$(2)/build.log 2>&1 \
	  || (grep -E -m20 'error|Error' $(2)/build.log; exit 1)
endef

TOP_OUT := build/top$(TOP_COV)
TOP_OBJ := $(TOP_OUT)/obj
TOP_BIN := $(TOP_OBJ)/Vgw_tb_top
TOP_LOGS := $(TOP_OUT)/logs
$(eval $(call top_model,full,$(TOP_OUT)))

SMALL_OUT := build/top-small$(TOP_COV)
SMALL_BIN := $(SMALL_OUT)/obj/Vgw_tb_top
SMALL_LOGS := $(SMALL_OUT)/logs
$(eval $(call top_model,small,$(SMALL_OUT)))

TOP_SMOKE := idle:1 smoke:1 smoke:2
TOP_ISS := iss:1 iss:2
TOP_JOBS ?= 8

# every-cycle checks listed as known failing, for runs that do not go through top_runs.py
TOP_KNOWN_CHECKS := $(addprefix --known-check=,$(shell sed -n 's/^check //p' dv/harness/known_failing.txt))

# random and measurement run lists, kept apart so that editing them does not run Verilator again
include dv/harness/runs.mk

# the small build (two threads, 24 registers per file) runs the same reference model
TOP_SMALL := idle:1 smoke:1 smoke:2 single:1 stress:1 park:1 park:2 reset:1 caps:1 caps-low:1 caps-low:2 \
  stress@rand:12 head-div-wait:1 head-late-report:1

# directed runs; a run listed in known_failing.txt is a known issue and does not fail the target
TOP_DIRECTED := corner-meet:1 corner-ckpt-full:1 corner-cap-lower:1 corner-replay-flush:1 corner-park-release:1 \
  dr01-late-restore:1 dr05-trap-park:1 dr13-park-commit:1 r2-2-park-queue:1 r2-4-div-bound:1 branch4-1t:1 \
  corner-cap-lower-t1:1 corner-cap-lower-t2:1 corner-cap-lower-t3:1 \
  dr05-trap-park-t1:1 dr05-trap-park-t2:1 dr05-trap-park-t3:1 head-div-wait:1 head-late-report:1

.PHONY: top-build top-small-build test-top-smoke test-top-random test-top-measure test-top-iss test-top-small \
  test-top-directed

top-build: $(TOP_BIN)

top-small-build: $(SMALL_BIN)

# each run is test:seed or test:seed:cycles, with @rand for a random initial state, and prints one line.
# arguments: runs, runner options, then the binary and log folder of a build other than the full one
define top_run
	@python3 dv/harness/top_runs.py --bin $(or $(3),$(TOP_BIN)) --logs $(or $(4),$(TOP_LOGS)) --jobs $(TOP_JOBS) $(2) $(1)
endef

test-top-smoke: $(TOP_BIN)
	$(call top_run,$(TOP_SMOKE))

test-top-random: $(TOP_BIN)
	$(call top_run,$(TOP_RANDOM),$(TOP_RANDOM_LIMITS))

test-top-measure: $(TOP_BIN)
	$(call top_run,$(TOP_MEASURE),--worst)

test-top-iss: $(TOP_BIN)
	$(MAKE) -s -f dv/iss/rules.mk iss-logs
	$(call top_run,$(TOP_ISS))

test-top-small: $(SMALL_BIN)
	$(call top_run,$(TOP_SMALL),,$(SMALL_BIN),$(SMALL_LOGS))

test-top-directed: $(TOP_BIN)
	$(call top_run,$(TOP_DIRECTED))

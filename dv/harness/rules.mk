GW_ROOT ?= $(CURDIR)
export GW_ROOT

TOP_OUT := build/top
TOP_OBJ := $(TOP_OUT)/obj
TOP_BIN := $(TOP_OBJ)/Vgw_tb_top
TOP_LOGS := $(TOP_OUT)/logs
TOP_VERILATOR ?= verilator
TOP_HARNESS := $(wildcard dv/harness/tb_*.cc)
TOP_ISS_SRCS := $(wildcard dv/harness/rv_decode.cc dv/harness/commit_log.cc)
TOP_HEADERS := $(wildcard dv/harness/*.h) sw/include/gw_regs.h
TOP_RTL := $(wildcard rtl/*.sv rtl/cfg/full/*.svh) rtl/gw_full.f dv/tb/gw_tb_top.sv

# random initial state needs unique X values at build time and +verilator+rand+reset+2 at run time
TOP_VFLAGS := --cc --exe -j 2 --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module gw_tb_top -y $(GW_ROOT)/rtl \
  -CFLAGS "-O2 -std=c++17 -I$(GW_ROOT)/dv/harness -I$(GW_ROOT)/sw/include" -Mdir $(TOP_OBJ)
TOP_MAKEFLAGS := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2

TOP_SMOKE := idle:1 smoke:1 smoke:2
TOP_ISS := iss:1 iss:2
TOP_JOBS ?= 8

# random and measurement run lists, kept apart so that editing them does not run Verilator again
include dv/harness/runs.mk

.PHONY: top-build test-top-smoke test-top-random test-top-measure test-top-iss

top-build: $(TOP_BIN)

# the harness recompiles alone, and only an RTL change or a new source file runs Verilator again
TOP_LIST := $(TOP_OBJ)/sources.list
TOP_SOURCES := $(TOP_HARNESS) $(TOP_ISS_SRCS)
$(shell mkdir -p $(TOP_OBJ); echo '$(TOP_SOURCES)' | cmp -s - $(TOP_LIST) || echo '$(TOP_SOURCES)' >$(TOP_LIST))

$(TOP_OBJ)/Vgw_tb_top.mk: $(TOP_RTL) $(TOP_LIST) dv/harness/rules.mk
	@mkdir -p $(TOP_OBJ)
	$(TOP_VERILATOR) $(TOP_VFLAGS) -f rtl/gw_full.f dv/tb/gw_tb_top.sv \
	  $(abspath $(TOP_HARNESS) $(TOP_ISS_SRCS)) -o Vgw_tb_top >$(TOP_OUT)/verilate.log 2>&1 \
	  || (tail -30 $(TOP_OUT)/verilate.log; exit 1)
	@touch $@

$(TOP_BIN): $(TOP_OBJ)/Vgw_tb_top.mk $(TOP_HARNESS) $(TOP_ISS_SRCS) $(TOP_HEADERS)
	$(MAKE) -s -C $(TOP_OBJ) -f Vgw_tb_top.mk -j 2 $(TOP_MAKEFLAGS) >$(TOP_OUT)/build.log 2>&1 \
	  || (grep -E -m20 'error|Error' $(TOP_OUT)/build.log; exit 1)

# each run is test:seed or test:seed:cycles, with @rand for a random initial state, and prints one line
define top_run
	@python3 dv/harness/top_runs.py --bin $(TOP_BIN) --logs $(TOP_LOGS) --jobs $(TOP_JOBS) $(2) $(1)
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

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
TOP_RANDOM := smoke:3 smoke:4 single:1 single:2 stress:1 stress:2 stress:3 reset:1 reset:2 caps:1 \
  smoke@rand:11 stress@rand:12 reset@rand:13
TOP_MEASURE := measure-1t:1 measure-4t:1 measure-mispredict:1 measure-isolation:1
TOP_ISS := iss:1 iss:2
TOP_DIRECTED := corner-meet:1 corner-ckpt-full:1 corner-cap-lower:1 corner-replay-flush:1 corner-park-release:1 \
  dr01-late-restore:1 dr05-trap-park:1 dr13-park-commit:1 r2-2-park-queue:1 r2-4-div-bound:1 branch4-1t:1
TOP_KNOWN_FAILING := dv/harness/known_failing.txt

.PHONY: top-build test-top-smoke test-top-random test-top-measure test-top-iss test-top-directed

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

# each run is test:seed, with @rand for a random initial state, and prints one line
define top_run
	@mkdir -p $(TOP_LOGS); pass=0; fail=0; \
	for run in $(1); do \
	  name=$${run%%:*}; seed=$${run##*:}; test=$${name%%@*}; extra=""; \
	  case $$name in *@rand) extra="+verilator+rand+reset+2 +verilator+seed+$$seed";; esac; \
	  log=$(TOP_LOGS)/$$name-$$seed.log; start=$$(date +%s); \
	  if $(TOP_BIN) --test=$$test --seed=$$seed $$extra >$$log 2>&1; then \
	    pass=$$((pass+1)); result=PASS; detail=""; \
	  else \
	    fail=$$((fail+1)); result=FAIL; \
	    detail="$$log: $$(grep -m1 -E '^(ERROR|%Error|MISSED)' $$log || tail -1 $$log)"; \
	  fi; \
	  measure=$$(grep -h '^MEASURE' $$log | sed 's/^MEASURE //'); \
	  echo "$$result $$name seed $$seed $$(( $$(date +%s) - start ))s$${measure:+ $$measure}$${detail:+ $$detail}"; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

test-top-smoke: $(TOP_BIN)
	$(call top_run,$(TOP_SMOKE))

test-top-random: $(TOP_BIN)
	$(call top_run,$(TOP_RANDOM))

test-top-measure: $(TOP_BIN)
	$(call top_run,$(TOP_MEASURE))

test-top-iss: $(TOP_BIN)
	$(MAKE) -s -f dv/iss/rules.mk iss-logs
	$(call top_run,$(TOP_ISS))

# A directed run that fails is a known issue only when its name is in known_failing.txt.
test-top-directed: $(TOP_BIN)
	@$(MAKE) --no-print-directory -f dv/harness/rules.mk top-directed-runs > $(TOP_OUT)/directed.out 2>&1; \
	cat $(TOP_OUT)/directed.out; status=0; \
	for name in $$(grep -oE '^FAIL [a-z0-9-]+' $(TOP_OUT)/directed.out | cut -d' ' -f2); do \
	  if grep -qx "$$name" $(TOP_KNOWN_FAILING); then echo "known issue: $$name fails"; \
	  else echo "$$name failed"; status=1; fi; \
	done; \
	for name in $$(grep -oE '^PASS [a-z0-9-]+' $(TOP_OUT)/directed.out | cut -d' ' -f2); do \
	  grep -qx "$$name" $(TOP_KNOWN_FAILING) && echo "note: $$name passes and can leave $(TOP_KNOWN_FAILING)"; \
	done; \
	test $$(grep -cE '^(PASS|FAIL) ' $(TOP_OUT)/directed.out) -eq $(words $(TOP_DIRECTED)) || status=1; \
	exit $$status

.PHONY: top-directed-runs
top-directed-runs: $(TOP_BIN)
	$(call top_run,$(TOP_DIRECTED))

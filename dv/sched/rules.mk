SCHED_OUT := build/vsched$(if $(COVERAGE),-cov)
SCHED_VERILATOR ?= verilator
SCHED_SEEDS ?= 1 2 3 4
SCHED_SMALL_SEEDS ?= 5 6
SCHED_SCALE ?= 1
SCHED_JOBS ?= 2

# gcc levels go through OPT_* alone, because an -O in -CFLAGS comes later on the command line and wins.
# The slow files are compiled without optimization. In a coverage build they hold one function that
# registers every coverage point and runs once, and at -O1 gcc spends most of the build on it.
SCHED_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
SCHED_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique $(addprefix -MAKEFLAGS ,$(SCHED_OPT)) $(if $(COVERAGE),$(COVERAGE_VFLAGS))
SCHED_RUN := +verilator+rand+reset+2

# the three units and their submodules, in the order of the shipped file lists
sched_rtl = $(shell sed -n 's|^$${GW_ROOT}/||p' rtl/gw_$(1).f | grep -E '/gw_(pkg|busy|sched|replay)[a-z_]*\.sv$$')
SCHED_TB_SRC := dv/common/gw_tb_random_pkg.sv dv/sched/gw_sched_ref_pkg.sv dv/sched/gw_sched_tb.sv

.PHONY: test-sched test-sched-build sched-eqy

test-sched-build: $(SCHED_OUT)/full/Vgw_sched_tb $(SCHED_OUT)/small/Vgw_sched_tb

$(SCHED_OUT)/%/Vgw_sched_tb: $(SCHED_TB_SRC) rtl/gw_%.f rtl/cfg/%/gw_cfg.svh rtl/gw_pkg.sv \
    $(wildcard rtl/gw_busy.sv rtl/gw_sched*.sv rtl/gw_replay.sv)
	@mkdir -p $(@D)
	$(SCHED_VERILATOR) $(SCHED_VFLAGS) +incdir+rtl/cfg/$* --top-module gw_sched_tb --Mdir $(@D) \
	  $(call sched_rtl,$*) $(SCHED_TB_SRC) >$(@D)/build.out 2>&1 || (tail -n 40 $(@D)/build.out; exit 1)

# every seed runs, SCHED_JOBS at a time, and the target fails if any seed failed or left no summary
SCHED_RUNS = $(addprefix full:,$(SCHED_SEEDS)) $(addprefix small:,$(SCHED_SMALL_SEEDS))
sched_log = build=$${run%%:*}; seed=$${run\#\#*:}; log=$(SCHED_OUT)/$$build/seed$$seed.out

test-sched: test-sched-build
	@for run in $(SCHED_RUNS); do $(sched_log); rm -f $$log $${log%.out}.status; done
	@printf '%s\n' $(SCHED_RUNS) | xargs -r -P $(SCHED_JOBS) -I{} sh -c 'run={}; $(sched_log); \
	  $(SCHED_OUT)/$$build/Vgw_sched_tb $(SCHED_RUN) +verilator+seed+$$seed +seed=$$seed +scale=$(SCHED_SCALE) \
	    +verilator+coverage+file+$${log%.out}.dat >$$log 2>&1; echo $$? >$${log%.out}.status'
	@fail=0; \
	for run in $(SCHED_RUNS); do \
	  $(sched_log); status=$$(cat $${log%.out}.status 2>/dev/null); \
	  echo "gw_sched_tb $$build seed $$seed:"; grep -E '^(PASS|FAIL)' $$log 2>/dev/null | sed 's/^/  /'; \
	  grep -m 10 -E '^ERROR|%Error|Assertion' $$log 2>/dev/null | sed 's/^/  /'; \
	  grep -h 'passed,' $$log 2>/dev/null || { echo "  no summary, see $$log"; fail=1; }; \
	  [ "$$status" = 0 ] || { echo "  exit status $${status:-missing}"; fail=1; }; \
	done; \
	exit $$fail

# eqy of the split gw_sched against the single module, outside CI (make sched-eqy)
# The match file places the registers of the single module of 7f12961 one level down in the
# split, so it holds for that revision only.
SCHED_EQY_REV ?= 7f12961
SCHED_EQY_BUILD ?= small
EQY_JOBS ?= 2
sched-eqy:
	bash syn/eqy_rev.sh -b $(SCHED_EQY_BUILD) -j $(EQY_JOBS) -l $(SCHED_EQY_REV) -s dv/sched/eqy_match.txt gw_sched

ROB_OUT := build/vrob$(if $(COVERAGE),-cov)
ROB_VERILATOR ?= verilator
ROB_SEEDS ?= 1 2 3
ROB_SMALL_SEEDS ?= 4 5
ROB_SCALE ?= 5
# the slow files run once at start-up, so they are compiled without optimization
ROB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
ROB_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique $(addprefix -MAKEFLAGS ,$(ROB_OPT)) $(if $(COVERAGE),$(COVERAGE_VFLAGS))
# assertion failures are counted from the log, so the run goes on past the first
ROB_RUN := +verilator+rand+reset+2 +verilator+error+limit+1000000

# the unit and its submodule, taken from the shipped file lists
rob_rtl = $(shell sed -n 's|^$${GW_ROOT}/||p' rtl/gw_$(1).f | grep -E '/gw_(pkg|rob)[a-z_]*\.sv$$')
ROB_TB_SRC := dv/common/gw_tb_random_pkg.sv dv/rob/gw_rob_ref_pkg.sv dv/rob/gw_rob_tb.sv

.PHONY: test-rob test-rob-build

test-rob-build: $(ROB_OUT)/full/Vgw_rob_tb $(ROB_OUT)/small/Vgw_rob_tb

$(ROB_OUT)/%/Vgw_rob_tb: $(ROB_TB_SRC) rtl/gw_%.f rtl/cfg/%/gw_cfg.svh rtl/gw_pkg.sv $(wildcard rtl/gw_rob*.sv)
	@mkdir -p $(@D)
	$(ROB_VERILATOR) $(ROB_VFLAGS) +incdir+rtl/cfg/$* --top-module gw_rob_tb --Mdir $(@D) \
	  $(call rob_rtl,$*) $(ROB_TB_SRC) >$(@D)/build.out 2>&1 || (tail -n 40 $(@D)/build.out; exit 1)

# every run goes ahead, and the target fails on a failed check, an assertion or a missing summary
ROB_RUNS = $(addprefix full:,$(ROB_SEEDS)) $(addprefix small:,$(ROB_SMALL_SEEDS))

test-rob: test-rob-build
	@fail=0; \
	for run in $(ROB_RUNS); do \
	  build=$${run%%:*}; seed=$${run##*:}; log=$(ROB_OUT)/$$build/seed$$seed.out; \
	  $(ROB_OUT)/$$build/Vgw_rob_tb $(ROB_RUN) +seed=$$seed +scale=$(ROB_SCALE) \
	    +verilator+coverage+file+$${log%.out}.dat >$$log 2>&1; status=$$?; \
	  asserts=$$(grep 'Assertion failed' $$log | grep -vc 'gw_rob_tb FAILED'); \
	  echo "gw_rob_tb $$build seed $$seed: exit $$status, $$asserts assertion failures"; \
	  grep -E '^  |^total|^ERROR' $$log | head -n 80; \
	  grep -q '^gw_rob_tb PASSED' $$log || { echo "  no pass line, see $$log"; fail=1; }; \
	  [ $$status -eq 0 -a $$asserts -eq 0 ] || fail=1; \
	done; \
	exit $$fail

# the gw_rob rows of the mutant and planted-fault tables, each in its own copy of the tree, outside CI.
# A row passes when the testbench's own checks fail on it, whatever the RTL assertions say.
ROB_FAULT_ROWS ?= mutants:M02 mutants:M04 faults:F1 faults:F2
ROB_FAULT_BUILD ?= small

.PHONY: test-rob-faults

test-rob-faults:
	@fail=0; \
	for row in $(ROB_FAULT_ROWS); do \
	  table=$${row%%:*}; id=$${row##*:}; work=$(BUILD)/rob-faults/$$id; \
	  line=$$(awk -F'\t' -v id=$$id '$$1 == id' dv/$$table/$$table.tsv); \
	  if [ $$table = faults ]; then fields="3 4 5 6"; else fields="2 3 5 6"; fi; \
	  set -- $$fields; \
	  file=$$(printf "%s\n" "$$line" | cut -f$$1); at=$$(printf "%s\n" "$$line" | cut -f$$2); \
	  old=$$(printf "%s\n" "$$line" | cut -f$$3); new=$$(printf "%s\n" "$$line" | cut -f$$4); \
	  bash dv/mutants/apply.sh $(GW_ROOT) $$work "$$file" "$$at" "$$old" "$$new" $(BUILD)/rob-faults/$$id-log \
	    || { echo "$$id: not applied"; fail=1; continue; }; \
	  ( cd $$work && nice $(MAKE) --no-print-directory GW_ROOT=$$work build/vrob/$(ROB_FAULT_BUILD)/Vgw_rob_tb ) \
	    >$(BUILD)/rob-faults/$$id-log/build.out 2>&1 || { echo "$$id: build failed"; fail=1; continue; }; \
	  $$work/build/vrob/$(ROB_FAULT_BUILD)/Vgw_rob_tb $(ROB_RUN) +seed=1 >$(BUILD)/rob-faults/$$id-log/run.out 2>&1; \
	  errors=$$(sed -n 's/^total .*, \([0-9]*\) errors$$/\1/p' $(BUILD)/rob-faults/$$id-log/run.out); \
	  echo "$$id on $$file: $${errors:-no} failed checks, first: $$(grep -m1 '^ERROR' $(BUILD)/rob-faults/$$id-log/run.out)"; \
	  [ "$${errors:-0}" -gt 0 ] || fail=1; \
	done; \
	exit $$fail

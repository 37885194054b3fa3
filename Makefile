GW_ROOT := $(CURDIR)
export GW_ROOT
BUILD   := $(GW_ROOT)/build
FULL_F  := rtl/gw_full.f
SMALL_F := rtl/gw_small.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all ci lint elab test model formal formal-cover formal-owner-prove formal-ckpt-prove formal-owner-steps \
  formal-owner-deep formal-owner-pdr coverage mutants mutants-ci mutant-eqy sva-faults synth pnr clean

all: lint elab test

include dv/coverage/rules.mk
include dv/iss/rules.mk
include dv/model/rules.mk
include dv/caps/rules.mk
include dv/rename/rules.mk
include dv/sched/rules.mk
include dv/rob/rules.mk
include dv/harness/rules.mk
include dv/caps/measure.mk
include syn/rules.mk

TEST_TARGETS := iss-check test-capctl test-csr test-rename test-sched test-rob test-top-smoke test-top-random test-top-small \
  test-top-iss test-top-measure-known test-top-directed test-top-caps

test: $(TEST_TARGETS)

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(FULL_F) --top-module gw_top
	$(VERILATOR) --lint-only -Wall -f $(SMALL_F) --top-module gw_top

lint-slang:
	$(SLANG) -q -f $(FULL_F) --top gw_top
	$(SLANG) -q -f $(SMALL_F) --top gw_top

# every RTL file must be left unchanged by the formatter with the project's flags
lint-format:
	@status=0; for file in $(wildcard rtl/*.sv); do \
	  $(VERIBLE_FORMAT) --flagfile=rtl/verible_format.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "$$file is not formatted"; status=1; }; \
	done; exit $$status

# latches, combinational loops and multiply driven nets fail in yosys itself.
# read_slang ties an undriven net to x, which shows up as a module-level x connection.
ELAB_SCRIPT = proc; flatten; opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

define elab_build
	$(YOSYS) -q -l $(BUILD)/elab/$(1).log -p "read_slang -f rtl/gw_$(1).f --top gw_top; $(ELAB_SCRIPT); write_rtlil $(BUILD)/elab/$(1).il"
	@if grep -nE "^  connect .*'[01]*x" $(BUILD)/elab/$(1).il; then echo "undriven nets in the $(1) build"; exit 1; fi
endef

elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_build,small)
	$(call elab_build,full)

# A measured target that is missed is a known issue listed in dv/harness/known_missed.txt.
# Any other failure of a measurement run, an incomplete measurement and a miss not on that list fail.
test-top-measure-known: top-build
	@$(MAKE) --no-print-directory test-top-measure > $(TOP_OUT)/measure.out 2>&1; \
	cat $(TOP_OUT)/measure.out; \
	for log in $(TOP_LOGS)/measure-*.log; do \
	  grep -q '^summary .* errors=0' $$log || { echo "$$log did not complete cleanly"; exit 1; }; \
	  ! grep -q 'result=incomplete' $$log || { echo "$$log has a measurement without a window"; exit 1; }; \
	done; \
	missed=$$(grep -ohE 'name=[a-z0-9_]+ .*result=missed' $(TOP_LOGS)/measure-*.log | cut -d' ' -f1 | cut -d= -f2); \
	for name in $$missed; do \
	  grep -qx "$$name" dv/harness/known_missed.txt || { echo "$$name missed its target"; exit 1; }; \
	  echo "known issue: $$name missed its target"; \
	done; \
	test $$(ls $(TOP_LOGS)/measure-*.log | wc -l) -eq $(words $(TOP_MEASURE))

# proofs on the small build, each task under its own time limit, two solvers at once.
# A failed, undecided or timed-out task fails the target.
FORMAL_JOBS ?= 2
FORMAL_TASKS := gw_owner-bmc gw_owner-cover gw_pick_progress-prove gw_ckpt_hold-prove gw_rob_chain-bmc \
  gw_poison_live-bmc
FORMAL_COVER := gw_pick_progress-cover gw_ckpt_hold-cover gw_rob_chain-cover gw_poison_live-cover

formal:
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_TASKS))

# reachability of the unit harnesses, outside CI
formal-cover:
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_COVER))

# ownership at the proof sizes of formal/cfg: the base case, then the induction step of each group
# of assertions, which together make the unbounded proof
formal-owner-prove: formal-gw_owner-base formal-owner-steps

formal-ckpt-prove: formal-gw_ckpt_hold-prove

# ownership from reset through a whole register lifetime, and the covers that show it fits
formal-owner-deep: formal-gw_owner-deep formal-gw_owner-life

# abc pdr on every assertion with the invariants, and on the ownership assertions alone
formal-owner-pdr: formal-gw_owner-pdr formal-gw_owner-pdrown

# Each entry names a group of assertions (an awk pattern on the whole name) and the number asked in
# one query. Entries with @ are proved in the step after from the per-register and per-entry parts
# named after the @, which are proved without such help. Patterns avoid backslashes, which awk -v
# would eat.
STEP_TIMEOUT ?= 1200
OWNER_PARTS := g_(int|fp)_reg.*|g_thread.*a_(member|repeat)|a_(cmt_range|cmt_fp_range|item)
OWNER_STEP_GROUPS := g_window.* \
  a_(r2_shares|pre_range|int_pre|fp_pre|count|item|spec|claim|cmt_range|cmt_fp_range|spec_range|mask_inflight):1 \
  g_old.0.*:7 g_old.1.*:7 g_snap.*:8 \
  g_thread.*a_member:12 g_thread.*a_repeat:13 g_thread.*a_map_owned:7 g_mask.*:12 g_(int|fp)_reg.*:12 \
  u_freelist.u_(int|fp).a_release_once:1 \
  u_freelist.u_(int|fp).a_(inflight_disjoint|owner_unique|pre_prefix|pre_supply|r1_not_flushed|start_free_ckpt|take_free|zero_fixed):6 \
  u_rat.*:6 \
  g_thread.*a_map_inject:7@$(OWNER_PARTS) \
  a_spec_owned@a_spec|g_thread.*a_map_owned \
  a_(int_owner|fp_owner|cmt_unique):1@$(OWNER_PARTS)
OWNER_SOURCES := cfg/gw_cfg.svh ../rtl/gw_pkg.sv ../rtl/gw_freelist_file.sv ../rtl/gw_freelist.sv \
  ../rtl/gw_rat_ckpt.sv ../rtl/gw_rat.sv gw_formal_reset.sv gw_owner.sv

formal-owner-steps:
	@mkdir -p $(BUILD)/formal
	cd formal && STEP_GROUPS='$(OWNER_STEP_GROUPS)' nice -n 10 ./gw_step_check.sh $(BUILD)/formal/gw_owner-steps \
	  $(STEP_TIMEOUT) $(FORMAL_JOBS) gw_owner "read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_INVARIANTS \
	  $(notdir $(OWNER_SOURCES:%.svh=)) --top gw_owner" $(OWNER_SOURCES)

formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal && nice -n 10 sby -f -d $(BUILD)/formal/$* $(call formal_sby,$*) $(lastword $(subst -, ,$*)) \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -h 'summary: Elapsed clock time\|DONE' $(BUILD)/formal/$*.log

formal_sby = $(subst -$(lastword $(subst -, ,$(1))),,$(1)).sby

# deliberate one-line faults, each applied to a copy of the tree and run against its row's test.
# The copies build their models with their own flags, so no build of this tree comes first.
MUTANT_JOBS ?= 4

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh dv/mutants/mutants.tsv
	@cut -f1 dv/mutants/waived.tsv > $(BUILD)/mutants/waived.ids
	@awk -F'\t' 'NR == FNR {waived[$$1] = 1; next} \
	  $$2 == "killed" {killed++; next} \
	  $$2 == "survived" && ($$1 in waived) {kept++; next} \
	  {print $$1 " " $$2 " against " $$3 ": " $$4; bad++} \
	  END {printf "%d killed, %d waived, %d failed\n", killed, kept, bad; exit bad > 0 || killed + kept == 0}' \
	  $(BUILD)/mutants/waived.ids $(BUILD)/mutants/results.tsv

mutants-ci: mutants

# planted faults, one per assertion, each in its own copy of the tree (make sva-faults FAULTS=F3)
# The runs must first pass on the unchanged tree, or a failure under a fault would prove nothing.
FAULT_JOBS ?= 2
FAULT_RUNS = $(shell tail -n +2 dv/faults/faults.tsv | cut -f7 | sort -u)

sva-faults:
	$(MAKE) --no-print-directory test-top-small TOP_SMALL="$(FAULT_RUNS)"
	FAULT_JOBS=$(FAULT_JOBS) bash dv/faults/run.sh dv/faults/faults.tsv $(FAULTS)

# eqy of one row on its own unit, outside CI (make mutant-eqy MUTANT=M19)
MUTANT_BUILD ?= small
mutant-eqy:
	bash syn/eqy_rev.sh -b $(MUTANT_BUILD) -m $(MUTANT)

# CI runs every part below, several at once, and ends on the line "N passed, M failed".
# Parts that share a build wait for it, and a part whose build failed counts as failed.
CI_JOBS ?= 4
# Parts start in the order of CI_PARTS as slots free up, longest first. The caps and rename parts
# build their configurations side by side in their own two jobs, because a part's make can
# otherwise take a second job only when another part has ended. The top-level tests follow the
# full coverage model, and the mutants build their models in their own copies of the tree.
CI_FIRST := test-capctl test-rename top-build mutants-ci test-sched test-top-caps test-top-measure-known \
  test-top-random
CI_PARTS := $(CI_FIRST) top-small-build formal elab lint $(filter-out $(CI_FIRST),$(TEST_TARGETS))
CI_PART_JOBS := test-capctl test-rename
CI_TOP_PARTS := $(filter test-top-%,$(filter-out test-top-small%,$(CI_PARTS)))

$(addprefix ci-,$(CI_TOP_PARTS)): ci-top-build
$(addprefix ci-,$(filter test-top-small%,$(CI_PARTS))): ci-top-small-build
ci-test-top-iss: ci-iss-check

# the builds and tests of make test run with coverage in CI, and the coverage part reads their runs
CI_PARTS += coverage
CI_COVERAGE_PARTS := top-build top-small-build $(TEST_TARGETS) coverage
$(addprefix ci-,$(CI_COVERAGE_PARTS)): export COVERAGE := 1
ci-coverage: export COVERAGE_REUSE := 1
ci-coverage: $(addprefix ci-,$(TEST_TARGETS))

ci:
	@rm -rf $(BUILD)/ci
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); \
	CI_START=$$start $(MAKE) -k -j$(CI_JOBS) --no-print-directory $(addprefix ci-,$(CI_PARTS)); \
	passed=$$(ls $(BUILD)/ci | grep -c '\.pass$$'); \
	echo "wall time $$(( $$(date +%s) - start ))s"; \
	echo "$$passed passed, $$(( $(words $(CI_PARTS)) - passed )) failed"; \
	test $$passed -eq $(words $(CI_PARTS))

ci-%:
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); from="from $$(( start - $${CI_START:-$$start} ))s"; \
	if $(MAKE) $(if $(filter $*,$(CI_PART_JOBS)),-j2) --no-print-directory $* >$(BUILD)/ci/$*.log 2>&1; then \
	  touch $(BUILD)/ci/$*.pass; echo "PASS $* $$(( $$(date +%s) - start ))s $$from"; \
	else \
	  echo "FAIL $* $$(( $$(date +%s) - start ))s $$from, last lines of $(BUILD)/ci/$*.log:"; \
	  tail -n 15 $(BUILD)/ci/$*.log; exit 1; \
	fi

clean:
	rm -rf $(BUILD)

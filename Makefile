GW_ROOT := $(CURDIR)
export GW_ROOT
BUILD   := $(GW_ROOT)/build
FULL_F  := rtl/gw_full.f
SMALL_F := rtl/gw_small.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all ci lint elab test model formal coverage mutants synth pnr clean

all: lint elab test

# the command that CI runs
ci: lint elab test mutants-ci

include dv/iss/rules.mk
include dv/model/rules.mk
include dv/caps/rules.mk
include dv/rename/rules.mk
include dv/sched/rules.mk
include dv/harness/rules.mk
include dv/caps/measure.mk
include syn/rules.mk

TEST_TARGETS := iss-check test-capctl test-csr test-rename test-sched test-top-smoke test-top-random \
  test-top-iss test-top-measure-known test-top-caps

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
# Any other failure of a measurement run, and a miss not on that list, fails.
test-top-measure-known: top-build
	@$(MAKE) --no-print-directory test-top-measure > $(BUILD)/top/measure.out 2>&1; \
	cat $(BUILD)/top/measure.out; \
	for log in $(BUILD)/top/logs/measure-*.log; do \
	  grep -q '^summary .* errors=0' $$log || { echo "$$log did not complete cleanly"; exit 1; }; \
	done; \
	missed=$$(grep -ohE 'name=[a-z0-9_]+ .*result=missed' $(BUILD)/top/logs/measure-*.log | cut -d' ' -f1 | cut -d= -f2); \
	for name in $$missed; do \
	  grep -qx "$$name" dv/harness/known_missed.txt || { echo "$$name missed its target"; exit 1; }; \
	  echo "known issue: $$name missed its target"; \
	done; \
	test $$(ls $(BUILD)/top/logs/measure-*.log | wc -l) -eq 4

# bounded proof of register ownership on the small build, and its cover points
formal:
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f -d $(BUILD)/formal/gw_owner_bmc gw_owner.sby bmc
	cd formal && sby -f -d $(BUILD)/formal/gw_owner_cover gw_owner.sby cover

# deliberate one-line faults, each applied to a copy of the tree
mutants:
	bash dv/mutants/run.sh dv/mutants/mutants.tsv
	@cut -f1 dv/mutants/waived.tsv | sed 's/$$/\t/' > $(BUILD)/mutants/waived.ids
	@! grep -P '\tsurvived$$' $(BUILD)/mutants/results.tsv | grep -v -F -f $(BUILD)/mutants/waived.ids

# rows whose test is a unit testbench run in CI; the top-level rows need a full build each
MUTANTS_CI := M09 M10 M12 M13 M20 M25

mutants-ci:
	MUTANT_RESULTS=$(BUILD)/mutants/results-ci.tsv bash dv/mutants/run.sh dv/mutants/mutants.tsv $(MUTANTS_CI)
	@test $$(grep -c . $(BUILD)/mutants/results-ci.tsv) -eq $(words $(MUTANTS_CI))
	@! grep -vP '\tkilled$$' $(BUILD)/mutants/results-ci.tsv

clean:
	rm -rf $(BUILD)

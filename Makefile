GW_ROOT := $(CURDIR)
export GW_ROOT
BUILD   := $(GW_ROOT)/build
FULL_F  := rtl/gw_full.f
SMALL_F := rtl/gw_small.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all ci lint elab test model formal coverage mutants synth pnr clean

all: lint elab test

# the command that CI runs
ci: lint elab test

include dv/iss/rules.mk
include dv/model/rules.mk

TEST_TARGETS := iss-check

test: $(TEST_TARGETS)

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(FULL_F) --top-module gw_top
	$(VERILATOR) --lint-only -Wall -f $(SMALL_F) --top-module gw_top

lint-slang:
	$(SLANG) -q -f $(FULL_F) --top gw_top
	$(SLANG) -q -f $(SMALL_F) --top gw_top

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

clean:
	rm -rf $(BUILD)

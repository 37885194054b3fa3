GW_ROOT := $(CURDIR)
export GW_ROOT
BUILD   := $(GW_ROOT)/build
FULL_F  := rtl/gw_full.f
SMALL_F := rtl/gw_small.f

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all lint elab test model formal coverage mutants synth pnr clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(FULL_F) --top-module gw_top
	$(VERILATOR) --lint-only -Wall -f $(SMALL_F) --top-module gw_top

lint-slang:
	$(SLANG) -q -f $(FULL_F) --top gw_top
	$(SLANG) -q -f $(SMALL_F) --top gw_top

# latches, combinational loops, undriven and multiply driven nets fail the run
ELAB_SCRIPT = proc; flatten; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/small.log -p "read_slang -f $(SMALL_F) --top gw_top; $(ELAB_SCRIPT)"
	$(YOSYS) -q -l $(BUILD)/elab/full.log -p "read_slang -f $(FULL_F) --top gw_top; $(ELAB_SCRIPT)"

clean:
	rm -rf $(BUILD)

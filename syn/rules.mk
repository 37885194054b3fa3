GW_ROOT    ?= $(CURDIR)
FLOW_HOME  ?= /opt/orfs/flow
SYN_OUT    ?= $(GW_ROOT)/build/syn
SYN_CORES  ?= 2
SYN_MEM_KB ?= 16000000
STA        ?= sta
YOSYS      ?= yosys
OPENROAD   ?= openroad
IVERILOG   ?= iverilog
VVP        ?= vvp

# The small build is past the size that routes in an hour, so layout runs
# unit by unit, smallest first, from the same config and SDC.
PNR_UNITS ?= gw_flush gw_replay gw_csr gw_capctl gw_freelist gw_acct gw_tsel \
             gw_rat gw_busy gw_rob gw_sched

ORFS = ulimit -v $(SYN_MEM_KB) && nice -n 10 $(MAKE) --no-print-directory -C $(FLOW_HOME) \
       DESIGN_CONFIG=$(GW_ROOT)/syn/config.mk GW_ROOT=$(GW_ROOT) NUM_CORES=$(SYN_CORES)
TIME = /usr/bin/time -f "$@: %e s, %M KB peak"

orfs_var = $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(GW_ROOT)/syn/config.mk \
           GW_ROOT=$(GW_ROOT) print-$(1) 2>/dev/null | sed -n 's/^$(1): //p')
CORNER_LIBS = WC_LIB_FILES="$(call orfs_var,WC_LIB_FILES)" BC_LIB_FILES="$(call orfs_var,BC_LIB_FILES)"

FULL_DIR ?= $(SYN_OUT)/full
FULL_RES  = $(FULL_DIR)/results/asap7/gw_full/base
SMALL_DIR = $(SYN_OUT)/small
SMALL_TOP = $(SMALL_DIR)/gw_top/results/asap7/gw_small/base

CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: synth synth-netlist synth-sta small-sta pnr pnr-units pnr-check unit-sizes gate-netlist gate-reset gate-top

# netlist timing, $(1) run directory, $(2) flow nickname
define netlist_sta
	@mkdir -p $(1)/sta
	$(CORNER_LIBS) NETLIST=$(1)/results/asap7/$(2)/base/1_2_yosys.v TOP=gw_top \
	  SDC=$(GW_ROOT)/syn/constraint.sdc REPORT_DIR=$(1)/sta \
	  $(TIME) -a -o $(1)/runtime.txt nice -n 10 $(STA) -no_splash -exit $(GW_ROOT)/syn/sta.tcl \
	  > $(1)/sta/sta.log 2>&1 || (tail -20 $(1)/sta/sta.log; exit 1)
	sh $(GW_ROOT)/syn/summary.sh $(1)/sta $(patsubst gw_%,u_%,$(PNR_UNITS)) > $(1)/sta/summary.log; \
	  status=$$?; cat $(1)/sta/summary.log; exit $$status
endef

# full build, synthesis and timing
synth: synth-netlist
	$(call netlist_sta,$(FULL_DIR),gw_full)

synth-netlist:
	@mkdir -p $(FULL_DIR)
	$(TIME) -a -o $(FULL_DIR)/runtime.txt sh -c '$(ORFS) GW_BUILD=full WORK_HOME=$(FULL_DIR) synth'

# timing of existing netlists
synth-sta:
	$(call netlist_sta,$(FULL_DIR),gw_full)

small-sta:
	$(call netlist_sta,$(SMALL_DIR)/gw_top,gw_small)

# small build, layout per unit
pnr: pnr-units pnr-check gate-reset gate-top

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit-%:
	@mkdir -p $(SMALL_DIR)/$*
	$(TIME) -a -o $(SMALL_DIR)/$*/runtime.txt sh -c '$(ORFS) GW_BUILD=small GW_UNIT=$* WORK_HOME=$(SMALL_DIR)/$* route'

pnr-check: pnr-units
	@status=0; for unit in $(PNR_UNITS); do \
	  dir=$(SMALL_DIR)/$$unit; res=$$dir/results/asap7/gw_small/base; rm -f $$dir/pnr_check.txt; \
	  $(CORNER_LIBS) UNIT=$$unit ODB=$$res/5_route.odb SDC=$(GW_ROOT)/syn/constraint.sdc \
	    DRC_REPORT=$$dir/reports/asap7/gw_small/base/5_route_drc.rpt \
	    ROUTE_METRICS=$$dir/logs/asap7/gw_small/base/5_2_route.json \
	    RCX_RULES=$(FLOW_HOME)/platforms/asap7/rcx_patterns.rules \
	    REPORT_DIR=$$dir NETLIST_OUT=$$res/5_route.v \
	    nice -n 10 $(OPENROAD) -no_init -no_splash -threads $(SYN_CORES) -exit $(GW_ROOT)/syn/pnr_check.tcl \
	    > $$dir/pnr_check.log 2>&1 || status=1; \
	  cat $$dir/pnr_check.txt 2>/dev/null || echo "$$unit: no check report"; \
	done; exit $$status

# generic gate count and flop bits per unit, each unit its own top
UNIT_BUILD ?= small
UNIT_JOBS  ?= 4
UNIT_MEM_KB ?= 5000000
UNIT_DIR    = $(SYN_OUT)/units-$(UNIT_BUILD)
SIZE_UNITS ?= gw_sched gw_busy gw_rob gw_rat gw_tsel gw_acct gw_freelist gw_capctl gw_csr \
              gw_replay gw_flush

unit-sizes:
	@mkdir -p $(UNIT_DIR)
	@rm -f $(UNIT_DIR)/*.stat.txt $(UNIT_DIR)/unit_sizes.txt
	echo $(SIZE_UNITS) | tr ' ' '\n' | (ulimit -v $(UNIT_MEM_KB) && \
	  CFG_DIR=$(GW_ROOT)/rtl/cfg/$(UNIT_BUILD) UNIT_OUT=$(UNIT_DIR) \
	  RTL_FILES="$$(sed -n 's#^$${GW_ROOT}#$(GW_ROOT)#p' $(GW_ROOT)/rtl/gw_$(UNIT_BUILD).f | tr '\n' ' ')" \
	  xargs -P $(UNIT_JOBS) -I {} sh -c 'UNIT={} /usr/bin/time -a -o $(UNIT_DIR)/runtime.txt -f "{} %e s %M KB" \
	    nice -n 10 $(YOSYS) -q -l $(UNIT_DIR)/{}.log -c $(GW_ROOT)/syn/unit_size.tcl \
	    || { echo "{}: synthesis failed"; exit 255; }')
	@for unit in $(SIZE_UNITS); do \
	  awk -v unit=$$unit '$$2 == "cells" && !cells { cells = $$1 } \
	    $$2 ~ /DFF/ { flops += $$1 } \
	    END { if (!cells) exit 1; printf "%-12s %9d %7d\n", unit, cells, flops }' \
	    $(UNIT_DIR)/$$unit.stat.txt || { echo "$$unit: no cell count"; exit 1; }; \
	done | tee $(UNIT_DIR)/unit_sizes.txt
	@awk '{ cells += $$2; flops += $$3 } END { printf "%-12s %9d %7d\n", "total", cells, flops }' \
	  $(UNIT_DIR)/unit_sizes.txt | tee -a $(UNIT_DIR)/unit_sizes.txt

# largest source lines of one unit, from the rtlil that unit-sizes leaves
unit-structures-%:
	@test -f $(UNIT_DIR)/$*.il || { echo "no $(UNIT_DIR)/$*.il, run unit-sizes first"; exit 1; }
	sh $(GW_ROOT)/syn/structures.sh $(UNIT_DIR)/$*.il 40 | tee $(UNIT_DIR)/$*.structures.txt

# gate-level reset check on the small build netlist
gate-netlist:
	@mkdir -p $(SMALL_DIR)/gw_top
	$(TIME) -a -o $(SMALL_DIR)/gw_top/runtime.txt sh -c '$(ORFS) GW_BUILD=small WORK_HOME=$(SMALL_DIR)/gw_top synth'

gate-reset: gate-netlist
	@mkdir -p $(SMALL_DIR)/gate
	msb=$$(sed -nE 's/^ *output \[([0-9]+):0\] o_parked;/\1/p' $(SMALL_TOP)/1_2_yosys.v) && \
	$(IVERILOG) -g2012 -o $(SMALL_DIR)/gate/reset.vvp -s gw_gate_reset_tb \
	  -Pgw_gate_reset_tb.NUM_THREADS=$$((msb + 1)) $(GW_ROOT)/syn/gw_gate_reset_tb.sv \
	  $(SMALL_TOP)/1_2_yosys.v $(CELL_MODELS) 2> $(SMALL_DIR)/gate/iverilog.log \
	  || (cat $(SMALL_DIR)/gate/iverilog.log; exit 1)
	$(VVP) -n $(SMALL_DIR)/gate/reset.vvp | tee $(SMALL_DIR)/gate/reset.log
	@grep -q '^PASS' $(SMALL_DIR)/gate/reset.log

# Top-level test on the netlist, supplied by verification as a command that
# takes the netlist and the cell models from the environment.
GATE_TOP_TEST ?=

gate-top: gate-netlist
	@test -n '$(GATE_TOP_TEST)' || (echo "gate-top: GATE_TOP_TEST is not set, no top-level netlist test" && exit 1)
	GATE_NETLIST=$(SMALL_TOP)/1_2_yosys.v GATE_CELL_MODELS="$(CELL_MODELS)" $(GATE_TOP_TEST)

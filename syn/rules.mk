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

# The timing checks hold syn/constraint.sdc to the stated clock of 384 MHz,
# so its period is given here as well and not read from the SDC under check.
CLOCK_PERIOD_PS = 2604

# The small build is past the size that routes in an hour, so layout runs
# unit by unit, smallest first, from the same config and SDC.
PNR_UNITS ?= gw_flush gw_replay gw_csr gw_capctl gw_freelist gw_acct gw_tsel \
             gw_rat gw_busy gw_rob gw_sched

# The flow runs serially inside each call. Its copy rules list the SDCs that
# floorplan and global route write on the side as prerequisites with no rule
# of their own, so under the job server of a parallel make the flow stops at
# once in a fresh WORK_HOME.
ORFS = ulimit -v $(SYN_MEM_KB) && nice -n 10 $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
       DESIGN_CONFIG=$(GW_ROOT)/syn/config.mk GW_ROOT=$(GW_ROOT) NUM_CORES=$(SYN_CORES)
TIME = /usr/bin/time -f "$@: %e s, %M KB peak"

orfs_var = $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(GW_ROOT)/syn/config.mk \
           GW_ROOT=$(GW_ROOT) print-$(1) 2>/dev/null | sed -n 's/^$(1): //p')
CORNER_LIBS = WC_LIB_FILES="$(call orfs_var,WC_LIB_FILES)" BC_LIB_FILES="$(call orfs_var,BC_LIB_FILES)"

FULL_DIR ?= $(SYN_OUT)/full
SMALL_DIR = $(SYN_OUT)/small
SMALL_TOP = $(SMALL_DIR)/gw_top/results/asap7/gw_small/base

CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: synth synth-netlist synth-sta small-sta small-place small-place-sta port-budgets budget-check pnr pnr-units pnr-check unit-sizes unit-table gate-netlist gate-reset gate-top gate-models-check

# netlist timing, $(1) run directory, $(2) netlist files, $(3) top, $(4) units to report
define netlist_sta
	@mkdir -p $(1)/sta
	$(CORNER_LIBS) NETLIST="$(2)" TOP=$(3) \
	  SDC=$(GW_ROOT)/syn/constraint.sdc REPORT_DIR=$(1)/sta \
	  $(TIME) -a -o $(1)/runtime.txt nice -n 10 $(STA) -no_splash -exit $(GW_ROOT)/syn/sta.tcl \
	  > $(1)/sta/sta.log 2>&1 || (tail -20 $(1)/sta/sta.log; exit 1)
	CLOCK_PERIOD_PS=$(CLOCK_PERIOD_PS) sh $(GW_ROOT)/syn/summary.sh $(1)/sta $(4) > $(1)/sta/summary.log; \
	  status=$$?; cat $(1)/sta/summary.log; exit $$status
endef

# The full build is synthesized unit by unit, largest first, and gw_top with
# the units as empty boxes. Timing reads all of them as one netlist.
SYNTH_UNITS ?= gw_rat gw_sched gw_busy gw_rob gw_freelist gw_acct gw_tsel gw_capctl gw_csr \
               gw_replay gw_flush
SYNTH_JOBS  ?= 3
unit_netlist = $(FULL_DIR)/$(1)/results/asap7/gw_full/base/1_2_yosys.v
TOP_STA_NETLIST = $(FULL_DIR)/gw_top/gw_top_sta.v
FULL_NETLISTS = $(foreach unit,$(SYNTH_UNITS),$(call unit_netlist,$(unit))) $(TOP_STA_NETLIST)

ENGINE_UNITS = $(patsubst gw_%,u_%,$(PNR_UNITS))

synth: synth-netlist
	$(MAKE) --no-print-directory synth-sta

synth-netlist:
	@mkdir -p $(FULL_DIR)
	$(TIME) -a -o $(FULL_DIR)/runtime.txt $(MAKE) --no-print-directory -j$(SYNTH_JOBS) \
	  $(addprefix synth-unit-,$(SYNTH_UNITS) gw_top)

synth-unit-%:
	@mkdir -p $(FULL_DIR)/$*
	$(TIME) -a -o $(FULL_DIR)/runtime.txt sh -c '$(ORFS) GW_BUILD=full GW_UNIT=$* \
	  WORK_HOME=$(FULL_DIR)/$* GW_BLACKBOXES="$(if $(filter gw_top,$*),$(SYNTH_UNITS))" \
	  $(call unit_netlist,$*)'

# Yosys writes the parameters of the empty unit boxes into gw_top as
# instance overrides, which OpenSTA cannot read, so they are dropped.
$(TOP_STA_NETLIST): $(call unit_netlist,gw_top)
	awk '/^  gw_[a-z_]+ #\($$/ { cell = $$1; skip = 1; next } \
	  skip && /^  \) u_[a-z_]+ \($$/ { print "  " cell " " $$2 " ("; skip = 0; next } !skip' $< > $@

# Synthesis leaves the engine's ports without hold repair, so an assembled
# netlist gets its hold buffers before it is timed, with the margin and cells
# of the layout flow. $(1) run directory, $(2) netlist files, $(3) top
define hold_repair
	@mkdir -p $(1)
	$(CORNER_LIBS) TECH_LEF="$(call orfs_var,TECH_LEF)" SC_LEF="$(call orfs_var,SC_LEF)" \
	  DONT_USE_CELLS="$(call orfs_var,DONT_USE_CELLS)" HOLD_MARGIN="$(call orfs_var,HOLD_SLACK_MARGIN)" \
	  NETLIST="$(2)" TOP=$(3) SDC=$(GW_ROOT)/syn/constraint.sdc \
	  REPORT=$(1)/hold_repair.txt NETLIST_OUT=$@.partial \
	  $(TIME) -a -o $(1)/runtime.txt nice -n 10 $(OPENROAD) -no_init -no_splash -threads $(SYN_CORES) \
	  -exit $(GW_ROOT)/syn/hold_repair.tcl > $(1)/hold_repair.log 2>&1 \
	  || (tail -20 $(1)/hold_repair.log; exit 1)
	cat $(1)/hold_repair.txt
	mv $@.partial $@
endef

HOLD_NETLIST = $(FULL_DIR)/gw_top/gw_top_hold.v
$(HOLD_NETLIST): $(FULL_NETLISTS) $(GW_ROOT)/syn/hold_repair.tcl $(GW_ROOT)/syn/constraint.sdc
	$(call hold_repair,$(FULL_DIR)/gw_top,$(FULL_NETLISTS),gw_top)

# timing of existing netlists
synth-sta: $(HOLD_NETLIST)
	$(call netlist_sta,$(FULL_DIR),$(HOLD_NETLIST),gw_top,$(ENGINE_UNITS))

# one unit of the full build as its own top, its ports under the SDC budgets
UNIT_HOLD_NETLISTS = $(foreach unit,$(SYNTH_UNITS),$(FULL_DIR)/$(unit)/hold/unit_hold.v)
$(UNIT_HOLD_NETLISTS): $(FULL_DIR)/%/hold/unit_hold.v: $(FULL_DIR)/%/results/asap7/gw_full/base/1_2_yosys.v \
    $(GW_ROOT)/syn/hold_repair.tcl $(GW_ROOT)/syn/constraint.sdc
	$(call hold_repair,$(FULL_DIR)/$*/hold,$<,$*)

synth-unit-sta-%: $(FULL_DIR)/%/hold/unit_hold.v
	$(call netlist_sta,$(FULL_DIR)/$*,$<,$*,)

# arrival behind a group of input ports of a unit top, e.g. PATH_FROM=i_head_uop*
PATH_FROM ?= *
synth-unit-paths-%:
	@mkdir -p $(FULL_DIR)/$*/sta
	$(CORNER_LIBS) NETLIST="$(call unit_netlist,$*)" TOP=$* SDC=$(GW_ROOT)/syn/constraint.sdc \
	  PATH_FROM='$(PATH_FROM)' REPORT=$(FULL_DIR)/$*/sta/paths.txt \
	  nice -n 10 $(STA) -no_splash -exit $(GW_ROOT)/syn/port_paths.tcl > $(FULL_DIR)/$*/sta/paths.log 2>&1 \
	  || (tail -20 $(FULL_DIR)/$*/sta/paths.log; exit 1)
	@head -n 12 $(FULL_DIR)/$*/sta/paths.txt

SMALL_HOLD_DIR = $(SMALL_DIR)/gw_top/hold
SMALL_HOLD_NETLIST = $(SMALL_HOLD_DIR)/gw_top_hold.v
$(SMALL_HOLD_NETLIST): $(SMALL_TOP)/1_2_yosys.v $(GW_ROOT)/syn/hold_repair.tcl $(GW_ROOT)/syn/constraint.sdc
	$(call hold_repair,$(SMALL_HOLD_DIR),$<,gw_top)

small-sta: $(SMALL_HOLD_NETLIST)
	$(call netlist_sta,$(SMALL_HOLD_DIR),$(SMALL_HOLD_NETLIST),gw_top,$(ENGINE_UNITS))

# port budgets of every unit from the whole small engine, WIRE_PS between units
WIRE_PS ?= 100
BUDGET_DIR = $(SMALL_DIR)/gw_top/budgets
port-budgets:
	@mkdir -p $(BUDGET_DIR)
	WC_LIB_FILES="$(call orfs_var,WC_LIB_FILES)" NETLIST=$(SMALL_TOP)/1_2_yosys.v TOP=gw_top \
	  SDC=$(GW_ROOT)/syn/constraint.sdc WIRE_PS=$(WIRE_PS) UNITS="$(PNR_UNITS)" \
	  REPORT=$(BUDGET_DIR)/budgets.txt SDC_OUT=$(BUDGET_DIR)/budgets.sdc \
	  nice -n 10 $(STA) -no_splash -exit $(GW_ROOT)/syn/port_budgets.tcl > $(BUDGET_DIR)/sta.log 2>&1 \
	  || (tail -20 $(BUDGET_DIR)/sta.log; exit 1)
	@cat $(BUDGET_DIR)/budgets.txt

# Each unit is laid out against the budgets of the SDC, so they must still
# hold for the present engine.
budget-check: gate-netlist
	$(MAKE) --no-print-directory port-budgets
	@count=$$(sed -n 's/^budgets below the engine: \([0-9][0-9]*\)$$/\1/p' $(BUDGET_DIR)/budgets.txt); \
	  test -n "$$count" || { echo "budget-check: no count in $(BUDGET_DIR)/budgets.txt"; exit 1; }; \
	  test "$$count" -eq 0 || { echo "budget-check: $$count unit budgets of syn/constraint.sdc are below" \
	    "the present engine, see $(BUDGET_DIR)/budgets.txt and budgets.sdc"; exit 1; }; \
	  echo "budget-check: every unit budget holds for the present engine"

# whole small engine through the placement step, timed with placement
# parasitics. It shares its run directory with gate-netlist, which goes first
# so that a parallel make never runs the two at once.
small-place: gate-netlist
	@mkdir -p $(SMALL_DIR)/gw_top
	$(TIME) -a -o $(SMALL_DIR)/gw_top/runtime.txt sh -c '$(ORFS) GW_BUILD=small WORK_HOME=$(SMALL_DIR)/gw_top place'
	$(MAKE) --no-print-directory small-place-sta

small-place-sta:
	@mkdir -p $(SMALL_DIR)/gw_top/place/sta
	$(CORNER_LIBS) ODB=$(SMALL_TOP)/3_place.odb SDC=$(GW_ROOT)/syn/constraint.sdc \
	  SET_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl REPORT_DIR=$(SMALL_DIR)/gw_top/place/sta \
	  $(TIME) -a -o $(SMALL_DIR)/gw_top/place/runtime.txt nice -n 10 $(OPENROAD) -no_init -no_splash \
	  -threads $(SYN_CORES) -exit $(GW_ROOT)/syn/sta.tcl > $(SMALL_DIR)/gw_top/place/sta/sta.log 2>&1 \
	  || (tail -20 $(SMALL_DIR)/gw_top/place/sta/sta.log; exit 1)
	CLOCK_PERIOD_PS=$(CLOCK_PERIOD_PS) sh $(GW_ROOT)/syn/summary.sh $(SMALL_DIR)/gw_top/place/sta $(ENGINE_UNITS) \
	  > $(SMALL_DIR)/gw_top/place/sta/summary.log; status=$$?; cat $(SMALL_DIR)/gw_top/place/sta/summary.log; exit $$status

# small build, budgets and the placed engine, then layout per unit
pnr: budget-check small-place pnr-units pnr-check gate-reset gate-top

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit-%:
	@mkdir -p $(SMALL_DIR)/$*
	$(TIME) -a -o $(SMALL_DIR)/$*/runtime.txt sh -c '$(ORFS) GW_BUILD=small GW_UNIT=$* WORK_HOME=$(SMALL_DIR)/$* route'

pnr-check: pnr-units
	@status=0; for unit in $(PNR_UNITS); do \
	  dir=$(SMALL_DIR)/$$unit; res=$$dir/results/asap7/gw_small/base; rm -f $$dir/pnr_check.txt; \
	  $(CORNER_LIBS) UNIT=$$unit ODB=$$res/5_route.odb SDC=$(GW_ROOT)/syn/constraint.sdc \
	    CLOCK_PERIOD_PS=$(CLOCK_PERIOD_PS) \
	    DRC_REPORT=$$dir/reports/asap7/gw_small/base/5_route_drc.rpt \
	    ROUTE_METRICS=$$dir/logs/asap7/gw_small/base/5_2_route.json \
	    RCX_RULES=$(FLOW_HOME)/platforms/asap7/rcx_patterns.rules \
	    REPORT_DIR=$$dir NETLIST_OUT=$$res/5_route.v \
	    nice -n 10 $(OPENROAD) -no_init -no_splash -threads $(SYN_CORES) -exit $(GW_ROOT)/syn/pnr_check.tcl \
	    > $$dir/pnr_check.log 2>&1 || status=1; \
	  cat $$dir/pnr_check.txt 2>/dev/null || echo "$$unit: no check report"; \
	done; exit $$status

# gate count and flop bits per unit, each unit its own top
UNIT_BUILD  ?= small
UNIT_ABC    ?= $(if $(filter small,$(UNIT_BUILD)),1,0)
UNIT_JOBS   ?= 2
UNIT_MEM_KB ?= 5000000
UNIT_DIR     = $(SYN_OUT)/units-$(UNIT_BUILD)
SIZE_UNITS  ?= gw_sched gw_busy gw_rob gw_rat gw_tsel gw_acct gw_freelist gw_capctl gw_csr \
               gw_replay gw_flush

# fine gates are counted after techmap, generic cells after abc
count_cells = awk '$$2 == "cells" { print $$1; exit }' $(1)
count_flops = awk '$$2 ~ /DFF/ { flops += $$1 } END { print flops + 0 }' $(1)

unit-sizes:
	@mkdir -p $(UNIT_DIR)
	@rm -f $(foreach unit,$(SIZE_UNITS),$(UNIT_DIR)/$(unit).fine.txt $(UNIT_DIR)/$(unit).stat.txt)
	echo $(SIZE_UNITS) | tr ' ' '\n' | (ulimit -v $(UNIT_MEM_KB) && \
	  CFG_DIR=$(GW_ROOT)/rtl/cfg/$(UNIT_BUILD) UNIT_OUT=$(UNIT_DIR) UNIT_ABC=$(UNIT_ABC) \
	  RTL_FILES="$$(sed -n 's#^$${GW_ROOT}#$(GW_ROOT)#p' $(GW_ROOT)/rtl/gw_$(UNIT_BUILD).f | tr '\n' ' ')" \
	  xargs -P $(UNIT_JOBS) -I {} sh -c 'UNIT={} /usr/bin/time -a -o $(UNIT_DIR)/runtime.txt -f "{} %e s %M KB" \
	    nice -n 10 $(YOSYS) -q -l $(UNIT_DIR)/{}.log -c $(GW_ROOT)/syn/unit_size.tcl \
	    || echo "{}: synthesis failed"')
	@$(MAKE) --no-print-directory unit-table

# table of the units already run
unit-table:
	@printf "%-12s %11s %13s %9s\n" unit fine_gates generic_cells flops | tee $(UNIT_DIR)/unit_sizes.txt
	@for unit in $(SIZE_UNITS); do \
	  fine=$$($(call count_cells,$(UNIT_DIR)/$$unit.fine.txt)); \
	  flops=$$($(call count_flops,$(UNIT_DIR)/$$unit.fine.txt)); \
	  generic=-; \
	  if [ $(UNIT_ABC) = 1 ]; then generic=$$($(call count_cells,$(UNIT_DIR)/$$unit.stat.txt)); fi; \
	  if [ -z "$$fine" ] || [ -z "$$generic" ]; then echo "$$unit: no cell count"; continue; fi; \
	  printf "%-12s %11d %13s %9d\n" $$unit $$fine $$generic $$flops; \
	done | tee -a $(UNIT_DIR)/unit_sizes.txt; \
	! grep -q "no cell count" $(UNIT_DIR)/unit_sizes.txt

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
	msb=$$(sed -nE '/^module gw_top\(/,/^endmodule/ s/^ *output \[([0-9]+):0\] o_parked;/\1/p' \
	  $(SMALL_TOP)/1_2_yosys.v) && test -n "$$msb" && \
	$(IVERILOG) -g2012 -o $(SMALL_DIR)/gate/reset.vvp -s gw_gate_reset_tb \
	  -Pgw_gate_reset_tb.NUM_THREADS=$$((msb + 1)) $(GW_ROOT)/syn/gw_gate_reset_tb.sv \
	  $(SMALL_TOP)/1_2_yosys.v $(CELL_MODELS) 2> $(SMALL_DIR)/gate/iverilog.log \
	  || (cat $(SMALL_DIR)/gate/iverilog.log; exit 1)
	$(VVP) -n $(SMALL_DIR)/gate/reset.vvp | tee $(SMALL_DIR)/gate/reset.log
	@grep -q '^PASS' $(SMALL_DIR)/gate/reset.log

# top-level harness on the netlist
GATE_DIR    = $(SMALL_DIR)/gate-top
GATE_MODELS = $(GATE_DIR)/cells.v
GATE_BIN    = $(GATE_DIR)/obj/Vgw_tb_top
GATE_RUNS  ?= $(TOP_SMALL)
GATE_JOBS  ?= 2

# Verilator takes no cell library, so only gw_pkg comes from rtl/ and every
# module below gw_top comes from the netlist and the generated cell models.
GATE_VFLAGS = --cc --exe --assert --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
  --top-module gw_tb_top -DGW_GATE --output-split 20000 +incdir+$(GW_ROOT)/rtl/cfg/small

$(GATE_MODELS): $(SMALL_TOP)/1_2_yosys.v $(GW_ROOT)/syn/gate_models.py
	@mkdir -p $(GATE_DIR)
	python3 $(GW_ROOT)/syn/gate_models.py --netlist $< --out $@ $(call orfs_var,WC_LIB_FILES)

# every cell that gate_models.py can write, against the platform model in Icarus
GATE_CHECK_DIR = $(SMALL_DIR)/gate-models
gate-models-check:
	@mkdir -p $(GATE_CHECK_DIR)
	nice -n 10 python3 $(GW_ROOT)/syn/gate_models_check.py --dir $(GATE_CHECK_DIR) \
	  --iverilog $(IVERILOG) --vvp $(VVP) $(addprefix --platform ,$(CELL_MODELS)) \
	  $(call orfs_var,WC_LIB_FILES) > $(GATE_CHECK_DIR)/check.log 2>&1; \
	  status=$$?; cat $(GATE_CHECK_DIR)/check.log; exit $$status

$(GATE_DIR)/gw_cfg.h: $(GW_ROOT)/rtl/cfg/small/gw_cfg.svh
	@mkdir -p $(GATE_DIR)
	sed 's/^`/#/' $< > $@

# the harness recompiles alone, as in the RTL builds
$(GATE_DIR)/obj/Vgw_tb_top.mk: $(GATE_MODELS) $(SMALL_TOP)/1_2_yosys.v $(GW_ROOT)/rtl/gw_pkg.sv \
    $(GW_ROOT)/dv/tb/gw_tb_top.sv
	$(TIME) -o $(GATE_DIR)/verilate_time.txt nice -n 10 $(TOP_VERILATOR) $(GATE_VFLAGS) -Mdir $(GATE_DIR)/obj \
	  -CFLAGS "-std=c++17 -I$(GW_ROOT)/dv/harness -I$(GW_ROOT)/sw/include -I$(GATE_DIR)" \
	  $(GW_ROOT)/rtl/gw_pkg.sv $(GATE_MODELS) $(SMALL_TOP)/1_2_yosys.v $(GW_ROOT)/dv/tb/gw_tb_top.sv \
	  $(abspath $(TOP_SOURCES)) -o Vgw_tb_top > $(GATE_DIR)/verilate.log 2>&1 \
	  || (tail -30 $(GATE_DIR)/verilate.log; exit 1)
	@touch $@

$(GATE_BIN): $(GATE_DIR)/obj/Vgw_tb_top.mk $(GATE_DIR)/gw_cfg.h $(TOP_SOURCES) $(TOP_HEADERS)
	$(TIME) -o $(GATE_DIR)/build_time.txt nice -n 10 $(MAKE) -s -C $(GATE_DIR)/obj -f Vgw_tb_top.mk \
	  -j $(GATE_JOBS) $(TOP_MAKEFLAGS) > $(GATE_DIR)/build.log 2>&1 \
	  || (grep -E -m20 'error|Error' $(GATE_DIR)/build.log; exit 1)

# Synthesis ties off the committed-ownership vectors of gw_rat, so the
# ownership check cannot run here. Nothing is excused, so the known-failing
# list of the RTL runs is not read.
gate-top: gate-netlist gate-models-check
	$(MAKE) --no-print-directory $(GATE_BIN)
	nice -n 10 python3 $(GW_ROOT)/dv/harness/top_runs.py --bin $(GATE_BIN) --logs $(GATE_DIR)/logs \
	  --jobs $(GATE_JOBS) --known-failing /dev/null --skip-check ownership $(GATE_RUNS)

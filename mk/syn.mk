# Synthesis of both builds with the stock OpenROAD flow (outside CI)
FLOW_HOME  ?= /opt/orfs/flow
BUILD_KIND ?= server
SYN_JOBS   ?= 4

.PHONY: synth synth-server synth-edge synth-dual synth-units synth-server-units synth-edge-units synth-dual-units synth-unit

synth: synth-server synth-edge synth-dual

# Whole-build figures come from the flat netlist, which make sta and the gate-level
# checks read
synth-server synth-edge synth-dual: synth-%:
	@rm -rf $(BUILD)/syn/$*
	@mkdir -p $(BUILD)/syn/$*
	$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
	  CMB_BUILD=$* CMB_TOP=$(TOP) WORK_HOME=$(BUILD)/syn/$* SYNTH_HIERARCHICAL=0 synth
	$(PYTHON) syn/cell_count.py $* $(BUILD)/syn/$*/reports/asap7/cmb_ddrc_$*/base/synth_stat.txt

# The per-unit table, from a hierarchical run of the same build. Its total is
# larger than the flat count, because nothing is optimized across unit boundaries.
synth-units: synth-server-units synth-edge-units synth-dual-units

synth-server-units synth-edge-units synth-dual-units: synth-%-units:
	@rm -rf $(BUILD)/syn/$*-units
	@mkdir -p $(BUILD)/syn/$*-units
	$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
	  CMB_BUILD=$* CMB_TOP=$(TOP) WORK_HOME=$(BUILD)/syn/$*-units SYNTH_HIERARCHICAL=1 synth
	$(PYTHON) syn/unit_cells.py $(BUILD)/syn/$*-units/reports/asap7/cmb_ddrc_$*/base/synth_stat.txt \
	  > $(BUILD)/syn/$*-units/unit_cells.txt
	@echo "synth-$*-units: table in $(BUILD)/syn/$*-units/unit_cells.txt"

# One unit alone through the flow's own synthesis script, with the parameters of its
# instance in the build: make synth-unit UNIT=cmb_bank_timing BUILD_KIND=edge
UNIT_WORK = $(BUILD)/syn/unit/$(BUILD_KIND)_$(UNIT)
UNIT_NICK = cmb_ddrc_$(BUILD_KIND)_$(UNIT)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>"; exit 1; }
	@rm -rf $(UNIT_WORK)
	@mkdir -p $(UNIT_WORK)
	$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
	  CMB_BUILD=$(BUILD_KIND) CMB_TOP=$(TOP) CMB_UNIT=$(UNIT) WORK_HOME=$(UNIT_WORK) \
	  NUM_CORES=$(SYN_JOBS) $(UNIT_WORK)/results/asap7/$(UNIT_NICK)/base/1_2_yosys.v
	$(PYTHON) syn/cell_count.py --unit $(UNIT) $(BUILD_KIND) \
	  $(UNIT_WORK)/reports/asap7/$(UNIT_NICK)/base/synth_stat.txt

# Static timing of a synthesized netlist, setup at the slow corner and hold at the fast
# corner (make synth-<build> first). The clock is ideal before layout, so only setup
# (with recovery on a unit's reset pins) decides here, and hold is signed off after
# clock tree synthesis in make pnr.
STA ?= sta
STA_LIBS = $(shell $(MAKE) -s -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
             CMB_BUILD=$(1) CMB_TOP=$(TOP) WORK_HOME=$(BUILD)/syn/$(1) print-$(2) | sed -n 's/^$(2): //p')
STA_ENV = CMB_LIBS="$(call STA_LIBS,$(1),LIB_FILES)" CMB_LIBS_BC="$(call STA_LIBS,$(1),BC_LIB_FILES)" \
          CMB_SDC=$(TOP)/syn/constraints.sdc CMB_PORT_BUDGET=$(TOP)/syn/port_budget.txt

.PHONY: sta sta-server sta-edge sta-dual sta-unit

sta: sta-server sta-edge sta-dual

sta-server sta-edge sta-dual: sta-%:
	@test -f $(BUILD)/syn/$*/results/asap7/cmb_ddrc_$*/base/1_2_yosys.v || \
	  { echo "sta-$*: no netlist, run make synth-$* first"; exit 1; }
	$(call STA_ENV,$*) \
	  CMB_NETLIST=$(BUILD)/syn/$*/results/asap7/cmb_ddrc_$*/base/1_2_yosys.v \
	  CMB_REPORT=$(BUILD)/syn/$*/sta.rpt $(STA) -no_init -no_splash -exit syn/sta.tcl
	$(PYTHON) syn/sta_check.py $* $(BUILD)/syn/$*/sta.rpt

# One unit after make synth-unit, with the pin budgets of its layout
sta-unit:
	@test -n "$(UNIT)" || { echo "sta-unit: set UNIT=<module>"; exit 1; }
	$(call STA_ENV,$(BUILD_KIND)) CMB_UNIT=$(UNIT) \
	  CMB_PORT_DELAYS=$(if $(filter cmb_axi_port-dual,$(UNIT)-$(BUILD_KIND)),$(TOP)/syn/port_delays_dual.sdc) \
	  CMB_NETLIST=$(UNIT_WORK)/results/asap7/$(UNIT_NICK)/base/1_2_yosys.v \
	  CMB_REPORT=$(UNIT_WORK)/sta.rpt $(STA) -no_init -no_splash -exit syn/sta.tcl
	$(PYTHON) syn/sta_check.py $(UNIT) $(UNIT_WORK)/sta.rpt

# Pin delays of the two-channel AXI port, from the paths that cross the boundary of
# every port instance in the flat netlist (make synth-dual first). The fragment is
# committed, and the port's layout and make sta-unit read it.
PORT_DELAY_MARGIN ?= 150
PORT_DELAY_WORK    = $(BUILD)/syn/dual

.PHONY: port-delays-dual

port-delays-dual:
	@test -f $(PORT_DELAY_WORK)/results/asap7/cmb_ddrc_dual/base/1_2_yosys.v || \
	  { echo "port-delays-dual: no netlist, run make synth-dual first"; exit 1; }
	$(PYTHON) syn/port_boundary.py $(PORT_DELAY_WORK)/results/asap7/cmb_ddrc_dual/base/1_2_yosys.v \
	  $(PORT_DELAY_WORK)/port_crossings.tsv $(call STA_LIBS,dual,LIB_FILES)
	$(call STA_ENV,dual) \
	  CMB_NETLIST=$(PORT_DELAY_WORK)/results/asap7/cmb_ddrc_dual/base/1_2_yosys.v \
	  CMB_CROSSINGS=$(PORT_DELAY_WORK)/port_crossings.tsv CMB_MARGIN=$(PORT_DELAY_MARGIN) CMB_BUILD=dual \
	  CMB_FRAGMENT=$(TOP)/syn/port_delays_dual.sdc CMB_REPORT=$(PORT_DELAY_WORK)/port_delays.rpt \
	  $(STA) -no_init -no_splash -exit syn/port_delays.tcl

# Pin budgets of the laid-out units against the nets between them in every build
# (outside CI)
BUDGET_UNITS = $(sort $(foreach entry,$(PNR_ALL_UNITS),$(lastword $(subst :, ,$(entry)))))

.PHONY: budget-check

budget-check:
	@mkdir -p $(BUILD)/budget
	@for build in server edge dual; do \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/budget/$$build.log -c syn/port_budget.tcl -- \
	    $$build $(BUILD)/budget/$$build.json $(BUDGET_UNITS) > /dev/null || \
	    { echo "budget-check: elaboration of $$build failed, see $(BUILD)/budget/$$build.log"; exit 1; }; \
	done
	$(PYTHON) syn/port_budget.py --budget syn/port_budget.txt --fragment syn/port_delays_dual.sdc \
	  --units "$(BUDGET_UNITS)" $(foreach build,server edge dual,$(build)=$(BUILD)/budget/$(build).json)

# Layout of one unit at its size in the build, through the flow's final report
# (outside CI): make pnr-unit UNIT=cmb_datapath BUILD_KIND=server. The detailed routers
# of the units in PNR_EXCLUSIVE have taken 11 to 16 GB, and the others under 6 GB, so the
# steps up to global routing run freely, and from the detailed route on a unit holds
# PNR_LOCK, alone for those units and shared with the other small ones otherwise.
# Layouts with one build folder share that lock, and checkouts or build folders on one
# machine can set one PNR_LOCK. make pnr runs PNR_PARALLEL units at once, with
# PNR_ROUTE_JOBS threads from the detailed route on.
PNR_JOBS       ?= 3
PNR_ROUTE_JOBS ?= 6
PNR_PARALLEL   ?= 3
PNR_LOCK       ?= $(BUILD)/pnr.lock
PNR_EXCLUSIVE  ?= server:cmb_axi_port dual:cmb_axi_port server:cmb_datapath edge:cmb_datapath \
                  dual:cmb_datapath edge:cmb_sched
PNR_ALL_UNITS   = server:cmb_axi_port dual:cmb_axi_port server:cmb_datapath edge:cmb_datapath \
                  dual:cmb_datapath edge:cmb_sched server:cmb_bank_timing dual:cmb_regs server:cmb_regs \
                  edge:cmb_regs dual:cmb_port_arb server:cmb_port_arb edge:cmb_port_arb \
                  server:cmb_refresh_rh server:cmb_slot_packer dual:cmb_init_power server:cmb_init_power \
                  dual:cmb_bw_cap server:cmb_bw_cap edge:cmb_bw_cap dual:cmb_scrub server:cmb_scrub \
                  server:cmb_reset_sync
PNR_UNITS      ?= $(PNR_ALL_UNITS)

PNR_WORK    = $(BUILD)/pnr/$(BUILD_KIND)_$(UNIT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(UNIT_NICK)/base
PNR_FLOW    = $(MAKE) -j1 -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
              CMB_BUILD=$(BUILD_KIND) CMB_TOP=$(TOP) CMB_UNIT=$(UNIT) WORK_HOME=$(PNR_WORK)

.PHONY: pnr pnr-unit pnr-check pnr-stage

# The units' layouts hold for the block only while their pin budgets add up, so the
# budget check comes first. Each unit leaves a pass mark only after its own pnr-check,
# so the count fails for a unit whose flow stopped as well as for one that missed a
# figure.
pnr: budget-check
	-@$(MAKE) --no-print-directory -k -j$(or $(PNR_PARALLEL),1) $(addprefix pnr-entry.,$(subst :,.,$(PNR_UNITS)))
	@failed=0; for entry in $(PNR_UNITS); do \
	  test -f $(BUILD)/pnr/$${entry%%:*}_$${entry#*:}/pass || \
	    { echo "pnr: $$entry failed"; failed=$$((failed + 1)); }; \
	done; \
	echo "pnr: $$failed of $(words $(PNR_UNITS)) units failed"; \
	[ $$failed -eq 0 ]

pnr-entry.%:
	@$(MAKE) --no-print-directory pnr-unit BUILD_KIND=$(basename $*) UNIT=$(patsubst .%,%,$(suffix $*))

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT=<module>"; exit 1; }
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_WORK)
	/usr/bin/time -v -o $(PNR_WORK)/time_grt.txt \
	  $(PNR_FLOW) NUM_CORES=$(PNR_JOBS) $(PNR_RESULTS)/5_1_grt.odb > $(PNR_WORK)/flow.log 2>&1
	/usr/bin/time -v -o $(PNR_WORK)/time.txt \
	  flock $(if $(filter $(BUILD_KIND):$(UNIT),$(PNR_EXCLUSIVE)),--exclusive,--shared) $(PNR_LOCK) \
	  $(PNR_FLOW) NUM_CORES=$(PNR_ROUTE_JOBS) $(PNR_WORK)/logs/asap7/$(UNIT_NICK)/base/6_report.log \
	  >> $(PNR_WORK)/flow.log 2>&1
	$(MAKE) --no-print-directory pnr-check
	@touch $(PNR_WORK)/pass

# Figures of a finished unit run, without running it again
pnr-check:
	@test -n "$(UNIT)" || { echo "pnr-check: set UNIT=<module>"; exit 1; }
	$(PYTHON) scripts/pnr_report.py --unit $(UNIT) --build $(BUILD_KIND) $(PNR_WORK)

# Figures of a run stopped before its final report, from the database of one step:
# make pnr-stage UNIT=cmb_axi_port PNR_STAGE=4_1_cts PNR_STAGE_SDC=4_cts.sdc
PNR_STAGE     ?= 4_1_cts
PNR_STAGE_SDC ?= 4_cts.sdc

pnr-stage:
	@test -n "$(UNIT)" || { echo "pnr-stage: set UNIT=<module>"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
	  CMB_BUILD=$(BUILD_KIND) CMB_TOP=$(TOP) CMB_UNIT=$(UNIT) WORK_HOME=$(PNR_WORK) \
	  CMB_STAGE_ODB=$(PNR_STAGE).odb CMB_STAGE_SDC=$(PNR_STAGE_SDC) \
	  RUN_SCRIPT=$(TOP)/syn/stage_corners.tcl RUN_LOG_NAME_STEM=stage_corners run > /dev/null
	$(MAKE) --no-print-directory pnr-check

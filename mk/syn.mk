# Synthesis of both builds with the stock OpenROAD flow (outside CI)
FLOW_HOME ?= /opt/orfs/flow

.PHONY: synth synth-server synth-edge

synth: synth-server synth-edge

synth-server synth-edge: synth-%:
	@mkdir -p $(BUILD)/syn/$*
	$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(TOP)/syn/config.mk \
	  CMB_BUILD=$* CMB_TOP=$(TOP) WORK_HOME=$(BUILD)/syn/$* synth
	$(PYTHON) syn/cell_count.py $* $(BUILD)/syn/$*/reports/asap7/cmb_ddrc_$*/base/synth_stat.txt

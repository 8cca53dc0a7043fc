# Gate-level checks of the synthesized whole-build netlists (outside CI)
GATE_BUILD    := $(BUILD)/gate
HEAVY         ?= flock $(BUILD)/heavy.lock
IVERILOG      ?= iverilog
VVP           ?= vvp
ASAP7_VERILOG := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB    := $(addprefix $(ASAP7_VERILOG)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                 asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
ASAP7_SEQ     := $(ASAP7_VERILOG)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_MACROS   := dv/gate/cmb_macro_models.v
GATE_NETLIST   = $(BUILD)/syn/$(1)/results/asap7/cmb_ddrc_$(1)/base/1_2_yosys.v

.PHONY: gate gate-smoke gate-xcheck gate-smoke-server gate-smoke-edge gate-smoke-dual \
        gate-xcheck-server gate-xcheck-edge gate-xcheck-dual

gate: gate-smoke gate-xcheck
gate-smoke: gate-smoke-server gate-smoke-edge gate-smoke-dual
gate-xcheck: gate-xcheck-server gate-xcheck-edge gate-xcheck-dual

# Top-level smoke test on the netlist, with the RTL testbench and reference model.
# Verilator does not take the UDP tables of the sequential cell models, so the
# flops come from the platform's dff.v and dv/gate/cmb_asap7_seq.v. The bound checkers cannot bind
# into a netlist, so the build leaves them out. The netlist's top has no Edge or
# Channels parameter to take (PINNOTFOUND), but the testbench still needs both for its
# own port widths and models. CMB_GATE_NETLIST is defined for testbench code that
# reaches into the design by hierarchical name. The Verilator build runs under HEAVY, a
# lock in the build folder, so the builds of one checkout run one at a time, because the
# two-channel build alone takes about 9 GB. Checkouts that share a machine can give HEAVY
# one lock file between them.
gate-smoke-server gate-smoke-edge gate-smoke-dual: gate-smoke-%:
	@test -f $(call GATE_NETLIST,$*) || { echo "gate-smoke-$*: no netlist, run make synth-$* first"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	$(HEAVY) $(VERILATOR) $(TB_FLAGS) -Wno-PINNOTFOUND +define+CMB_GATE_NETLIST $(call TB_GFLAGS,$*) -j $(TB_JOBS) \
	  -Mdir $(GATE_BUILD)/$*/obj -o ../Vcmb_tb_top rtl/cmb_pkg.sv $(call GATE_NETLIST,$*) \
	  $(ASAP7_COMB) $(ASAP7_VERILOG)/dff.v dv/gate/cmb_asap7_seq.v \
	  $(GATE_MACROS) $(TB_SRC) > $(GATE_BUILD)/$*/build.log 2>&1 || \
	  { grep -E "%Error" $(GATE_BUILD)/$*/build.log | head -n 30; exit 1; }
	timeout 3600 $(GATE_BUILD)/$*/Vcmb_tb_top +TEST=smoke +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  > $(GATE_BUILD)/$*/smoke.log 2>&1 || true
	@grep -q "^TEST PASSED smoke" $(GATE_BUILD)/$*/smoke.log || \
	  { echo "gate-smoke-$*: FAIL (log $(GATE_BUILD)/$*/smoke.log)"; tail -n 20 $(GATE_BUILD)/$*/smoke.log; exit 1; }
	@echo "gate-smoke-$*: PASS"

# The netlist from X in Icarus, with the platform's own flop models. Icarus only warns
# when a port and its connection differ in width. Such a warning fails the check, because
# a testbench set up for another build would leave outputs unchecked.
gate-xcheck-server gate-xcheck-edge gate-xcheck-dual: gate-xcheck-%:
	@test -f $(call GATE_NETLIST,$*) || { echo "gate-xcheck-$*: no netlist, run make synth-$* first"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	$(IVERILOG) -g2012 -o $(GATE_BUILD)/$*/xcheck.vvp -s cmb_gate_xcheck_tb \
	  -P cmb_gate_xcheck_tb.Edge=$(if $(filter edge,$*),1,0) \
	  -P cmb_gate_xcheck_tb.Channels=$(if $(filter dual,$*),2,1) rtl/cmb_pkg.sv $(call GATE_NETLIST,$*) \
	  $(ASAP7_COMB) $(ASAP7_SEQ) $(GATE_MACROS) dv/gate/cmb_gate_xcheck_tb.sv > $(GATE_BUILD)/$*/xcheck_build.log 2>&1 || \
	  { grep -iE "error" $(GATE_BUILD)/$*/xcheck_build.log | head -n 30; exit 1; }
	@! grep -A1 "of module cmb_ddrc expects" $(GATE_BUILD)/$*/xcheck_build.log || \
	  { echo "gate-xcheck-$*: FAIL, the testbench's ports do not match the netlist"; exit 1; }
	$(VVP) -n $(GATE_BUILD)/$*/xcheck.vvp > $(GATE_BUILD)/$*/xcheck.log 2>&1 || true
	@grep -q "^XCHECK PASSED" $(GATE_BUILD)/$*/xcheck.log || \
	  { echo "gate-xcheck-$*: FAIL (log $(GATE_BUILD)/$*/xcheck.log)"; tail -n 20 $(GATE_BUILD)/$*/xcheck.log; exit 1; }
	@echo "gate-xcheck-$*: PASS"

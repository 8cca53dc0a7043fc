# Cumbrae-DDRC build and test entry points
TOP       := $(CURDIR)
BUILD     ?= $(TOP)/build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

SERVER_F  := rtl/cmb_ddrc_server.f
EDGE_F    := rtl/cmb_ddrc_edge.f
DUAL_F    := rtl/cmb_ddrc_dual.f
CHK_F     := rtl/chk/cmb_chk.f
WAIVERS   := lint/cmb_waivers.vlt

export TOP BUILD VERILATOR PYTHON JOBS

.PHONY: all lint lint-server lint-edge lint-dual test elab elab-server elab-edge elab-dual model synth clean

all: lint test elab

include mk/ecc.mk
include mk/sched.mk
include mk/regs.mk
include mk/dimm.mk
include mk/tb.mk
include mk/seeds.mk
include mk/model.mk
include mk/syn.mk
include mk/mutants.mk
include mk/formal.mk
include mk/coverage.mk
include mk/gate.mk

# Lint: Verilator -Wall and slang on each shipped build, design and checkers
lint: lint-server lint-edge lint-dual mutants-check

lint-server:
	$(VERILATOR) --lint-only -Wall --top-module cmb_ddrc -GEdge=0 $(WAIVERS) -f $(SERVER_F) -f $(CHK_F)
	$(SLANG) --top cmb_ddrc -G Edge=0 -f $(SERVER_F) -f $(CHK_F)

lint-edge:
	$(VERILATOR) --lint-only -Wall --top-module cmb_ddrc -GEdge=1 $(WAIVERS) -f $(EDGE_F) -f $(CHK_F)
	$(SLANG) --top cmb_ddrc -G Edge=1 -f $(EDGE_F) -f $(CHK_F)

lint-dual:
	$(VERILATOR) --lint-only -Wall --top-module cmb_ddrc -GEdge=0 -GChannels=2 $(WAIVERS) -f $(DUAL_F) -f $(CHK_F)
	$(SLANG) --top cmb_ddrc -G Edge=0 -G Channels=2 -f $(DUAL_F) -f $(CHK_F)

# Unit and top-level tests, assertions on, fixed seeds
test: test-ecc ecc-vectors-check test-sched test-regs test-dimm test-top

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab: elab-server elab-edge elab-dual

elab-server elab-edge elab-dual: elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- $* 2>&1 | tail -n 20
	@grep -q "ELAB PASS" $(BUILD)/elab/$*.log

clean:
	rm -rf $(BUILD)

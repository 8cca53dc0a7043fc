# Register block and command list test, programmed through the C register header
REGS_BUILD := $(BUILD)/regs
REGS_RTL   := rtl/cmb_pkg.sv rtl/cmb_ram_rf.sv rtl/cmb_regs.sv rtl/cmb_init_power.sv \
              rtl/chk/cmb_regs_chk.sv rtl/chk/cmb_init_power_chk.sv
REGS_TB    := dv/regs/regs_tb.sv dv/regs/regs_fw.c
REGS_DEPS  := $(REGS_TB) include/cmb_ddrc_regs.h
REGS_FLAGS := --binary --timing --assert -j $(JOBS) --top-module regs_tb --timescale 1ns/1ps \
              -Wno-fatal -CFLAGS "-I$(TOP)/include"

.PHONY: test-regs test-regs-server test-regs-edge test-regs-dual test-regs-top

# The unit harness runs in CI for the three builds. test-regs-top runs the same
# program against the whole server build and takes several minutes to compile.
test-regs: test-regs-server test-regs-edge test-regs-dual

REGS_PARAMS_server := -GEdge=0 -GChannels=1
REGS_PARAMS_edge   := -GEdge=1 -GChannels=1
REGS_PARAMS_dual   := -GEdge=0 -GChannels=2

test-regs-server test-regs-edge test-regs-dual test-regs-top: test-regs-%: $(REGS_BUILD)/%/Vregs_tb
	@$(REGS_BUILD)/$*/Vregs_tb > $(REGS_BUILD)/$*/run.log 2>&1; status=$$?; \
	  grep -E "^FAIL|^regs:|Assertion failed" $(REGS_BUILD)/$*/run.log | sed 's/^/$*: /'; \
	  grep -q "^regs: [0-9]* passed, 0 failed" $(REGS_BUILD)/$*/run.log && [ $$status -eq 0 ] || \
	  { tail -n 20 $(REGS_BUILD)/$*/run.log; echo "test-regs-$* FAILED"; exit 1; }

$(REGS_BUILD)/server/Vregs_tb $(REGS_BUILD)/edge/Vregs_tb $(REGS_BUILD)/dual/Vregs_tb: $(REGS_BUILD)/%/Vregs_tb: $(REGS_RTL) $(REGS_DEPS)
	@mkdir -p $(REGS_BUILD)/$*
	$(VERILATOR) $(REGS_FLAGS) $(REGS_PARAMS_$*) -Mdir $(REGS_BUILD)/$*/obj -o ../Vregs_tb \
	  $(REGS_RTL) $(REGS_TB) > $(REGS_BUILD)/$*/build.log 2>&1 || \
	  { tail -n 40 $(REGS_BUILD)/$*/build.log; exit 1; }

$(REGS_BUILD)/top/Vregs_tb: $(SERVER_F) $(CHK_F) $(shell cat $(SERVER_F) $(CHK_F) 2>/dev/null) $(REGS_DEPS)
	@mkdir -p $(REGS_BUILD)/top
	$(VERILATOR) $(REGS_FLAGS) +define+CMB_REGS_TOP -GEdge=0 -Mdir $(REGS_BUILD)/top/obj \
	  -o ../Vregs_tb -f $(SERVER_F) -f $(CHK_F) $(REGS_TB) > $(REGS_BUILD)/top/build.log 2>&1 || \
	  { tail -n 40 $(REGS_BUILD)/top/build.log; exit 1; }

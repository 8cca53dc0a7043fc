# DIMM model self-test. The C++ is built at -O0 because the test runs for well under a second
# and gcc takes minutes to optimize its one long initial block.
DIMM_BUILD := $(BUILD)/dimm
DIMM_SRC   := rtl/cmb_pkg.sv dv/tb/cmb_dimm_model.sv dv/tb/cmb_dimm_selftest.sv

.PHONY: test-dimm

test-dimm: $(DIMM_BUILD)/Vcmb_dimm_selftest
	@$(DIMM_BUILD)/Vcmb_dimm_selftest > $(DIMM_BUILD)/selftest.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|dimm:)|^  " $(DIMM_BUILD)/selftest.log; \
	  grep -q "^dimm: [0-9]* passed, 0 failed" $(DIMM_BUILD)/selftest.log && [ $$status -eq 0 ] || \
	  { tail -n 20 $(DIMM_BUILD)/selftest.log; echo "test-dimm FAILED"; exit 1; }

$(DIMM_BUILD)/Vcmb_dimm_selftest: $(DIMM_SRC)
	@mkdir -p $(DIMM_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --top-module cmb_dimm_selftest \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(DIMM_BUILD)/obj -o ../Vcmb_dimm_selftest $(DIMM_SRC) > $(DIMM_BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(DIMM_BUILD)/build.log; exit 1; }

# ECC unit testbench and galois vector check

BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
ECC_BUILD := $(BUILD)/ecc
ECC_CASES := dv/tests/cases
ECC_VECTORS := ecc_codeword.txt ecc_line_enc.txt ecc_line_dec.txt
ECC_RTL := rtl/cmb_pkg.sv rtl/cmb_ecc_enc.sv rtl/cmb_ecc_dec.sv rtl/cmb_ecc_line_enc.sv \
           rtl/cmb_ecc_line_dec.sv rtl/chk/cmb_ecc_dec_chk.sv rtl/chk/cmb_ecc_line_dec_chk.sv
ECC_TB := dv/ecc/cmb_ecc_tb_if.sv dv/ecc/cmb_ecc_tb_pkg.sv dv/ecc/tb_ecc.sv

# Undriven bits start random, so nothing may rely on initial values
ECC_VFLAGS := --binary --assert --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-UNUSEDPARAM -j $(JOBS) --top-module tb_ecc
ECC_RUN_FLAGS := +verilator+seed+7 +verilator+rand+reset+2

.PHONY: test-ecc ecc-vectors-check

$(ECC_BUILD)/obj/Vtb_ecc: $(ECC_RTL) $(ECC_TB)
	@mkdir -p $(ECC_BUILD)
	$(VERILATOR) $(ECC_VFLAGS) --Mdir $(ECC_BUILD)/obj $(ECC_RTL) $(ECC_TB) > $(ECC_BUILD)/build.log 2>&1 \
	  || { cat $(ECC_BUILD)/build.log; exit 1; }

# Passes only when the bench ran to its summary with vectors checked and none failed
test-ecc: $(ECC_BUILD)/obj/Vtb_ecc
	@$(ECC_BUILD)/obj/Vtb_ecc +cases=$(ECC_CASES) $(ECC_RUN_FLAGS) > $(ECC_BUILD)/test.log 2>&1; \
	  rc=$$?; grep -v '^ecc: ' $(ECC_BUILD)/test.log; \
	  summary=$$(grep '^ecc: [0-9]* passed, [0-9]* failed$$' $(ECC_BUILD)/test.log); \
	  if [ $$rc -ne 0 ] || ! echo "$$summary" | grep -q '^ecc: [1-9][0-9]* passed, 0 failed$$'; then \
	    echo "ecc: test-ecc failed (exit $$rc)"; echo "$${summary:-ecc: 0 passed, 1 failed}"; exit 1; fi; \
	  echo "$$summary"

# Regenerates the vectors and the poison proof, then compares with the committed files
ecc-vectors-check:
	@mkdir -p $(ECC_BUILD)/vectors
	$(PYTHON) dv/ecc/gen_ecc_vectors.py --out $(ECC_BUILD)/vectors --check-package rtl/cmb_pkg.sv
	@for f in $(ECC_VECTORS); do diff -q $(ECC_CASES)/$$f $(ECC_BUILD)/vectors/$$f || exit 1; done
	@echo "ecc vectors: committed files match the generator"

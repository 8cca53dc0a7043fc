# Mutation testing against the rows of dv/mutants/mutants.tsv
PYTHON         ?= python3
JOBS           ?= $(shell nproc)
MUTANTS        := $(PYTHON) scripts/mutants.py
MUTANT_TIMEOUT ?= 2400
# A copy of the two-channel testbench compiles for up to 25 minutes on a loaded machine
MUTANT_TIMEOUT_DUAL ?= 3600
# Make jobs inside one row's copy
MUTANT_JOBS    ?= 1
MUTANT_TARGET   = $(patsubst test-%,%,$(UNIT))
# Optimization of the copies' testbench builds, e.g. -O0, which changes speed only
MUTANT_TB_OPT   ?=
MUTANT_UNIT_OPT ?=
export MUTANT_TB_OPT MUTANT_UNIT_OPT

.PHONY: mutants mutants-unit mutants-check

# Every row in its own copy under build/mutants, JOBS rows at a time. The
# verdicts come from the report, so a failing row does not stop the others.
mutants:
	@$(MUTANTS) ids --longest-first | xargs -r -P $(JOBS) -n 1 $(MUTANTS) run --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) || true
	@$(MUTANTS) report

mutants-unit:
	@case "$(MUTANT_TARGET)" in ecc|sched|regs|top|dual) ;; \
	  *) echo "mutants-unit: set UNIT to ecc, sched, regs, top or dual"; exit 1 ;; esac
	@$(MUTANTS) ids --target $(MUTANT_TARGET) --longest-first | \
	  xargs -r -P $(JOBS) -n 1 $(MUTANTS) run --jobs $(MUTANT_JOBS) \
	  --timeout $(if $(filter dual,$(MUTANT_TARGET)),$(MUTANT_TIMEOUT_DUAL),$(MUTANT_TIMEOUT)) || true
	@$(MUTANTS) report --target $(MUTANT_TARGET)

# Every row's line is still in the RTL, by its number or its unique text
mutants-check:
	@$(MUTANTS) check

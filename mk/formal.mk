# SymbiYosys proofs (make formal) and their mutation sanity checks (make formal-mutants)

TOP          ?= $(CURDIR)
BUILD        ?= $(TOP)/build
SBY          ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
# Wall-clock limit per proof. The group timing proof took 690 s and the RFM
# bound proof 136 s on a busy machine, and CI runs the proofs beside its other
# lanes, so the limit leaves room for that. A time-out still fails the proof.
FORMAL_LIMIT ?= 1800

FORMAL_PROOFS := txn_queue sched timing_bank timing_group axi_port_rd refresh_rh_debt refresh_rh_count \
                 refresh_rh_reset sched_rfm bw_cap

# One-line faults, one per proof
FORMAL_MUTANTS ?= $(TOP)/formal/cmb_formal_mutants.txt

.PHONY: formal formal-mutants mutant-proof

# A proof passes only when SymbiYosys reports PASS within the limit
formal:
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  (cd $(TOP)/formal && timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FORMAL_BUILD)/$$proof cmb_$$proof.sby) \
	    > $(FORMAL_BUILD)/$$proof.log 2>&1; \
	  took=$$(( $$(date +%s) - start )); \
	  if grep -q 'DONE (PASS' $(FORMAL_BUILD)/$$proof.log; then \
	    pass=$$((pass + 1)); echo "PASS $$proof ($$took s)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$proof ($$took s)"; \
	    grep -m 5 -E 'Assert failed|failed assertion|ERROR|DONE' $(FORMAL_BUILD)/$$proof.log; \
	  fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Each fault is applied to a copy of the RTL, and its proof must fail on it
formal-mutants:
	@mkdir -p $(FORMAL_BUILD)/mutants
	@caught=0; missed=0; count=0; \
	while IFS='|' read -r proof file expr; do \
	  case "$$proof" in ''|'#'*) continue ;; esac; \
	  count=$$((count + 1)); \
	  dir=$(FORMAL_BUILD)/mutants/$$count.$$proof; mkdir -p $$dir; \
	  sed -e "$$expr" $(TOP)/rtl/$$file > $$dir/$$file; \
	  if cmp -s $(TOP)/rtl/$$file $$dir/$$file; then \
	    missed=$$((missed + 1)); echo "MISSED $$proof: the fault does not apply to $$file"; continue; \
	  fi; \
	  sed -e "s#^../rtl/$$file\$$#$$dir/$$file#" $(TOP)/formal/cmb_$$proof.sby > $$dir/cmb_$$proof.sby; \
	  start=$$(date +%s); \
	  (cd $(TOP)/formal && timeout $(FORMAL_LIMIT) $(SBY) -f -d $$dir/run $$dir/cmb_$$proof.sby) \
	    > $$dir.log 2>&1 < /dev/null; \
	  took=$$(( $$(date +%s) - start )); \
	  if grep -q 'DONE (FAIL' $$dir.log; then \
	    caught=$$((caught + 1)); \
	    echo "CAUGHT $$proof ($$took s): $$(grep -m 1 -oE 'Assert failed in [^ ]+ [a-z_0-9]+|failed assertion [^ ]+' $$dir.log)"; \
	  else \
	    missed=$$((missed + 1)); echo "MISSED $$proof ($$took s)"; \
	  fi; \
	done < $(FORMAL_MUTANTS); \
	echo "formal-mutants: $$caught caught, $$missed missed"; \
	[ $$missed -eq 0 ]

# Sequential equivalence of a surviving mutant with the original, for the mutant
# runner: make mutant-proof MUTANT=m39 [GATE=<mutant copy>/rtl]. Without GATE the
# row is applied to a fresh copy first. The mutant's module is renamed so that
# both copies sit side by side in one miter.
MUTANT_PROOF_UNIT_m39 := cmb_init_power
MUTANT_PROOF_WORK      = $(BUILD)/mutant-proof/$(MUTANT)

mutant-proof:
	@test -n "$(MUTANT_PROOF_UNIT_$(MUTANT))" || { echo "mutant-proof: no proof for '$(MUTANT)'"; exit 1; }
	@rm -rf $(MUTANT_PROOF_WORK)
	@mkdir -p $(MUTANT_PROOF_WORK)/gate
	@gate="$(GATE)"; \
	if [ -z "$$gate" ]; then \
	  $(PYTHON) scripts/mutants.py apply $(MUTANT) $(MUTANT_PROOF_WORK)/copy > /dev/null || exit 1; \
	  gate=$(MUTANT_PROOF_WORK)/copy/rtl; \
	fi; \
	unit=$(MUTANT_PROOF_UNIT_$(MUTANT)); \
	sed -e "s/^module $$unit\b/module $${unit}_gate/" $$gate/$$unit.sv > $(MUTANT_PROOF_WORK)/gate/$${unit}_gate.sv; \
	sed -e "s#@GOLD@#$(TOP)/rtl#; s#@GATE@#$(MUTANT_PROOF_WORK)/gate#; s#@MITER@#$(TOP)/dv/mutants#" \
	  $(TOP)/dv/mutants/$(MUTANT).sby > $(MUTANT_PROOF_WORK)/$(MUTANT).sby
	@start=$$(date +%s); \
	(cd $(MUTANT_PROOF_WORK) && timeout $(FORMAL_LIMIT) $(SBY) -f -d run $(MUTANT).sby) > $(MUTANT_PROOF_WORK).log 2>&1; \
	took=$$(( $$(date +%s) - start )); \
	if grep -q 'DONE (PASS' $(MUTANT_PROOF_WORK).log; then \
	  echo "mutant-proof $(MUTANT): equivalent ($$took s)"; \
	else \
	  echo "mutant-proof $(MUTANT): not proved ($$took s, log $(MUTANT_PROOF_WORK).log)"; \
	  grep -m 5 -E 'failed assertion|ERROR|DONE' $(MUTANT_PROOF_WORK).log; exit 1; \
	fi

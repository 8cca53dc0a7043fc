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

# Proofs outside CI (make formal-deep). The port's induction runs on a copy of
# the package with 8 return slots, because at 16 and 32 the solver did not
# finish within half an hour.
FORMAL_DEEP_PROOFS ?= axi_port_rd_deep axi_port_rd_induct
FORMAL_INDUCT_SLOTS  ?= 8
FORMAL_INDUCT_SLOT_W ?= 3

# One-line faults, one per proof
FORMAL_MUTANTS ?= $(TOP)/formal/cmb_formal_mutants.txt

.PHONY: formal formal-deep formal-mutants mutant-proof

# A proof passes only when SymbiYosys reports PASS within the limit: $(1) the proofs,
# $(2) the shell expression of a proof's sby file, $(3) the summary's name
define formal_proofs
@pass=0; fail=0; \
for proof in $(1); do \
  sby_file=$(2); \
  start=$$(date +%s); \
  (cd $(TOP)/formal && timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FORMAL_BUILD)/$$proof $$sby_file) \
    > $(FORMAL_BUILD)/$$proof.log 2>&1 < /dev/null; \
  took=$$(( $$(date +%s) - start )); \
  if grep -q 'DONE (PASS' $(FORMAL_BUILD)/$$proof.log; then \
    pass=$$((pass + 1)); echo "PASS $$proof ($$took s)"; \
  else \
    fail=$$((fail + 1)); echo "FAIL $$proof ($$took s)"; \
    grep -m 5 -E 'Assert failed|failed assertion|ERROR|DONE' $(FORMAL_BUILD)/$$proof.log; \
  fi; \
done; \
echo "$(3): $$pass passed, $$fail failed"; \
[ $$fail -eq 0 ]
endef

formal:
	@mkdir -p $(FORMAL_BUILD)
	$(call formal_proofs,$(FORMAL_PROOFS),cmb_$$proof.sby,formal)

# The induction proof reads the package copy in place of rtl/cmb_pkg.sv, through a copy
# of its sby file
formal-deep:
	@mkdir -p $(FORMAL_BUILD)/deep
	@sed -e 's/ReturnSlots = 32;/ReturnSlots = $(FORMAL_INDUCT_SLOTS);/' \
	     -e 's/ReturnSlotW = 5;/ReturnSlotW = $(FORMAL_INDUCT_SLOT_W);/' \
	     $(TOP)/rtl/cmb_pkg.sv > $(FORMAL_BUILD)/deep/cmb_pkg.sv
	@grep -q 'ReturnSlots = $(FORMAL_INDUCT_SLOTS);' $(FORMAL_BUILD)/deep/cmb_pkg.sv || \
	  { echo "formal-deep: the return slot count was not set in the package copy"; exit 1; }
	@sed -e "s#^../rtl/cmb_pkg.sv\$$#$(FORMAL_BUILD)/deep/cmb_pkg.sv#" $(TOP)/formal/cmb_axi_port_rd_induct.sby \
	  > $(FORMAL_BUILD)/deep/cmb_axi_port_rd_induct.sby
	$(call formal_proofs,$(FORMAL_DEEP_PROOFS),$$(if [ $$proof = axi_port_rd_induct ]; then echo $(FORMAL_BUILD)/deep/cmb_$$proof.sby; else echo cmb_$$proof.sby; fi),formal-deep)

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

# Equivalence of a surviving mutant with the original, for the mutant runner:
# make mutant-proof MUTANT=m19 [GATE=<mutant copy>/rtl] [AGAINST=m14]. Without GATE
# the row (or the row AGAINST, to show that the proof finds a real fault) is applied
# to a fresh copy first. A row proves by eqy (dv/mutants/ID.eqy) or by a sequential
# miter (ID.sby), in which the mutant's module is renamed so that both copies sit
# side by side. An eqy proof that uses the sat strategy is refused, because that
# strategy starts a gold flop unknown, and an unknown value matches any gate value,
# so it can pass a partition around a flop that differs.
MUTANT_PROOF_UNIT_m39 := cmb_init_power
MUTANT_PROOF_JOBS     ?= 2
MUTANT_PROOF_WORK      = $(BUILD)/mutant-proof/$(MUTANT)$(if $(AGAINST),-$(AGAINST))
MUTANT_PROOF_EQY       = $(TOP)/dv/mutants/$(MUTANT).eqy

mutant-proof:
	@test -f $(MUTANT_PROOF_EQY) -o -n "$(MUTANT_PROOF_UNIT_$(MUTANT))" || \
	  { echo "mutant-proof: no proof for '$(MUTANT)'"; exit 1; }
	@! grep -qE '^[[:space:]]*use[[:space:]]+sat\b' $(MUTANT_PROOF_EQY) 2> /dev/null || \
	  { echo "mutant-proof $(MUTANT): refused, $(MUTANT).eqy uses the sat strategy"; exit 1; }
	@rm -rf $(MUTANT_PROOF_WORK)
	@mkdir -p $(MUTANT_PROOF_WORK)/gate
	@gate="$(GATE)"; \
	if [ -z "$$gate" ]; then \
	  $(PYTHON) scripts/mutants.py apply $(or $(AGAINST),$(MUTANT)) $(MUTANT_PROOF_WORK)/copy > /dev/null || exit 1; \
	  gate=$(MUTANT_PROOF_WORK)/copy/rtl; \
	fi; \
	gate=$$(cd $$gate && pwd) || exit 1; \
	if [ -f $(MUTANT_PROOF_EQY) ]; then \
	  sed -e "s#@GOLD@#$(TOP)/rtl#g; s#@GATE@#$$gate#g" $(MUTANT_PROOF_EQY) > $(MUTANT_PROOF_WORK)/$(MUTANT).eqy; \
	else \
	  unit=$(MUTANT_PROOF_UNIT_$(MUTANT)); \
	  sed -e "s/^module $$unit\b/module $${unit}_gate/" $$gate/$$unit.sv > $(MUTANT_PROOF_WORK)/gate/$${unit}_gate.sv; \
	  sed -e "s#@GOLD@#$(TOP)/rtl#; s#@GATE@#$(MUTANT_PROOF_WORK)/gate#; s#@MITER@#$(TOP)/dv/mutants#" \
	    $(TOP)/dv/mutants/$(MUTANT).sby > $(MUTANT_PROOF_WORK)/$(MUTANT).sby; \
	fi
	@start=$$(date +%s); \
	if [ -f $(MUTANT_PROOF_EQY) ]; then \
	  (cd $(MUTANT_PROOF_WORK) && timeout $(FORMAL_LIMIT) eqy -f -j $(MUTANT_PROOF_JOBS) -d run $(MUTANT).eqy) \
	    > $(MUTANT_PROOF_WORK).log 2>&1 < /dev/null; \
	else \
	  (cd $(MUTANT_PROOF_WORK) && timeout $(FORMAL_LIMIT) $(SBY) -f -d run $(MUTANT).sby) \
	    > $(MUTANT_PROOF_WORK).log 2>&1 < /dev/null; \
	fi; \
	took=$$(( $$(date +%s) - start )); \
	if grep -q 'DONE (PASS' $(MUTANT_PROOF_WORK).log; then \
	  echo "mutant-proof $(MUTANT): equivalent ($$took s)"; \
	elif grep -q 'DONE (FAIL' $(MUTANT_PROOF_WORK).log; then \
	  echo "mutant-proof $(MUTANT): different ($$took s, log $(MUTANT_PROOF_WORK).log)"; \
	  grep -m 5 -E 'failed assertion|partitions not equivalent' $(MUTANT_PROOF_WORK).log; exit 1; \
	else \
	  echo "mutant-proof $(MUTANT): not proved ($$took s, log $(MUTANT_PROOF_WORK).log)"; \
	  grep -m 5 -E 'ERROR|equivalence unknown|timeout|DONE' $(MUTANT_PROOF_WORK).log; exit 1; \
	fi

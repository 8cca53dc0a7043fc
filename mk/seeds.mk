# Seed sweep of the random top-level tests on every build, outside CI
SEED_TESTS := $(TB_TESTS_RANDOM)
SEED_COUNT ?= 20
SEED_DIR   := $(TB_BUILD)/seeds
# Seed by seed, so that a sweep stopped early has covered every test and build alike
SEED_RUNS  := $(foreach s,$(shell seq 1 $(SEED_COUNT)),$(foreach b,$(TB_BUILDS),$(foreach t,$(SEED_TESTS),$(SEED_DIR)/$(b).$(t).$(s).res)))

.PHONY: test-seeds

$(foreach b,server edge dual,$(eval $(filter $(SEED_DIR)/$(b).%,$(SEED_RUNS)): $(SEED_DIR)/$(b).%.res: $(TB_BUILD)/$(b)/Vcmb_tb_top))
$(SEED_RUNS):
	@mkdir -p $(SEED_DIR)
	@name=$(basename $(notdir $@)); build=$${name%%.*}; rest=$${name#*.}; test=$${rest%.*}; seed=$${rest##*.}; \
	  timeout 900 $(TB_BUILD)/$$build/Vcmb_tb_top +TEST=$$test +SEED=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $(SEED_DIR)/$$name.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^TEST PASSED $$test" $(SEED_DIR)/$$name.log; \
	  then echo pass > $@; else echo fail > $@; fi

# One line per failing run with its first error; the run fails if any seed does
test-seeds: $(SEED_RUNS)
	@pass=0; fail=0; \
	  for r in $(SEED_RUNS); do \
	    name=$$(basename $$r .res); \
	    if [ "$$(cat $$r)" = pass ]; then pass=$$((pass + 1)); continue; fi; \
	    fail=$$((fail + 1)); \
	    first=$$(grep -m 1 -E "ERROR|CHECK FAILED|VIOLATION|WATCHDOG|%Error|Assertion|FAILED" $(SEED_DIR)/$$name.log); \
	    echo "FAIL $$name: $${first:-no error line, see $(SEED_DIR)/$$name.log}"; \
	  done; \
	  echo "seeds: $$pass passed, $$fail failed"; \
	  rm -f $(SEED_RUNS); \
	  [ $$fail -eq 0 ]

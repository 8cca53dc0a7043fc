# Coverage: RTL line and branch coverage and the test-plan cover points
COV_BUILD   := $(BUILD)/cov
COV_MIN     ?= 90
COV_EXCL    := dv/coverage_exclusions.txt
COV_METRICS := --coverage-line --coverage-user
# The unit benches' runs take seconds, so their coverage builds skip the optimizer and share
# the object cache with everything else
COV_UNIT_MAKE := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0\ -g0 OPT_GLOBAL=-O0 OBJCACHE=$(TB_CCACHE)"

# The top-level data are those of make test-top, whose testbench carries the coverage
# instrumentation. The unit benches get coverage builds of their own.
COV_SCHED_RUNS := $(foreach r,$(SCHED_RUNS_SERVER),$(COV_BUILD)/run/sched.server.$(subst :,.,$(r)).res) \
                  $(foreach r,$(SCHED_RUNS_EDGE),$(COV_BUILD)/run/sched.edge.$(subst :,.,$(r)).res)
COV_UNIT_RUNS  := $(COV_BUILD)/run/ecc.res $(COV_BUILD)/run/regs.server.res \
                  $(COV_BUILD)/run/regs.edge.res $(COV_SCHED_RUNS)
COV_TB_BINS    := $(foreach b,$(TB_BUILDS),$(TB_BUILD)/$(b)/Vcmb_tb_top)

.PHONY: coverage coverage-top coverage-units cov-build

cov-build: $(COV_BUILD)/ecc/Vtb_ecc $(COV_BUILD)/sched/server/Vcmb_sched_tb $(COV_BUILD)/sched/edge/Vcmb_sched_tb \
           $(COV_BUILD)/regs/server/Vregs_tb $(COV_BUILD)/regs/edge/Vregs_tb

# Unit bench builds
$(COV_BUILD)/ecc/Vtb_ecc: $(ECC_RTL) $(ECC_TB)
	@mkdir -p $(COV_BUILD)/ecc
	@$(VERILATOR) $(ECC_VFLAGS) $(COV_METRICS) $(COV_UNIT_MAKE) -Mdir $(COV_BUILD)/ecc/obj -o ../Vtb_ecc \
	  $(ECC_RTL) $(ECC_TB) > $(COV_BUILD)/ecc/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/ecc/build.log; exit 1; }

$(COV_BUILD)/sched/server/Vcmb_sched_tb $(COV_BUILD)/sched/edge/Vcmb_sched_tb: $(COV_BUILD)/sched/%/Vcmb_sched_tb: $(SCHED_RTL) $(SCHED_DV)
	@mkdir -p $(COV_BUILD)/sched/$*
	@$(VERILATOR) $(SCHED_VFLAGS) $(COV_METRICS) $(COV_UNIT_MAKE) \
	  $(if $(filter edge,$*),-GQueueDepth=16 -GScIndex=1,-GQueueDepth=32 -GScIndex=0) \
	  -Mdir $(COV_BUILD)/sched/$*/obj -o ../Vcmb_sched_tb $(SCHED_RTL) $(SCHED_DV) \
	  > $(COV_BUILD)/sched/$*/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/sched/$*/build.log; exit 1; }

$(COV_BUILD)/regs/server/Vregs_tb $(COV_BUILD)/regs/edge/Vregs_tb: $(COV_BUILD)/regs/%/Vregs_tb: $(REGS_RTL) $(REGS_DEPS)
	@mkdir -p $(COV_BUILD)/regs/$*
	@$(VERILATOR) $(REGS_FLAGS) $(COV_METRICS) $(COV_UNIT_MAKE) -GEdge=$(if $(filter edge,$*),1,0) \
	  -Mdir $(COV_BUILD)/regs/$*/obj -o ../Vregs_tb $(REGS_RTL) $(REGS_TB) \
	  > $(COV_BUILD)/regs/$*/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/regs/$*/build.log; exit 1; }

# Unit bench runs. Each writes its own data file, and only a passing run keeps it. A run
# is repeated when its bench is rebuilt.
$(COV_BUILD)/run/ecc.res: $(COV_BUILD)/ecc/Vtb_ecc $(wildcard $(ECC_CASES)/*.txt)
	@mkdir -p $(COV_BUILD)/run; rm -f $(@:.res=.dat)
	@$< +cases=$(ECC_CASES) $(ECC_RUN_FLAGS) +verilator+coverage+file+$(@:.res=.dat) \
	  > $(@:.res=.log) 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q '^ecc: [1-9][0-9]* passed, 0 failed$$' $(@:.res=.log); \
	  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi

$(COV_BUILD)/run/sched.server.%.res: $(COV_BUILD)/sched/server/Vcmb_sched_tb
	@$(call cov_sched_run,server,$*)

$(COV_BUILD)/run/sched.edge.%.res: $(COV_BUILD)/sched/edge/Vcmb_sched_tb
	@$(call cov_sched_run,edge,$*)

define cov_sched_run
mkdir -p $(COV_BUILD)/run; rm -f $(@:.res=.dat); \
  timeout 600 $(COV_BUILD)/sched/$(1)/Vcmb_sched_tb +test=$(basename $(2)) +seed=$(subst .,,$(suffix $(2))) \
    +verilator+coverage+file+$(@:.res=.dat) > $(@:.res=.log) 2>&1; \
  if grep -q '^RESULT: PASS' $(@:.res=.log) && ! grep -q 'Assertion failed' $(@:.res=.log); \
  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi
endef

$(COV_BUILD)/run/regs.%.res: $(COV_BUILD)/regs/%/Vregs_tb
	@mkdir -p $(COV_BUILD)/run; rm -f $(@:.res=.dat)
	@$< +verilator+coverage+file+$(@:.res=.dat) > $(@:.res=.log) 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^regs: [0-9]* passed, 0 failed" $(@:.res=.log); \
	  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi

coverage-units: $(COV_UNIT_RUNS)
	@pass=0; fail=0; \
	  for r in $(COV_UNIT_RUNS); do \
	    name=$$(basename $$r .res); \
	    if [ "$$(cat $$r)" = pass ]; then pass=$$((pass + 1)); continue; fi; \
	    fail=$$((fail + 1)); echo "FAIL $$name (not counted, log $(COV_BUILD)/run/$$name.log)"; \
	  done; \
	  echo "unit bench data: $$pass runs passed, $$fail failed"; \
	  echo $$fail > $(COV_BUILD)/unit_failures

# A top-level run has a result when its log or data file is newer than its testbench. A
# passing run leaves its data file, and a failing one only its log. Runs without a result
# are run here, so make coverage also works without a make test before it.
coverage-top: $(COV_TB_BINS)
	@mkdir -p $(COV_BUILD); missing=""; \
	  for r in $(TB_RUNS); do \
	    name=$$(basename $$r .res); bin=$(TB_BUILD)/$${name%%.*}/Vcmb_tb_top; \
	    log=$(TB_BUILD)/run/$$name.log; dat=$(TB_BUILD)/run/$$name.dat; \
	    if [ $$dat -nt $$bin ]; then continue; fi; \
	    if [ $$log -nt $$bin ] && grep -q "^RUN TIME" $$log; then continue; fi; \
	    missing="$$missing $$r"; \
	  done; \
	  if [ -n "$$missing" ]; then \
	    echo "coverage: running $$(echo $$missing | wc -w) top-level runs without a result"; \
	    $(MAKE) --no-print-directory $$missing; rm -f $$missing; \
	  fi
	@pass=0; fail=0; known=0; : > $(COV_BUILD)/top_data; \
	  for r in $(TB_RUNS); do \
	    name=$$(basename $$r .res); test=$${name#*.}; dat=$(TB_BUILD)/run/$$name.dat; \
	    if [ -f $$dat ]; then pass=$$((pass + 1)); echo "$$dat" >> $(COV_BUILD)/top_data; continue; fi; \
	    reason=$$(grep -hE "^($$name|$$test)[[:space:]]" $(TB_KNOWN) 2>/dev/null | head -n 1 | cut -d' ' -f2-); \
	    if [ -n "$$reason" ]; then known=$$((known + 1)); echo "KNOWN FAIL $$name (not counted): $$reason"; \
	    else fail=$$((fail + 1)); echo "FAIL $$name (not counted, log $(TB_BUILD)/run/$$name.log)"; fi; \
	  done; \
	  echo "top-level data: $$pass runs passed, $$fail failed ($$known known failures)"; \
	  echo $$fail > $(COV_BUILD)/top_failures

# Merge per build, annotate and check. A failing run is reported and its data left out,
# and it fails the target unless the top-level known-failure list names it.
coverage: coverage-top coverage-units
	@rm -rf $(COV_BUILD)/annotate $(COV_BUILD)/*.dat
	@for b in $(TB_BUILDS); do \
	  dats="$$(grep "/$$b\.[^/]*\.dat$$" $(COV_BUILD)/top_data) $$(ls $(COV_BUILD)/run/ecc.dat \
	    $(COV_BUILD)/run/regs.$$b.dat $(COV_BUILD)/run/sched.$$b.*.dat 2>/dev/null)"; \
	  if [ -z "$$(echo $$dats)" ]; then echo "coverage: no data file of the $$b build"; continue; fi; \
	  verilator_coverage --write $(COV_BUILD)/$$b.dat $$dats > $(COV_BUILD)/merge.$$b.log 2>&1 || \
	    { cat $(COV_BUILD)/merge.$$b.log; rm -f $(COV_BUILD)/$$b.dat; }; \
	done
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(wildcard $(foreach b,$(TB_BUILDS),$(COV_BUILD)/$(b).dat)) \
	  > $(COV_BUILD)/merge.log 2>&1 && verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > $(COV_BUILD)/annotate.log 2>&1 || echo "coverage: no annotated sources"
	@$(PYTHON) scripts/coverage_report.py $(foreach b,$(TB_BUILDS),--data $(b)=$(COV_BUILD)/$(b).dat) \
	  --exclusions $(COV_EXCL) --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt
	@[ "$$(cat $(COV_BUILD)/top_failures)" = 0 ] && [ "$$(cat $(COV_BUILD)/unit_failures)" = 0 ]

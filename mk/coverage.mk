# Coverage: RTL line and branch coverage and the test-plan cover points
COV_BUILD   := $(BUILD)/cov
COV_BUILDS  := server edge
COV_TESTS   := $(TB_TESTS)
COV_SEED    ?= 1
COV_JOBS    ?= $(JOBS)
COV_MIN     ?= 90
COV_EXCL    := dv/coverage_exclusions.txt
COV_METRICS := --coverage-line --coverage-user
COV_SRC     := $(TB_SRC) dv/tb/cmb_cover.sv

# Same testbench flags as the top-level tests, plus coverage
COV_OPT     ?= -O0
COV_FLAGS   := --binary --timing --assert $(COV_METRICS) -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               +incdir+dv/tb +incdir+dv/tests --top-module cmb_tb_top \
               -MAKEFLAGS "OPT_FAST=$(COV_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O0"

COV_TOP_RUNS   := $(foreach b,$(COV_BUILDS),$(foreach t,$(COV_TESTS),$(COV_BUILD)/run/top.$(b).$(t).res))
COV_SCHED_RUNS := $(foreach r,$(SCHED_RUNS_SERVER),$(COV_BUILD)/run/sched.server.$(subst :,.,$(r)).res) \
                  $(foreach r,$(SCHED_RUNS_EDGE),$(COV_BUILD)/run/sched.edge.$(subst :,.,$(r)).res)
COV_UNIT_RUNS  := $(COV_BUILD)/run/ecc.res $(COV_BUILD)/run/regs.server.res \
                  $(COV_BUILD)/run/regs.edge.res $(COV_SCHED_RUNS)
COV_RUNS       := $(COV_TOP_RUNS) $(COV_UNIT_RUNS)

.PHONY: coverage cov-build

cov-build: $(COV_BUILD)/server/Vcmb_tb_top $(COV_BUILD)/edge/Vcmb_tb_top $(COV_BUILD)/ecc/Vtb_ecc \
           $(COV_BUILD)/sched/server/Vcmb_sched_tb $(COV_BUILD)/sched/edge/Vcmb_sched_tb \
           $(COV_BUILD)/regs/server/Vregs_tb $(COV_BUILD)/regs/edge/Vregs_tb

# Builds
$(COV_BUILD)/server/Vcmb_tb_top $(COV_BUILD)/edge/Vcmb_tb_top: $(COV_BUILD)/%/Vcmb_tb_top: $(COV_SRC) $(TB_INC) $(TB_RTL)
	@mkdir -p $(COV_BUILD)/$*
	@echo "verilator: coverage testbench, $* build"
	@$(VERILATOR) $(COV_FLAGS) -GEdge=$(if $(filter edge,$*),1,0) -j $(COV_JOBS) \
	  -Mdir $(COV_BUILD)/$*/obj -o ../Vcmb_tb_top -f $(SERVER_F) $(TB_CHK) $(COV_SRC) \
	  > $(COV_BUILD)/$*/build.log 2>&1 || { grep -E "%Error" $(COV_BUILD)/$*/build.log | head -n 30; \
	  tail -n 5 $(COV_BUILD)/$*/build.log; exit 1; }

$(COV_BUILD)/ecc/Vtb_ecc: $(ECC_RTL) $(ECC_TB)
	@mkdir -p $(COV_BUILD)/ecc
	@$(VERILATOR) $(ECC_VFLAGS) $(COV_METRICS) -Mdir $(COV_BUILD)/ecc/obj -o ../Vtb_ecc \
	  $(ECC_RTL) $(ECC_TB) > $(COV_BUILD)/ecc/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/ecc/build.log; exit 1; }

$(COV_BUILD)/sched/server/Vcmb_sched_tb $(COV_BUILD)/sched/edge/Vcmb_sched_tb: $(COV_BUILD)/sched/%/Vcmb_sched_tb: $(SCHED_RTL) $(SCHED_DV)
	@mkdir -p $(COV_BUILD)/sched/$*
	@$(VERILATOR) $(SCHED_VFLAGS) $(COV_METRICS) \
	  $(if $(filter edge,$*),-GQueueDepth=16 -GScIndex=1,-GQueueDepth=32 -GScIndex=0) \
	  -Mdir $(COV_BUILD)/sched/$*/obj -o ../Vcmb_sched_tb $(SCHED_RTL) $(SCHED_DV) \
	  > $(COV_BUILD)/sched/$*/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/sched/$*/build.log; exit 1; }

$(COV_BUILD)/regs/server/Vregs_tb $(COV_BUILD)/regs/edge/Vregs_tb: $(COV_BUILD)/regs/%/Vregs_tb: $(REGS_RTL) $(REGS_DEPS)
	@mkdir -p $(COV_BUILD)/regs/$*
	@$(VERILATOR) $(REGS_FLAGS) $(COV_METRICS) -GEdge=$(if $(filter edge,$*),1,0) \
	  -Mdir $(COV_BUILD)/regs/$*/obj -o ../Vregs_tb $(REGS_RTL) $(REGS_TB) \
	  > $(COV_BUILD)/regs/$*/build.log 2>&1 || { tail -n 20 $(COV_BUILD)/regs/$*/build.log; exit 1; }

# Runs. Each writes its own data file, and only a passing run keeps it, because a failing
# run stops without writing one.
$(COV_BUILD)/run/top.server.%.res: $(COV_BUILD)/server/Vcmb_tb_top
	@$(call cov_top_run,server,$*)

$(COV_BUILD)/run/top.edge.%.res: $(COV_BUILD)/edge/Vcmb_tb_top
	@$(call cov_top_run,edge,$*)

define cov_top_run
mkdir -p $(COV_BUILD)/run; rm -f $(@:.res=.dat); \
  timeout $(TB_LIMIT) $(COV_BUILD)/$(1)/Vcmb_tb_top +TEST=$(2) +SEED=$(COV_SEED) \
    +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 +verilator+coverage+file+$(@:.res=.dat) \
    > $(@:.res=.log) 2>&1; status=$$?; \
  if [ $$status -eq 0 ] && grep -q "^TEST PASSED $(2)" $(@:.res=.log); \
  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi
endef

$(COV_BUILD)/run/ecc.res: $(COV_BUILD)/ecc/Vtb_ecc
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
  timeout 300 $(COV_BUILD)/sched/$(1)/Vcmb_sched_tb +test=$(basename $(2)) +seed=$(subst .,,$(suffix $(2))) \
    +verilator+coverage+file+$(@:.res=.dat) > $(@:.res=.log) 2>&1; \
  if grep -q '^RESULT: PASS' $(@:.res=.log) && ! grep -q 'Assertion failed' $(@:.res=.log); \
  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi
endef

$(COV_BUILD)/run/regs.%.res: $(COV_BUILD)/regs/%/Vregs_tb
	@mkdir -p $(COV_BUILD)/run; rm -f $(@:.res=.dat)
	@$< +verilator+coverage+file+$(@:.res=.dat) > $(@:.res=.log) 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^regs: [0-9]* passed, 0 failed" $(@:.res=.log); \
	  then echo pass > $@; else rm -f $(@:.res=.dat); echo fail > $@; fi

# Merge, annotate and check. A failing run is reported and its data left out, and it fails
# the target unless the top-level known-failure list names it.
coverage: $(COV_RUNS)
	@pass=0; fail=0; known=0; \
	  for r in $(COV_RUNS); do \
	    name=$$(basename $$r .res); \
	    if [ "$$(cat $$r)" = pass ]; then pass=$$((pass + 1)); continue; fi; \
	    test=$$(echo $$name | cut -d. -f3); \
	    reason=$$(case $$name in top.*) grep -hE "^($${name#top.}|$$test)[[:space:]]" $(TB_KNOWN) 2>/dev/null | head -n 1 | cut -d' ' -f2-;; esac); \
	    if [ -n "$$reason" ]; then known=$$((known + 1)); echo "KNOWN FAIL $$name (not counted): $$reason"; \
	    else fail=$$((fail + 1)); echo "FAIL $$name (not counted, log $(COV_BUILD)/run/$$name.log)"; fi; \
	  done; \
	  echo "coverage runs: $$pass passed, $$fail failed ($$known known failures)"; \
	  rm -f $(COV_RUNS); echo $$fail > $(COV_BUILD)/run_failures
	@rm -rf $(COV_BUILD)/annotate $(COV_BUILD)/merged.dat $(COV_BUILD)/server.dat $(COV_BUILD)/edge.dat
	@for b in server edge; do \
	  dats=$$(ls $(COV_BUILD)/run/top.$$b.*.dat $(COV_BUILD)/run/ecc.dat $(COV_BUILD)/run/regs.$$b.dat \
	    $(COV_BUILD)/run/sched.$$b.*.dat 2>/dev/null); \
	  if [ -z "$$dats" ]; then echo "coverage: no data file of the $$b build"; continue; fi; \
	  verilator_coverage --write $(COV_BUILD)/$$b.dat $$dats > $(COV_BUILD)/merge.$$b.log 2>&1 || \
	    { cat $(COV_BUILD)/merge.$$b.log; rm -f $(COV_BUILD)/$$b.dat; }; \
	done
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(wildcard $(COV_BUILD)/server.dat $(COV_BUILD)/edge.dat) \
	  > $(COV_BUILD)/merge.log 2>&1 && verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > $(COV_BUILD)/annotate.log 2>&1 || echo "coverage: no annotated sources"
	@$(PYTHON) scripts/coverage_report.py --data server=$(COV_BUILD)/server.dat --data edge=$(COV_BUILD)/edge.dat \
	  --exclusions $(COV_EXCL) --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt
	@[ "$$(cat $(COV_BUILD)/run_failures)" = 0 ]

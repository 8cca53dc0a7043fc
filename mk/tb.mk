# Top-level testbench: one binary per build, each build running its own test list
TB_BUILD  := $(BUILD)/tb
TB_BUILDS ?= server edge dual
TB_TESTS  := smoke regs random_mix random_hot random_rfm backpressure watermark_qos out_of_range same_id_reverse poison partial_chain \
             wrap_poison ecc reset_ctrl_alone power_min_time rh_reset sr_entry_open_page list_act_queued \
             same_cycle_return bypass_return reset_traffic reset_midburst \
             perf_stream perf_random perf_mix perf_latency \
             sched_reorder sched_bg_stream sched_hit_cap sched_merge_stream sched_watermark_share ref_same_bank rh_rfm_block rh_rfm_hammer rh_rfm_dec_one rh_refsb_decrement ref_rh_corner rh_rfm_order rh_rfm_kept_refsb rh_rfm_kept_pd rh_rfm_named_gap \
             ref_act_same_cycle arb_qos arb_aging arb_aged_partial arb_aged_partial_cap arb_aged_partial_cap_spread arb_cap arb_cap_phase arb_cap_own_heads same_id_split \
             power_idle power_sr_debt power_sr_command reset_in_power_down reset_in_self_refresh \
             reset_sr_exit scrub chipkill_line irq sb_selfcheck model_cases \
             reset_first_cycle reset_por_alone page_timeout_window page_timeout_list phy_delay_change \
             sr_dwell_change read_batch_cap_one
TB_TESTS_server := $(TB_TESTS)
TB_TESTS_edge   := $(TB_TESTS)
# The two-channel build runs every test above that applies to it, and its own tests
TB_TESTS_DUAL_OWN := dual_map_full dual_same_id_split dual_outstanding_32 dual_return_four \
             dual_partial_fetch dual_cap_rotate dual_all_ports_write dual_list_power \
             dual_reset_midburst_sr dual_reset_alone dual_device_fault dual_map_refused \
             dual_return_race read_after_b phy_delay_split dual_dram_reset_one
TB_TESTS_DUAL_SKIP :=
TB_TESTS_DUAL_ALL := $(filter-out $(TB_TESTS_DUAL_SKIP),$(TB_TESTS)) $(TB_TESTS_DUAL_OWN)
# The random tests, which make test-seeds also runs over many seeds
TB_TESTS_RANDOM := random_mix random_hot random_rfm backpressure reset_traffic perf_mix
# With TB_DUAL_SPLIT=1 the two-channel build runs only its own tests and the random tests
# under make test-top, and the rest of its list under make test-dual-rest
TB_DUAL_SPLIT ?= 0
TB_TESTS_DUAL_CI   := $(filter $(TB_TESTS_DUAL_OWN) $(TB_TESTS_RANDOM),$(TB_TESTS_DUAL_ALL))
TB_TESTS_DUAL_REST := $(filter-out $(TB_TESTS_DUAL_CI),$(TB_TESTS_DUAL_ALL))
TB_TESTS_dual   := $(if $(filter 1,$(TB_DUAL_SPLIT)),$(TB_TESTS_DUAL_CI),$(TB_TESTS_DUAL_ALL))
# The longest runs start first, so the last wave of a parallel make is short
TB_FIRST  := random_mix random_hot random_rfm backpressure reset_traffic perf_stream perf_random perf_mix \
             watermark_qos out_of_range
TB_ORDER   = $(filter $(TB_FIRST),$(1)) $(filter-out $(TB_FIRST),$(1))
TB_SEED   ?= 1
TB_JOBS   ?= 2
# At -O1 the generated C++ takes twice as long to compile as at -O0, but the runs take
# under a quarter of the processor time, and the coverage data are the same
TB_OPT    ?= -O1
TB_KNOWN  := dv/tests/known_failures.txt
# Wall-clock limit of one run. The longest tests (perf_random and perf_stream on the server
# build) took about 440 s of processor time at -O0, and CI runs the mutant and unit lanes
# beside the tests, so a run can get well under one core.
# The testbench's own cycle watchdog still ends a run that hangs.
TB_LIMIT  ?= 2400

# A shared object cache when ccache is installed. Mutant copies point CCACHE_DIR at the main
# build's cache, so a copy recompiles only the files its fault changed.
TB_CCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
export CCACHE_DIR ?= $(BUILD)/ccache

TB_SRC    := dv/tb/cmb_axi_if.sv dv/tb/cmb_apb_if.sv dv/tb/cmb_tb_pkg.sv \
             dv/tb/cmb_dimm_model.sv dv/tb/cmb_tb_top.sv
TB_INC    := $(wildcard dv/tb/*.svh dv/tests/*.svh)
DUAL_F    ?= rtl/cmb_ddrc_dual.f
TB_RTL    := $(sort $(shell cat $(SERVER_F) $(EDGE_F) $(DUAL_F) 2>/dev/null)) $(wildcard rtl/chk/*.sv)
TB_FLIST   = $(if $(filter dual,$(1)),$(DUAL_F),$(if $(filter edge,$(1)),$(EDGE_F),$(SERVER_F)))
TB_GFLAGS  = -GEdge=$(if $(filter edge,$(1)),1,0) -GChannels=$(if $(filter dual,$(1)),2,1)
TB_CHK    := $(if $(wildcard $(CHK_F)),-f $(CHK_F),$(wildcard rtl/chk/*.sv))
# Every generated file is compiled on its own, so a change to one module recompiles
# only its own files when a shared object cache is set up (OBJCACHE=ccache). The fast and
# slow precompiled headers need different command lines (-g0 is gcc's default), because
# ccache would otherwise hand one header back for both, and every later build that uses
# the cache would miss on the files compiled against the other.
TB_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --output-groups 0 \
             --x-assign unique --x-initial unique --timescale 1ns/1ps \
             +incdir+dv/tb +incdir+dv/tests --top-module cmb_tb_top \
             -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0\ -g0 OPT_GLOBAL=-O0 OBJCACHE=$(TB_CCACHE)"

# Line, branch and cover-point instrumentation with the test plan's cover properties, so
# that every passing run leaves the data that make coverage merges
TB_COVERAGE  ?= --coverage-line --coverage-user
TB_COVER_SRC := dv/tb/cmb_cover.sv

# Test by test, each on every build whose list has it
TB_RUNS   := $(foreach t,$(call TB_ORDER,$(TB_TESTS) $(TB_TESTS_DUAL_OWN)), \
               $(foreach b,$(TB_BUILDS),$(if $(filter $(t),$(TB_TESTS_$(b))),$(TB_BUILD)/run/$(b).$(t).res)))
TB_REST_RUNS := $(foreach t,$(call TB_ORDER,$(TB_TESTS_DUAL_REST)),$(TB_BUILD)/run/dual.$(t).res)
TB_ALL_RUNS  := $(sort $(TB_RUNS) $(TB_REST_RUNS))
TB_BINS   := $(TB_BUILD)/server/Vcmb_tb_top $(TB_BUILD)/edge/Vcmb_tb_top $(TB_BUILD)/dual/Vcmb_tb_top

.PHONY: test-top test-dual-rest tb-build

tb-build: $(TB_BINS)

# The file built marks a finished binary, so a waiting job (the top-level mutant lane of
# .ci/run) can start on one build while the others still compile
$(TB_BINS): $(TB_BUILD)/%/Vcmb_tb_top: $(TB_SRC) $(TB_COVER_SRC) $(TB_INC) $(TB_RTL)
	@mkdir -p $(TB_BUILD)/$*
	@rm -f $(TB_BUILD)/$*/built
	@echo "verilator: testbench, $* build"
	@$(VERILATOR) $(TB_FLAGS) $(TB_COVERAGE) $(call TB_GFLAGS,$*) -j $(TB_JOBS) \
	  -Mdir $(TB_BUILD)/$*/obj -o ../Vcmb_tb_top -f $(call TB_FLIST,$*) $(TB_CHK) $(TB_SRC) $(TB_COVER_SRC) \
	  > $(TB_BUILD)/$*/build.log 2>&1 || { grep -E "%Error" $(TB_BUILD)/$*/build.log | head -n 30; \
	  tail -n 5 $(TB_BUILD)/$*/build.log; exit 1; }
	@touch $(TB_BUILD)/$*/built

# One result file per build and test; a failing test does not stop the others, and a run
# needs only its own build, so TB_BUILDS=server builds and runs the server build alone
$(foreach b,server edge dual,$(eval $(filter $(TB_BUILD)/run/$(b).%,$(TB_ALL_RUNS)): $(TB_BUILD)/run/$(b).%.res: $(TB_BUILD)/$(b)/Vcmb_tb_top))
$(TB_ALL_RUNS):
	@mkdir -p $(TB_BUILD)/run
	@name=$(basename $(notdir $@)); build=$${name%%.*}; test=$${name#*.}; start=$$(date +%s); \
	  rm -f $(TB_BUILD)/run/$$name.dat; \
	  timeout $(TB_LIMIT) $(TB_BUILD)/$$build/Vcmb_tb_top +TEST=$$test +SEED=$(TB_SEED) \
	    +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(TB_BUILD)/run/$$name.dat > $(TB_BUILD)/run/$$name.log 2>&1; \
	  status=$$?; echo "RUN TIME $$(($$(date +%s) - start)) s" >> $(TB_BUILD)/run/$$name.log; \
	  if [ $$status -eq 0 ] && grep -q "^TEST PASSED $$test" $(TB_BUILD)/run/$$name.log; \
	  then echo pass > $@; else rm -f $(TB_BUILD)/run/$$name.dat; echo fail > $@; fi

# Results of a list of runs, then the summary line
define tb_summary
@pass=0; fail=0; known=0; \
  for r in $(1); do \
    name=$$(basename $$r .res); test=$${name#*.}; \
    grep -h "^PERF " $(TB_BUILD)/run/$$name.log | sed "s/^PERF /PERF $${name%%.*}_/"; \
    if [ "$$(cat $$r)" = pass ]; then pass=$$((pass + 1)); echo "PASS $$name"; continue; fi; \
    reason=$$(grep -E "^($$name|$$test)[[:space:]]" $(TB_KNOWN) 2>/dev/null | head -n 1 | cut -d' ' -f2-); \
    if [ -n "$$reason" ]; then known=$$((known + 1)); echo "KNOWN FAIL $$name: $$reason"; \
    else fail=$$((fail + 1)); echo "FAIL $$name (log $(TB_BUILD)/run/$$name.log)"; \
      grep -m 5 -E "ERROR|FAILED|WATCHDOG|%Error|Assertion" $(TB_BUILD)/run/$$name.log | sed 's/^/    /'; fi; \
  done; \
  echo "$(2): $$pass passed, $$fail failed ($$known known failures)"; \
  rm -f $(1); \
  [ $$fail -eq 0 ]
endef

test-top: $(TB_RUNS)
	$(call tb_summary,$(TB_RUNS),top)

# The two-channel tests that TB_DUAL_SPLIT=1 takes out of make test-top
test-dual-rest: $(TB_REST_RUNS)
	$(call tb_summary,$(TB_REST_RUNS),rest)

# Scheduler unit testbench (make test-sched)

SCHED_BUILD ?= build/sched
SCHED_VERILATOR ?= verilator

SCHED_RTL := rtl/cmb_pkg.sv \
             rtl/cmb_ram_rf.sv \
             rtl/cmb_txn_queue.sv \
             rtl/cmb_sched_elig.sv \
             rtl/cmb_sched_turn.sv \
             rtl/cmb_sched_issue.sv \
             rtl/cmb_sched.sv \
             rtl/cmb_timing_spans.sv \
             rtl/cmb_timing_ready.sv \
             rtl/cmb_timing_query.sv \
             rtl/cmb_bank_timing.sv \
             rtl/cmb_slot_packer.sv \
             rtl/chk/cmb_txn_queue_chk.sv \
             rtl/chk/cmb_sched_chk.sv
SCHED_DV := dv/sched/cmb_sched_timing_mon.sv \
            dv/sched/cmb_sched_tb.sv

# Tool warnings in testbench code are not lint findings of the design
SCHED_VFLAGS := --binary --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module cmb_sched_tb

# Runs as test:seed, per build
SCHED_RUNS_SERVER := random:1 random:2 random:3 withhold:1 refresh:1 merge2:1 ccdl:1 openpage:1 raw:1 bgroup:1 batch:1 hitcap:1 refsb:1 rfm:1
SCHED_RUNS_EDGE := random:4 withhold:2 refresh:2 merge2:2 ccdl:2 openpage:2 raw:2 bgroup:2 batch:2 hitcap:2 refsb:2 rfm:2

$(SCHED_BUILD)/server/Vcmb_sched_tb: $(SCHED_RTL) $(SCHED_DV)
	mkdir -p $(SCHED_BUILD)
	$(SCHED_VERILATOR) $(SCHED_VFLAGS) -GQueueDepth=32 -GScIndex=0 -Mdir $(SCHED_BUILD)/server \
	  $(SCHED_RTL) $(SCHED_DV) -o Vcmb_sched_tb > $(SCHED_BUILD)/server.build.log 2>&1 \
	  || (tail -30 $(SCHED_BUILD)/server.build.log; exit 1)

$(SCHED_BUILD)/edge/Vcmb_sched_tb: $(SCHED_RTL) $(SCHED_DV)
	mkdir -p $(SCHED_BUILD)
	$(SCHED_VERILATOR) $(SCHED_VFLAGS) -GQueueDepth=16 -GScIndex=1 -Mdir $(SCHED_BUILD)/edge \
	  $(SCHED_RTL) $(SCHED_DV) -o Vcmb_sched_tb > $(SCHED_BUILD)/edge.build.log 2>&1 \
	  || (tail -30 $(SCHED_BUILD)/edge.build.log; exit 1)

.PHONY: test-sched
test-sched: $(SCHED_BUILD)/server/Vcmb_sched_tb $(SCHED_BUILD)/edge/Vcmb_sched_tb
	@pass=0; fail=0; \
	for build in server edge; do \
	  if [ $$build = server ]; then runs="$(SCHED_RUNS_SERVER)"; else runs="$(SCHED_RUNS_EDGE)"; fi; \
	  for run in $$runs; do \
	    test=$${run%%:*}; seed=$${run##*:}; \
	    log=$(SCHED_BUILD)/$$build.$$test.$$seed.log; \
	    timeout 600 $(SCHED_BUILD)/$$build/Vcmb_sched_tb +test=$$test +seed=$$seed > $$log 2>&1; \
	    if grep -q '^RESULT: PASS' $$log && ! grep -q 'Assertion failed' $$log; then \
	      pass=$$((pass + 1)); echo "PASS $$build $$test $$seed"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL $$build $$test $$seed"; grep -m 10 -E 'sched_tb:|timing:|Assertion|Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "sched: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

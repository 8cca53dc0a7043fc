# Murphi protocol models, run with rumur

TOP ?= .
BUILD ?= $(TOP)/build
MODEL_DIR := $(TOP)/model
MODEL_BUILD := $(BUILD)/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_TIME_LIMIT := 300

# The pipeline model runs twice. The second run widens the queues to three
# entries and three lines and presents only partial writes, which is the
# smallest mix in which merge reads can starve for buffers.
MODEL_STARVATION_EDIT := \
  -e 's/^  READS: 2;/  READS: 3;/' \
  -e 's/^  WRITES: 2;/  WRITES: 3;/' \
  -e 's/^  ENTRIES: 4;/  ENTRIES: 6;/' \
  -e 's/^  LINES: 2;/  LINES: 3;/' \
  -e 's/^  PARTIAL_ONLY: false;/  PARTIAL_ONLY: true;/'

# The port model runs a second time as the two-channel build's port: four
# subchannels, single-port return banks with a two-line output buffer and its
# direct path, and a third ID so that three heads can return in one cycle.
MODEL_PORT4_EDIT := \
  -e 's/^  SUBS: 2;/  SUBS: 4;/' \
  -e 's/^  IDS: 2;/  IDS: 3;/' \
  -e 's/^  OUTPUT_BUFFER: false;/  OUTPUT_BUFFER: true;/' \
  -e 's/^  PLACES: 1;/  PLACES: 2;/'

# The third run is the two-channel port as built: four subchannels and three IDs
# with register-file return banks, which R reads in any cycle, so no line takes a
# direct path.
MODEL_PORT4_RF_EDIT := \
  -e 's/^  SUBS: 2;/  SUBS: 4;/' \
  -e 's/^  IDS: 2;/  IDS: 3;/'

MODEL_RUNS := cmb_port cmb_port4 cmb_port4_rf cmb_pipe cmb_pipe_starvation

.PHONY: model
model: $(addprefix model-,$(MODEL_RUNS))

.PHONY: $(addprefix model-,$(MODEL_RUNS))
$(addprefix model-,$(MODEL_RUNS)): model-%: $(MODEL_BUILD)/%
	@echo "model $*"
	@start=$$(date +%s); \
	timeout $(MODEL_TIME_LIMIT) $< > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E "^[[:space:]]+[0-9]+ states, " $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/  /'; \
	echo "  wall time $$((end - start)) s"; \
	if [ $$status -eq 124 ]; then echo "model $* did not finish in $(MODEL_TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -E "failed|violated|error" $(MODEL_BUILD)/$*.log | head -5; \
	  echo "model $* FAILED, see $(MODEL_BUILD)/$*.log"; exit 1; \
	fi

$(MODEL_BUILD)/cmb_pipe_starvation.m: $(MODEL_DIR)/cmb_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed $(MODEL_STARVATION_EDIT) $< > $@
	@test $$(grep -cE "^  (READS|WRITES): 3;|^  ENTRIES: 6;|^  LINES: 3;|^  PARTIAL_ONLY: true;" $@) -eq 5

$(MODEL_BUILD)/cmb_port4.m: $(MODEL_DIR)/cmb_port.m
	@mkdir -p $(MODEL_BUILD)
	sed $(MODEL_PORT4_EDIT) $< > $@
	@test $$(grep -cE "^  SUBS: 4;|^  IDS: 3;|^  OUTPUT_BUFFER: true;|^  PLACES: 2;" $@) -eq 4

$(MODEL_BUILD)/cmb_port4_rf.m: $(MODEL_DIR)/cmb_port.m
	@mkdir -p $(MODEL_BUILD)
	sed $(MODEL_PORT4_RF_EDIT) $< > $@
	@test $$(grep -cE "^  SUBS: 4;|^  IDS: 3;|^  OUTPUT_BUFFER: false;" $@) -eq 3

$(MODEL_BUILD)/cmb_port.m $(MODEL_BUILD)/cmb_pipe.m: $(MODEL_BUILD)/%.m: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) --pack-state off --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

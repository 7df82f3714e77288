VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build

TOP := yl2_top
FILES := rtl/yl2.f
WAIVERS := dv/lint/waivers.vlt
NO_OPTIONS := PREF_EN=0 PART_EN=0 AMO_EN=0 IOP_EN=0

# a listed script that is missing fails the target
TEST_SCRIPTS := dv/unit/lib/run.sh dv/unit/fabric/run.sh dv/tb/run.sh
TEST_SCRIPTS += $(filter-out $(TEST_SCRIPTS),$(wildcard dv/unit/*/run.sh))

.PHONY: all lint elab test soak model clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS) $(addprefix -G,$(NO_OPTIONS))
	$(SLANG) -q --top $(TOP) -f $(FILES)
	$(SLANG) -q --top $(TOP) -f $(FILES) $(addprefix -G ,$(NO_OPTIONS))

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# the scripts run side by side, each into its own log, and the logs are printed in order
test:
	@failed=0; \
	mkdir -p $(BUILD); \
	for script in $(TEST_SCRIPTS); do \
	  name=$$(basename $$(dirname $$script)); \
	  if [ $$script = dv/tb/run.sh ]; then name=env; fi; \
	  if [ -f $$script ]; then \
	    (bash $$script $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; echo $$? > $(BUILD)/$$name.status) & \
	  fi; \
	done; \
	wait; \
	for script in $(TEST_SCRIPTS); do \
	  name=$$(basename $$(dirname $$script)); \
	  if [ $$script = dv/tb/run.sh ]; then name=env; fi; \
	  if [ ! -f $$script ]; then echo "FAIL $$script is missing"; failed=1; continue; fi; \
	  echo "== $$script"; \
	  cat $(BUILD)/$$name.log; \
	  [ "$$(cat $(BUILD)/$$name.status)" = 0 ] || failed=1; \
	done; \
	exit $$failed

# long random runs, outside CI
soak:
	LIST=dv/tests/soak.txt bash dv/tb/run.sh $(BUILD)/env

model:
	bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

MUTANT_UNITS := lib mem tagpipe dir repl mshr snoop data xbar cport pref
MUTANT_JOBS ?= 2
# rows that name a top-level entry, one whole-block build each, outside CI
MUTANT_TOP_UNITS := top iop csr

.PHONY: mutants mutants-top

mutants:
	bash dv/mutants/run.sh -j $(MUTANT_JOBS) -u "$(MUTANT_UNITS)"

mutants-top:
	bash dv/mutants/run.sh -j 1 -t 7200 -u "$(MUTANT_TOP_UNITS)"

.PHONY: synth

# full design on ASAP7, outside CI
synth:
	bash syn/run.sh $(BUILD)/synth

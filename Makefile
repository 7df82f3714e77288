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

.PHONY: all lint elab test model clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS) $(addprefix -G,$(NO_OPTIONS))
	$(SLANG) -q --top $(TOP) -f $(FILES)
	$(SLANG) -q --top $(TOP) -f $(FILES) $(addprefix -G ,$(NO_OPTIONS))

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test:
	@failed=0; \
	for script in $(TEST_SCRIPTS); do \
	  name=$$(basename $$(dirname $$script)); \
	  if [ $$script = dv/tb/run.sh ]; then name=env; fi; \
	  if [ ! -f $$script ]; then echo "FAIL $$script is missing"; failed=1; continue; fi; \
	  echo "== $$script"; \
	  bash $$script $(BUILD)/$$name || failed=1; \
	done; \
	exit $$failed

model:
	bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

MUTANT_UNITS := lib mem tagpipe dir repl mshr snoop
MUTANT_JOBS ?= 2

.PHONY: mutants

mutants:
	bash dv/mutants/run.sh -j $(MUTANT_JOBS) -u "$(MUTANT_UNITS)"

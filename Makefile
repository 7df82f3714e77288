VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build
SHELL := bash

TOP := yl2_top
FILES := rtl/yl2.f
WAIVERS := dv/lint/waivers.vlt
NO_OPTIONS := PREF_EN=0 PART_EN=0 AMO_EN=0 IOP_EN=0

# a listed script that is missing fails the target
UNIT_SCRIPTS := dv/unit/lib/run.sh dv/unit/fabric/run.sh
UNIT_SCRIPTS += $(filter-out $(UNIT_SCRIPTS),$(wildcard dv/unit/*/run.sh))
TOP_SCRIPT := dv/tb/run.sh
TEST_JOBS ?= $(shell nproc)

# every Verilator C++ compile goes through ccache, kept in the build folder so an empty HOME works
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
# Verilator precompiles its headers, which ccache accepts only with these relaxed checks
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all lint elab test soak model clean

all: lint elab test

# the two builds are linted as separate targets, so make -j runs them side by side
.PHONY: lint-default lint-options-off

lint: lint-default lint-options-off

lint-default:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS)
	$(SLANG) -q --top $(TOP) -f $(FILES)

lint-options-off:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES) $(WAIVERS) $(addprefix -G,$(NO_OPTIONS))
	$(SLANG) -q --top $(TOP) -f $(FILES) $(addprefix -G ,$(NO_OPTIONS))

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Scripts run side by side, at most TEST_JOBS at once, each into its own log, and the logs are
# printed in order. A script that passed on a clean tree records the commit, so make mutants can
# take it as its baseline.
define run_scripts
	@failed=0; \
	mkdir -p $(BUILD); \
	tree=$$(git status --porcelain -- rtl dv 2> /dev/null | grep -q . && echo modified || \
	  git rev-parse --verify -q HEAD 2> /dev/null || echo unknown); \
	for script in $(1); do \
	  name=$$(basename $$(dirname $$script)); \
	  if [ $$script = $(TOP_SCRIPT) ]; then name=env; fi; \
	  rm -f $(BUILD)/$$name.status $(BUILD)/$$name.revision; \
	  if [ -f $$script ]; then \
	    while [ $$(jobs -rp | wc -l) -ge $(TEST_JOBS) ]; do sleep 1; done; \
	    (bash $$script $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; echo $$? > $(BUILD)/$$name.status; \
	      echo $$tree > $(BUILD)/$$name.revision) & \
	  fi; \
	done; \
	wait; \
	for script in $(1); do \
	  name=$$(basename $$(dirname $$script)); \
	  if [ $$script = $(TOP_SCRIPT) ]; then name=env; fi; \
	  if [ ! -f $$script ]; then echo "FAIL $$script is missing"; failed=1; continue; fi; \
	  echo "== $$script"; \
	  cat $(BUILD)/$$name.log; \
	  [ "$$(cat $(BUILD)/$$name.status)" = 0 ] || failed=1; \
	done; \
	exit $$failed
endef

.PHONY: test-unit test-top

test:
	$(call run_scripts,$(TOP_SCRIPT) $(UNIT_SCRIPTS))

test-unit:
	$(call run_scripts,$(UNIT_SCRIPTS))

test-top:
	$(call run_scripts,$(TOP_SCRIPT))

# long random runs, outside CI
soak:
	LIST=dv/tests/soak.txt bash dv/tb/run.sh $(BUILD)/env

model:
	bash model/run.sh $(BUILD)/model

.PHONY: formal

# SymbiYosys proofs, two at a time
formal:
	bash dv/formal/run.sh $(BUILD)/formal

clean:
	rm -rf $(BUILD)

# A unit row is built as make coverage builds its script, so most of its objects come from
# ccache. A row that names a top-level entry builds the configuration of that entry at -O0, with
# MUTANT_BUILD_JOBS compile jobs, and runs that entry alone. Unit results of make test or make
# coverage and top-level results of make coverage on the same commit are the baselines.
MUTANT_UNITS := lib mem tagpipe dir repl mshr snoop data xbar cport pref iop top csr
MUTANT_JOBS ?= 2
export MUTANT_BUILD_JOBS ?= 2

.PHONY: mutants

mutants:
	MUTANT_BASELINE=$(abspath $(BUILD)) MUTANT_TOP_BASELINE=$(abspath $(COVERAGE_BUILD)) \
	  MUTANT_PLAIN="$(COVERAGE_PLAIN)" MUTANT_OUT=$(abspath $(BUILD))/mutants \
	  bash dv/mutants/run.sh -j $(MUTANT_JOBS) -u "$(MUTANT_UNITS)"

# The top-level list and the unit testbenches run with coverage on, side by side, and fail the
# target as in make test. The unit scripts take turns beside the top-level list, fewer than
# COVERAGE_JOBS at once, because each builds several benches in parallel. The report fails the
# target too when a run left no coverage data. Unit results and top-level results of a clean tree
# are baselines for make mutants, whose unit rows are built with the same flags as here.
COVERAGE_BUILD := $(BUILD)/cov
COVERAGE_JOBS ?= $(TEST_JOBS)
COVERAGE_UNITS ?= $(UNIT_SCRIPTS)
# Unit testbenches listed here run without coverage and add no data to the report.
COVERAGE_PLAIN := dv/unit/model/run.sh
COVERAGE_UNIT_DIRS := $(foreach script,$(COVERAGE_UNITS),$(COVERAGE_BUILD)/unit_$(notdir $(patsubst %/,%,$(dir $(script)))))
COVERAGE_DATA_DIRS := $(foreach script,$(filter-out $(COVERAGE_PLAIN),$(COVERAGE_UNITS)),$(COVERAGE_BUILD)/unit_$(notdir $(patsubst %/,%,$(dir $(script)))))

.PHONY: coverage

coverage:
	@mkdir -p $(COVERAGE_BUILD); \
	tree=$$(git status --porcelain -- rtl dv 2> /dev/null | grep -q . && echo modified || \
	  git rev-parse --verify -q HEAD 2> /dev/null || echo unknown); \
	rm -f $(COVERAGE_BUILD)/top.revision; \
	( COVERAGE=1 BUILD_JOBS=$(COVERAGE_JOBS) JOBS=$(COVERAGE_JOBS) bash $(TOP_SCRIPT) $(COVERAGE_BUILD) \
	    > $(COVERAGE_BUILD)/top.log 2>&1; echo $$? > $(COVERAGE_BUILD)/top.status; \
	  echo $$tree > $(COVERAGE_BUILD)/top.revision ) & \
	for script in $(COVERAGE_UNITS); do \
	  dir=$(COVERAGE_BUILD)/unit_$$(basename $$(dirname $$script)); \
	  name=$$(basename $$(dirname $$script)); \
	  cov=1; case " $(COVERAGE_PLAIN) " in *" $$script "*) cov=0 ;; esac; \
	  while [ $$(jobs -rp | wc -l) -ge $(COVERAGE_JOBS) ]; do sleep 1; done; \
	  ( COVERAGE=$$cov bash $$script $$dir > $$dir.log 2>&1; echo $$? > $$dir.status; \
	    cp $$dir.status $(BUILD)/$$name.status; echo $$tree > $(BUILD)/$$name.revision ) & \
	done; \
	wait; \
	failed=0; \
	for name in top $(notdir $(COVERAGE_UNIT_DIRS)); do \
	  echo "== $$name"; cat $(COVERAGE_BUILD)/$$name.log; \
	  [ "$$(cat $(COVERAGE_BUILD)/$$name.status)" = 0 ] || failed=1; \
	done; \
	python3 dv/cov/report.py --expect $(COVERAGE_BUILD)/cov/runs.txt --merged $(COVERAGE_BUILD)/coverage.dat \
	  $(COVERAGE_BUILD)/cov $(addsuffix /cov,$(COVERAGE_DATA_DIRS)) > $(COVERAGE_BUILD)/report.txt || failed=1; \
	cat $(COVERAGE_BUILD)/report.txt; \
	exit $$failed

.PHONY: synth

# Full design on ASAP7, or one bank alone with BANK_SETS=128. Outside CI.
BANK_SETS ?=
synth:
	SYNTH_BANK_SETS=$(BANK_SETS) bash syn/run.sh $(BUILD)/synth$(if $(BANK_SETS),_bank)

.PHONY: pnr pnr-report

# One bank unit at 128 sets on ASAP7 (UNIT=yl2_snoop), or every unit one after
# another, smallest first, followed by the report. Outside CI.
PNR_UNITS := yl2_repl yl2_ram_sp yl2_tagpipe_svc yl2_mshr_cam yl2_tagpipe_pay yl2_tagpipe_dec \
             yl2_tagpipe_age yl2_mshr_ctl yl2_snoop yl2_data_ctl yl2_data_lbuf yl2_mshr_gnt \
             yl2_mshr_line yl2_tagpipe_stage yl2_data_sub yl2_tagpipe_slot yl2_dir yl2_mem
PNR_RUNS ?= $(BUILD)
UNIT ?=

pnr:
	@failed=0; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  bash syn/pnr/run.sh $$unit finish $(PNR_RUNS)/pnr_$$unit || failed=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || failed=1; \
	exit $$failed

pnr-report:
	python3 syn/pnr/report.py $(addprefix $(PNR_RUNS)/pnr_,$(or $(UNIT),$(PNR_UNITS)))

.PHONY: netlist-test netlist-reset

# Netlists of the layout flow's synthesis step in the top-level testbench at
# 128 sets (NETLIST_UNITS, default yl2_snoop) and yl2_snoop in the miss unit
# testbench at 32 sets, both in Verilator, and yl2_snoop out of reset from X in
# Icarus Verilog. Outside CI.
NETLIST_UNITS ?= yl2_snoop

netlist-test:
	@failed=0; \
	NETLIST_UNITS="$(NETLIST_UNITS)" bash syn/pnr/netlist.sh top $(BUILD)/netlist_s128 || failed=1; \
	bash syn/pnr/netlist.sh test $(BUILD)/netlist_s32 || failed=1; \
	exit $$failed

netlist-reset:
	bash syn/pnr/netlist.sh reset $(BUILD)/netlist_s128

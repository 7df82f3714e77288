# OpenROAD flow configuration of one bank unit, chosen by UNIT. syn/pnr/run.sh
# sets YL2_SRC (a copy of the tree) and YL2_FILES (the expanded file list).
UNIT ?= yl2_snoop

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(YL2_FILES)
export VERILOG_INCLUDE_DIRS = $(YL2_SRC)/rtl/include
export VERILOG_DEFINES = -D YL2_SYNTH
export SDC_FILE = $(YL2_SRC)/syn/pnr/constraint.sdc

# One bank at 128 KiB, set only where the unit has the parameter. The
# netlist test takes the set count of its unit testbench instead.
PNR_SETS ?= 128
SETS_UNITS = yl2_tagpipe yl2_tagpipe_dec yl2_tagpipe_inq yl2_tagpipe_svc yl2_mshr yl2_snoop \
             yl2_data yl2_dir
SETS_UNITS += yl2_mshr_cam
SETS_UNITS += yl2_data_ctl yl2_tagpipe_slot yl2_tagpipe_stage
SET_BITS := $(shell awk 'BEGIN { n = $(PNR_SETS); b = 0; while (n > 1) { n /= 2; b++ }; print b }')

# a data sub-bank takes the set bits above the two sub-bank bits
TOP_PARAMS_yl2_data_sub = SET_HI_W $(shell expr $(SET_BITS) - 2)

# the bank number of yl2_tagpipe_svc, which the netlist checks set per bank
PNR_BANK ?= 0
TOP_PARAMS_yl2_tagpipe_svc = BANK $(PNR_BANK)

# the data array of one sub-bank, a row per way and beat of its sets
TOP_PARAMS_yl2_ram_sp = WIDTH 312 DEPTH $(shell expr $(PNR_SETS) / 4 \* 32)
export VERILOG_TOP_PARAMS = $(if $(filter $(UNIT),$(SETS_UNITS)),SETS $(PNR_SETS)) \
                            $(TOP_PARAMS_$(UNIT))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc $(SYNTH_ARGS_$(UNIT))

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# slow corner for synthesis and setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
# yl2_tagpipe_dec is combinational with 2,478 ports, which do not fit around
# the core that 40% utilization gives it, so its core is made larger.
CORE_UTILIZATION_yl2_tagpipe_dec = 20
# yl2_tagpipe_stage has 4,633 ports, which need a perimeter of 445 um
CORE_UTILIZATION_yl2_tagpipe_stage = 25
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Hold repair after global routing aims 40 ps above zero, because the
# parasitics of detailed routing took up to 24 ps from paths repaired to zero
# (register to output paths of yl2_mshr_ctl at the fast corner).
export HOLD_SLACK_MARGIN = 40
export HOLD_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(YL2_SRC)/syn/pnr/hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(YL2_SRC)/syn/pnr/hold.tcl

# per-corner slack and the routed net count, written at the end of the flow
export POST_FINAL_REPORT_TCL = $(YL2_SRC)/syn/pnr/signoff.tcl

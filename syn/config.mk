# syn/run.sh sets YL2_SRC (a copy of the tree), YL2_FILES (the expanded file
# list), YL2_TOP, YL2_SETS and YL2_BLACKBOXES before calling the flow.
export PLATFORM = asap7
export DESIGN_NAME = $(YL2_TOP)
export DESIGN_NICKNAME = $(YL2_TOP)

export VERILOG_FILES = $(YL2_FILES)
export VERILOG_INCLUDE_DIRS = $(YL2_SRC)/rtl/include
export VERILOG_DEFINES = -D YL2_SYNTH
export VERILOG_TOP_PARAMS = SETS $(YL2_SETS)
export SDC_FILE = $(YL2_SRC)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_BLACKBOXES = $(YL2_BLACKBOXES)
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
export SYNTH_CANONICALIZE_TCL = $(YL2_SRC)/syn/canonicalize.tcl

# Modules above about 1,000 gates are kept and mapped one at a time, so abc
# never sees a whole bank as one netlist.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# slow corner for synthesis and timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

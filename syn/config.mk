# read by the OpenROAD flow Makefile, syn/pnr.sh sets the IL_* variables
export PLATFORM = asap7
export DESIGN_NAME = $(IL_TOP)
export DESIGN_NICKNAME = $(IL_BLOCK)
export VERILOG_FILES = $(IL_SOURCES)
export VERILOG_TOP_PARAMS = $(IL_TOP_PARAMS)
export SDC_FILE = $(IL_SYN_DIR)/constraints.sdc

# netlist of make synth, or synthesis by the flow for a unit at another size
ifneq ($(strip $(IL_NETLIST)),)
export SYNTH_NETLIST_FILES = $(IL_NETLIST)
endif
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = $(IL_SLANG_ARGS)
export SYNTH_CANONICALIZE_TCL = $(IL_SYN_DIR)/pnr_ram.tcl

# no full-adder cell mapping
export ADDER_MAP_FILE =

# corners, WC drives the optimisation and both are checked by syn/pnr_check.tcl
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fakeram and register file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# square die from syn/pnr_size.tcl, given to the flow after its synthesis
export IL_UTILIZATION = 40
export CORE_MARGIN = 2
ifneq ($(strip $(IL_DIE)),)
export DIE_AREA = 0 0 $(IL_DIE) $(IL_DIE)
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(IL_CORE) $(IL_CORE)
endif
export PLACE_DENSITY ?= 0.60

# routing capacity and overflow, any violation left still fails syn/pnr.sh
export PRE_GLOBAL_ROUTE_TCL = $(IL_SYN_DIR)/pnr_route.tcl

# hold repair without the flow's buffer limit, see syn/pnr_hold.tcl
export PRE_CTS_TCL = $(IL_SYN_DIR)/pnr_hold.tcl
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
                           -verbose -allow_congestion

export NUM_CORES ?= $(shell nproc)

# The flow's timing and power reports after each step took 12 of the 14
# minutes of the resizer step of il_out_fmt. They are left out, and the checks
# that decide a run are those of syn/pnr_check.tcl on the routed design.
export SKIP_REPORT_METRICS = 1

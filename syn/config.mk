# read by the OpenROAD flow Makefile, syn/pnr.sh sets the IL_* variables
export PLATFORM = asap7
export DESIGN_NAME = $(IL_TOP)
export DESIGN_NICKNAME = $(IL_BLOCK)
export SDC_FILE = $(IL_SYN_DIR)/constraints.sdc

# The flow takes the netlist of make synth as it is and runs no synthesis.
export SYNTH_NETLIST_FILES = $(IL_NETLIST)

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

# Rows start 3 um from a macro, 1 um beyond its halo. With the platform's 2 um
# a strip of rows was left beside a macro of il_ro_buf that no M5 strap
# reached, and the power grid stopped (PDN-0179).
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# The resizer puts buffers on wires above macros, up to 86 um from the nearest
# row beside the 2048-word macro. Detailed placement may move a cell 100 um
# instead of its default 27 um, so that it can legalize them (DPL-0036).
export IL_MAX_DISPLACEMENT = 100
export DETAIL_PLACEMENT_ARGS = -max_displacement $(IL_MAX_DISPLACEMENT)

# square die from syn/pnr_size.tcl, given to the flow after its synthesis
export IL_UTILIZATION = 40
export IL_MACRO_UTILIZATION = 70
export CORE_MARGIN = 2
ifneq ($(strip $(IL_DIE)),)
export DIE_AREA = 0 0 $(IL_DIE) $(IL_DIE)
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(IL_CORE) $(IL_CORE)
endif
# il_out_fmt, placed at 0.60, had one 5 um tile in ten above 70% cell area
# once the hold and repair buffers were in, and its detailed routing stalled
# with 2,981 violations. At 0.45 the fullest tile held 54%. il_eg_find at 0.60
# left global routing congested with half of every layer kept (GRT-0232), on
# a die its ports make four times its cell area. il_mon at 0.60 left 3,346
# overflows in global routing, most on M6 and M4 between its 1,152 pattern
# outputs at the left edge and the cells drawn together in the middle.
ifeq ($(IL_BLOCK),il_out_fmt)
export PLACE_DENSITY ?= 0.45
else ifeq ($(IL_BLOCK),il_eg_find)
export PLACE_DENSITY ?= 0.35
else ifeq ($(IL_BLOCK),il_mon)
export PLACE_DENSITY ?= 0.35
else
export PLACE_DENSITY ?= 0.60
endif

# routing capacity and overflow, any violation left still fails syn/pnr.sh
export PRE_GLOBAL_ROUTE_TCL = $(IL_SYN_DIR)/pnr_route.tcl

# Global routing of a unit keeps half of every layer free, the flow's default,
# so that it moves wires from M2 and M3, where the cell pins are reached, up to
# M4-M7. With 10% il_ctl had M2 36% used and M6 and M7 almost unused, and its
# detailed routing started from 5,753 violations, 57% of them on M2. The reduced
# build overflowed next to the link input pins at the platform's 25% and keeps
# 10%.
# il_ctl, with a hold buffer or more on each of its 2,655 flip-flop outputs,
# overflowed at 50% and keeps 30%, below the 34% that global routing gave as
# its limit (GRT-0704). il_eg_find and il_mon keep 30% as well, beside their
# lower placement density.
ifeq ($(IL_BLOCK),reduced)
export ROUTING_LAYER_ADJUSTMENT = 0.10
else ifeq ($(IL_BLOCK),il_ctl)
export ROUTING_LAYER_ADJUSTMENT = 0.30
else ifeq ($(IL_BLOCK),il_eg_find)
export ROUTING_LAYER_ADJUSTMENT = 0.30
else ifeq ($(IL_BLOCK),il_mon)
export ROUTING_LAYER_ADJUSTMENT = 0.30
else
export ROUTING_LAYER_ADJUSTMENT = 0.50
endif

# clock gates of few flip-flops without a tree of their own (syn/pnr_cts.tcl),
# hold repair without the flow's buffer limit and detailed placement with the
# same displacement after each repair (syn/pnr_hold.tcl)
export PRE_CTS_TCL = $(IL_SYN_DIR)/pnr_cts.tcl

# Hold is repaired with 50 ps to spare. Repaired to 0 ps after global routing,
# il_esum lost 20.5 ps at its outputs at the BC corner once detailed routing
# had replaced the estimated wires.
export HOLD_SLACK_MARGIN = 50
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
                           -verbose -allow_congestion

export NUM_CORES ?= $(shell nproc)

# The flow's timing and power reports after each step took 12 of the 14
# minutes of the resizer step of il_out_fmt. They are left out, and the checks
# that decide a run are those of syn/pnr_check.tcl on the routed design.
export SKIP_REPORT_METRICS = 1

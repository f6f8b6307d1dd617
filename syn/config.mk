# one config for both builds; WB_BUILD picks the file list (full or reduced), and WB_TOP
# a unit to synthesize alone
WB_BUILD ?= reduced
WB_TOP ?= wb_top
WB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = $(WB_TOP)
export DESIGN_NICKNAME = $(WB_TOP)_$(WB_BUILD)
export PLATFORM = asap7

# sources from rtl/wb_common.f, with the clock gate and the regfile model
# replaced by their mapped bodies in syn/
WB_LIST := $(shell cat $(WB_ROOT)/rtl/wb_$(WB_BUILD).f $(WB_ROOT)/rtl/wb_common.f)
WB_MAPPED := rtl/wb_clk_gate.sv rtl/wb_regfile_macro.sv
export VERILOG_FILES = $(addprefix $(WB_ROOT)/,$(filter-out $(WB_MAPPED),$(filter %.sv,$(WB_LIST)))) \
                       $(WB_ROOT)/syn/wb_clk_gate.sv \
                       $(WB_ROOT)/syn/wb_regfile_macro.sv
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(WB_LIST)))
export SDC_FILE = $(WB_ROOT)/syn/constraints.sdc

# A unit synthesized alone takes the parameters that wb_top gives its instance.
# wb_ras is the only unit whose instance values differ from its defaults
# (NUM_ERR = NUM_UNIT_ERR + 3, OUTCOME_ERR with bits E_COMMIT and E_RECOVER).
ifeq ($(WB_TOP),wb_ras)
export VERILOG_TOP_PARAMS = NUM_ERR 9 OUTCOME_ERR 384
endif
export WB_RTL = $(WB_ROOT)/rtl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# map with the area script, because the speed script did not finish the
# reduced build's ready table in 13 minutes
export ABC_AREA = 1
export ADDER_MAP_FILE :=

# regfile macros for arrays over the memory limit and for the reorder-buffer arrays,
# which map to macros in both builds
WB_MACROS = fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(WB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(WB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# pins on two layers of each direction for the unit whose port bits outnumber
# the positions of one layer along the edge of its die
ifeq ($(WB_TOP),wb_dispatch)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Global routing of the reorder buffer ends with an overflow on M5 at the default
# utilization, so its die is made larger.
ifeq ($(WB_TOP),wb_rob)
export CORE_UTILIZATION = 40
endif

# Repair keeps a margin over the checks of syn/pnr_check.tcl, because routing
# and extraction change the estimated wires by a few picoseconds. Hold repair
# may buffer every input bit (syn/repair.tcl).
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(WB_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(WB_ROOT)/syn/repair.tcl

# The design is flattened before mapping, so that constant ports and unused outputs are
# removed across unit boundaries (about a quarter of the reduced build's cells). Flop and
# net names keep the instance path. WB_HIER=1 keeps the units as modules for a count per unit.
WB_HIER ?= 0
export SYNTH_HIERARCHICAL = $(WB_HIER)

# with WB_HIER=1 every unit instance of wb_top stays a module, also a small one
# that the platform's size threshold would flatten, so that the port budgets of
# syn/budgets.tcl can be read at the unit boundaries
WB_UNITS = dispatch rat freelist rob iq_int iq_mem replay commit recover_err replay_retry recover ras
ifeq ($(WB_HIER),1)
export SYNTH_KEEP_MODULES = $(foreach u,$(WB_UNITS),wb_$(u)$$wb_top.u_$(u)) \
                            $(if $(filter reduced,$(WB_BUILD)),,wb_iq_fp$$wb_top.g_fp.u_iq_fp)
endif

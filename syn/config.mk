# ============================================================================
# config.mk : OpenROAD flow settings for the ASAP7 reference flow
# ============================================================================

CAS_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CAS_BUILD ?= m
CAS_FILES := $(shell grep -v '^[+-]' $(CAS_ROOT)/rtl/cas_$(CAS_BUILD).f)
CAS_INCS  := $(patsubst +incdir+%,%,$(shell grep '^+incdir+' $(CAS_ROOT)/rtl/cas_$(CAS_BUILD).f))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME         ?= cas_top_$(CAS_BUILD)
export DESIGN_NICKNAME     ?= cascais_$(CAS_BUILD)
export VERILOG_FILES        = $(addprefix $(CAS_ROOT)/,$(CAS_FILES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CAS_ROOT)/,$(CAS_INCS))
export VERILOG_DEFINES      = -D CAS_ASAP7_MACROS
export SDC_FILE             = $(CAS_ROOT)/syn/cas_top.sdc

export SYNTH_HDL_FRONTEND   = slang

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Build N reuses the 2048x39 macros with the top row bit tied, because the
# platform has no 1024-deep macro.
CAS_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach m,$(CAS_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(CAS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Every macro is placed beside the logic that reads it (see macros.tcl)
export MACRO_PLACEMENT_TCL = $(CAS_ROOT)/syn/macros.tcl

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
export TNS_END_PERCENT  = 100

# Port delays are set again once the clock tree is built, and timing is
# repaired against them in the same step (time_ports.tcl).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(CAS_ROOT)/syn/time_ports.tcl

# Setup is repaired to 150 ps above zero after the clock tree and after global
# routing, because global routing lengthened the fetch paths of build M from
# +129 ps after the clock tree to -422 ps, more than repair could recover.
export SETUP_SLACK_MARGIN = 150

# Hold is repaired to 80 ps above zero at CTS and after global routing,
# because detailed routing took up to 33 ps of hold slack at the DTCM macro
# inputs (BC corner) in a full build N layout, with 30 ps build M missed hold
# by 1.5 ps at the write data that a bank's write-back register drives, and
# with 50 ps it missed hold by 7.0 ps at the BC corner on a register of the
# vector register file that feeds itself back.
export HOLD_SLACK_MARGIN = 80

# Slew and load are repaired to 10 percent inside their limits, because
# detailed routing lengthened nets beyond the global routes, and repeated
# after the setup and hold repair of global routing (route_repair.tcl).
export SLEW_MARGIN         = 10
export CAP_MARGIN          = 10
export ROUTE_REPAIR_PASSES = 6
export POST_GLOBAL_ROUTE_TCL = $(CAS_ROOT)/syn/route_repair.tcl

# ----------------------------------------------------------------------------
# Sign-off figures
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(CAS_ROOT)/syn/signoff.tcl

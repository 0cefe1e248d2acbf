export PLATFORM    = asap7
export DESIGN_NAME ?= lhn_top

# repository root, from the location of this file
LHN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export VERILOG_FILES = $(addprefix $(LHN_ROOT)/,$(shell sed -e 's/\#.*//' $(LHN_ROOT)/rtl/lhn.f))
export VERILOG_INCLUDE_DIRS = $(LHN_ROOT)/rtl
export SDC_FILE = $(LHN_ROOT)/syn/constraints.sdc

# the RAM wrappers map onto the PDK macros only with LHN_ASAP7 defined
export VERILOG_DEFINES = -DLHN_ASAP7
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# macros
LHN_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(LHN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# no platform adder map, so full adders are left to abc
export ADDER_MAP_FILE =

# floorplan settings, used only by layout
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.55

# layout hooks: hold buffers past the default limit, and the slack at each corner with the open
# nets for syn/pnr_report.py
export PRE_CTS_TCL = $(LHN_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LHN_ROOT)/syn/pnr_repair.tcl
export POST_FINAL_REPORT_TCL = $(LHN_ROOT)/syn/pnr_corners.tcl

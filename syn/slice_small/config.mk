# Small build slice in ASAP7

export SHN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
# Place the whole slice, or one unit of it when the slice is too large to
# route in one piece
export SHN_UNIT ?= shn_slice
export DESIGN_NAME = $(SHN_UNIT)
export DESIGN_NICKNAME = $(SHN_UNIT)_small

# Sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(SHN_ROOT)/,$(shell grep -v '^+' $(SHN_ROOT)/rtl/shn_small.f)) \
  $(SHN_ROOT)/rtl/lib/shn_macro_ram_1p.sv \
  $(SHN_ROOT)/rtl/lib/shn_macro_ram_1r1w.sv \
  $(SHN_ROOT)/syn/asap7_macros.v
export VERILOG_INCLUDE_DIRS = $(SHN_ROOT)/rtl/include
export VERILOG_DEFINES = -DSHN_ASAP7
export SDC_FILE = $(SHN_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_ARGS = -flatten
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export SHN_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SHN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 4 4

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.65

# Clock tree
# Bring the clock in at the middle of an edge, and count the port delays
# from a reference flop once the tree is built.
export IO_CONSTRAINTS = $(SHN_ROOT)/syn/clock_pin.tcl
export PRE_CTS_TCL = $(SHN_ROOT)/syn/port_reference.tcl
export POST_CTS_TCL = $(SHN_ROOT)/syn/port_reference.tcl

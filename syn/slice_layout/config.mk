# Layout build slice in ASAP7

export SHN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM = asap7
# Place the whole slice, or one unit of it when the slice is too large to
# route in one piece
export SHN_UNIT ?= shn_slice
export DESIGN_NAME = $(SHN_UNIT)
export DESIGN_NICKNAME = $(SHN_UNIT)_layout

# Sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(SHN_ROOT)/,$(shell grep -v '^+' $(SHN_ROOT)/rtl/shn_layout.f)) \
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
# Keep the halo of the small slice. With 2 um its power grid step stopped
# on PDN-0179, a channel between two of the same macros too narrow to
# repair, and the filter pipeline alone holds 72 of them.
export MACRO_PLACE_HALO = 4 4

# Unit parameters
# Give the maintenance unit the slice's ten error sources, because its
# default of six predates the second inbound RSP lane.
ifeq ($(SHN_UNIT),shn_maint)
export VERILOG_TOP_PARAMS = NumErrSrc 10
endif

# Unit floorplan
# Give a small unit with many ports a lower utilization, so that the die
# edge has room for its pins. At 20 the 1,992 pins of the egress unit
# overran the 1,980 pin places of its die.
ifeq ($(SHN_UNIT),shn_egress)
export CORE_UTILIZATION ?= 15
endif
# Leave the maintenance unit room for its hold buffers. A run with the port
# delays counted from clk_i added 4,059 of them to 7,130 cells, and detailed
# routing still had 3,066 violations after its first pass.
ifeq ($(SHN_UNIT),shn_maint)
export CORE_UTILIZATION ?= 20
endif
# Pack the filter pipeline tighter, because its macros hold 87% of its
# area and at 30 its core would be 477 um wide. At 40 the macros and their
# halos cover 55% of the core, as in the whole small slice at 45.
ifeq ($(SHN_UNIT),shn_sf_pipe)
export CORE_UTILIZATION ?= 40
endif
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold repair
# Raise the hold buffer limit of a unit placed alone. Its port delays count
# from its median flop once the tree exists, so an input that reaches a
# later-clocked flop through little logic still fails hold by that flop's
# skew, and a unit has hundreds of such inputs against few cells.
# The clock tree hooks count the port delays from that reference flop, as
# for the whole slice.
export PRE_CTS_TCL = $(SHN_ROOT)/syn/slice_layout/pre_cts.tcl
export POST_CTS_TCL = $(SHN_ROOT)/syn/port_reference.tcl
export IO_CONSTRAINTS = $(SHN_ROOT)/syn/clock_pin.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SHN_ROOT)/syn/slice_layout/hold_repair.tcl
ifneq ($(SHN_UNIT),shn_slice)
export SHN_HOLD_BUFFER_PERCENT ?= 100
endif
export SHN_HOLD_BUFFER_PERCENT ?= 20

# ASAP7 synthesis of the full 1 MiB build with the stock OpenROAD flow.
export SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7
export DESIGN_NAME = iny_dcoh
export DESIGN_NICKNAME ?= iny_dcoh

# RTL
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*\(#\|$$\)' $(REPO_DIR)/rtl/iny_dcoh.f)) \
                       $(SYN_DIR)/asap7_macros.sv
export VERILOG_DEFINES = -D INY_ASAP7
export SDC_FILE = $(SYN_DIR)/iny_dcoh.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/canonicalize.tcl

# ABC runs the flow's area script. The speed script did not finish within an hour on this flat
# design of about 800,000 cells, and the area script does. The area script leaves high-fanout nets
# unbuffered until placement, so the RAM wrappers that drive many macros from one net register
# the request per macro row instead.
export ABC_AREA = 1

# RAM MACROS
INY_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x64 fakeram_256x128 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(INY_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(INY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The adder map is left empty so that the flow's ABC maps every adder.
export ADDER_MAP_FILE =

# FLOORPLAN
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

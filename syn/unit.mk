# ASAP7 layout of one unit of the 256 KiB build with the stock OpenROAD flow. INY_UNIT names the module.
export SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export REPO_DIR ?= $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7
export DESIGN_NAME = $(INY_UNIT)
export DESIGN_NICKNAME = $(INY_UNIT)

# RTL
# A unit's interface ports become flat ports of the layout top.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*\(#\|$$\|+\|-\)' $(REPO_DIR)/rtl/iny_dcoh.f)) \
                       $(SYN_DIR)/asap7_macros.sv
export VERILOG_DEFINES = -D INY_ASAP7 -D INY_CACHE_256K
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SDC_FILE = $(SYN_DIR)/unit.sdc
export INY_UNIT_LINKS = $(SYN_DIR)/unit_links.txt
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/canonicalize.tcl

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

# REPAIR MARGINS
# Hold is repaired with a margin, because the detailed-route parasitics at BC took up to 12 ps from paths that the
# repair after global routing had left just met. A larger margin runs into the resizer's buffer limit.
export HOLD_SLACK_MARGIN = 15

# FLOORPLAN
# scripts/pnr.sh widens the core margin of a unit whose pins need more die edge than its cells give.
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 30
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.50

# A unit with RAM macros may have a floorplan of its own, with its reasons, in syn/<unit>.floorplan.mk.
-include $(SYN_DIR)/$(INY_UNIT).floorplan.mk

# one config for the whole block and for any unit synthesized alone
WK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= wk_rc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(WK_ROOT)/,$(shell grep '^rtl/' $(WK_ROOT)/rtl/wk_rc.f))
export SDC_FILE = $(WK_ROOT)/syn/constraint.sdc

# A unit alone keeps its interface ports, which slang then splits into plain ports.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_CANONICALIZE_TCL = $(WK_ROOT)/syn/canonicalize.tcl
export SYNTH_ARGS = -noabc

# Units above the platform's keep size are mapped one module at a time, and the
# replicated ports, stores and pools are mapped once each.
export SYNTH_HIERARCHICAL = 1

# memory macros behind wk_ram_1rw
WK_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(WK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(WK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for synthesis, both corners for layout
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's adder cells are left out, so yosys maps adders itself.
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Several units have more ports than a die of their cell area has pin slots
# two tracks apart, so pins may sit on every track of the pin layers.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# the clock pin keeps the other pins off the tracks beside it (see the script)
export PRE_IO_PLACEMENT_TCL = $(WK_ROOT)/syn/place_clock_pin.tcl

# more room for hold buffers in the timing repair after clock tree synthesis
# and global routing (see the script)
export PRE_CTS_TCL = $(WK_ROOT)/syn/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(WK_ROOT)/syn/repair_buffers.tcl

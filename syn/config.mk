LUG_SYN := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
LUG_MACROS := $(basename $(notdir $(wildcard $(LUG_SYN)../rtl/macros/*.sv)))

export PLATFORM = asap7
export DESIGN_NAME ?= lug_cc
export SDC_FILE = $(LUG_SYN)lug.sdc

# libraries, macros last
export ADDITIONAL_LIBS = $(foreach macro,$(LUG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(LUG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export GDS_ALLOW_EMPTY = fake.*

# corners
# The macros have typical Liberty only, so both corners time them there. The
# flow loads WC alone, and modes.tcl adds BC in a mode of its own, so the
# flow's own corner list stays empty.
export CORNER = WC
export CORNERS =
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(LUG_SYN)modes.tcl

# floorplan and placement
export CORE_UTILIZATION ?= 50
# lug_ctrl has 7,165 port bits on some 21,000 cells. At 50% the edge of its
# die holds 6,476 pins on every second track, so its core is sized for 35%.
ifeq ($(DESIGN_NAME),lug_ctrl)
export CORE_UTILIZATION = 35
endif
export PLACE_DENSITY ?= 0.60

# timing repair
# Hold at BC after route fell up to 4.7 ps short on RAM write data in
# lug_deliver and lug_feedback, where repair had aimed at zero, so hold is
# repaired there with 10 ps to spare.
ifneq ($(filter $(DESIGN_NAME),lug_deliver lug_feedback),)
export HOLD_SLACK_MARGIN = 10
endif
export MACRO_PLACE_HALO = 4 4

# pins
# The units' ports run to thousands of bits, more than every second track of
# M4 and M5 holds on the edge of a die sized by its cells, so pins take every
# second track of two layers in each direction. A pin on every track left
# more nets than tracks at the die edge of lug_framer.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# hooks
export PRE_CTS_TCL = $(LUG_SYN)reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LUG_SYN)macro_pins.tcl
export POST_FINAL_REPORT_TCL = $(LUG_SYN)signoff.tcl

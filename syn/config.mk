# Layout of one unit of the core on ASAP7, from its synthesized netlist

export PLATFORM = asap7
export DESIGN_NICKNAME = lourdes
export DESIGN_NAME ?= lgn_corr_bank
export FLOW_VARIANT ?= $(DESIGN_NAME)

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(LAYOUT_DIR)constraints.sdc)

# Both corners in every timing step, with the slow one driving repairs
export CORNER = WC
export CORNERS = WC BC

# RAM macros behind lgn_ram_macro and lgn_ram_1r1w
RAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
             fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export PLACE_DENSITY_LB_ADDON ?= 0.10

# Channel control and the measurement unit take per-channel words as ports,
# about 19,000 and 17,000 of them. Their dies are sized for the pins rather
# than the cells, with pins on both layers of each direction.
ifeq ($(DESIGN_NAME),lgn_chan_ctrl)
export DIE_AREA = 0 0 280 280
export CORE_AREA = 2 2 278 278
endif
ifeq ($(DESIGN_NAME),lgn_meas)
export DIE_AREA = 0 0 260 260
export CORE_AREA = 2 2 258 258
endif
ifneq ($(filter lgn_chan_ctrl lgn_meas,$(DESIGN_NAME)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
else
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif

# The reset port has no buffers until the resizer runs after placement, so
# it is timed from the clock tree on.
export PRE_CTS_TCL = $(abspath $(LAYOUT_DIR)time_resets.tcl)

# Hold repair aims 15 ps past the margin, because it times the wires of
# the global route, and on long port wires the extracted wires of the
# finished layout gave up to 10 ps less. A second repair after the clock
# tree lifts the buffer cap.
export HOLD_SLACK_MARGIN = 15
export POST_CTS_TCL = $(abspath $(LAYOUT_DIR)repair_hold.tcl)

# Setup and hold per corner, for check_layout.py
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)corner_report.tcl)

# one unit of cnr_rx at a time, named by PNR_TOP, from its synthesized netlist PNR_NETLIST
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = cnr_rx
export FLOW_VARIANT = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(PNR_DIR)/cnr_rx_layout.sdc)

# The flow reads a copy of SDC_FILE from its results folder, so the layout constraints find the shared
# port budgets by this absolute path.
export PNR_PORT_CONSTRAINTS = $(abspath $(PNR_DIR)/../syn/cnr_rx.sdc)
export PNR_FLIP_FLOPS = $(abspath $(PNR_DIR)/flip_flops.tcl)

# macros of the RAM wrapper, one Liberty view for both corners
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(abspath $(PNR_DIR)/macro_offset.tcl)

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# At 50 % the router left six violations at the pins of one register-file macro of the output unit, and at
# 40 % the unit routes clean.
ifeq ($(PNR_TOP),cnr_output)
export CORE_UTILIZATION = 40
endif

# Hold repair aims 20 ps above zero, because the routed parasitics took 5 to 7 ps from the hold slack that
# repair had left on output ports at the fast corner.
export HOLD_SLACK_MARGIN = 20

# rst_n is left untimed from synthesis until placement has buffered it
export POST_SYNTH_TCL = $(abspath $(PNR_DIR)/reset_untimed.tcl)
export PRE_CTS_TCL = $(abspath $(PNR_DIR)/reset_timed.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_DIR)/signoff_report.tcl)

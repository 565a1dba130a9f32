export PLATFORM = asap7

# set per unit by the layout targets
export DESIGN_NAME ?= $(PNR_TOP)
export DESIGN_NICKNAME ?= $(PNR_UNIT)
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export CORE_UTILIZATION ?= $(PNR_UTILIZATION)

export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# rams
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export NUM_CORES ?= 4

# figures per corner, routed nets and DRC for the report check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl

# the units have thousands of ports, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

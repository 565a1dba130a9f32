export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc
export UNIT_SDC = $(abspath $(dir $(DESIGN_CONFIG))../syn/unit.sdc)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# rams
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 4 4

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The constraints leave the reset out of timing until placement has buffered its
# net, and clock tree synthesis times recovery and removal from there on.
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl

# figures per corner, routed nets and DRC for the report check
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl

# the units have thousands of ports, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The snoop filter's flops spread around its macros, so its tree is deep. Larger
# sink clusters over a wider span take a level off it.
ifeq ($(DESIGN_NICKNAME),sf)
export CTS_CLUSTER_SIZE = 64
export CTS_CLUSTER_DIAMETER = 80
export CTS_BUF_DISTANCE = 120
endif

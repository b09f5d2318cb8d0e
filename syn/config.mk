# Ronda-LSU layout settings for the asap7 platform

export PLATFORM = asap7
export DESIGN_NAME = rdl_top
export DESIGN_NICKNAME = rdl_top

# Netlist and constraints from synthesis
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/synth/rdl_top.v)
export SDC_FILE = $(SYN_DIR)rdl_top.sdc

# Reset release timing, untimed until placement has buffered the reset
export PRE_FLOORPLAN_TCL = $(SYN_DIR)rdl_top_reset_untimed.tcl
export PRE_CTS_TCL = $(SYN_DIR)rdl_top_reset_timed.tcl

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x28.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x28.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The core holds 50 macros (about 14,600 um2, 22,200 um2 with halos) and
# about 30,900 um2 of standard cells when placement starts, before the
# layout adds its buffers. That is 56.8 % of the free core, close to the
# 0.60 density, so more cells need a larger die or a higher density.
export DIE_AREA = 0 0 280 280
export CORE_AREA = 5 5 275 275
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.60

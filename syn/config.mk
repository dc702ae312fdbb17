# Layout settings for OpenROAD-flow-scripts, ASAP7

SGI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Block: full (the full build, synthesized and timed only), top (the small
# build), fetch or chan (full size)
SGI_BLOCK ?= top

export PLATFORM = asap7
export DESIGN_NICKNAME = $(SGI_BLOCK)

ifeq ($(SGI_BLOCK),full)
  export DESIGN_NAME = sgi_top
  SGI_FILE_LIST = $(SGI_ROOT)/rtl/sgi.f
else ifeq ($(SGI_BLOCK),top)
  export DESIGN_NAME = sgi_top
  SGI_FILE_LIST = $(SGI_ROOT)/rtl/sgi_small.f
  export CORE_UTILIZATION = 40
  export PLACE_DENSITY = 0.55
else ifeq ($(SGI_BLOCK),fetch)
  export DESIGN_NAME = sgi_fetch
  SGI_FILE_LIST = $(SGI_ROOT)/rtl/sgi.f
  export CORE_UTILIZATION = 40
  export PLACE_DENSITY = 0.55
else ifeq ($(SGI_BLOCK),chan)
  # One channel of the full build, tied to channel 5 as sgi_top ties each
  # instance to its index, so that the fail records carry a real channel number
  export DESIGN_NAME = sgi_chan
  export VERILOG_TOP_PARAMS = CHANNEL 5
  SGI_FILE_LIST = $(SGI_ROOT)/rtl/sgi.f
  export CORE_UTILIZATION = 40
  export PLACE_DENSITY = 0.55
else
  $(error SGI_BLOCK must be full, top, fetch or chan, not '$(SGI_BLOCK)')
endif

# Sources and defines of the file list, with one level of -F
SGI_LIST_DIR := $(dir $(SGI_FILE_LIST))
SGI_LIST_WORDS := $(shell cd $(SGI_LIST_DIR) && sed -e 's://.*$$::' $(notdir $(SGI_FILE_LIST)) | \
  awk '$$1 == "-F" { while ((getline line < $$2) > 0) { sub("//.*", "", line); print line } next } { print }')
export VERILOG_FILES = $(addprefix $(SGI_LIST_DIR),$(filter %.sv %.v,$(SGI_LIST_WORDS)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(SGI_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(SGI_ROOT)/rtl
export SDC_FILE = $(SGI_ROOT)/syn/sgi.sdc

# Prefetch RAM macros: a data RAM and a check-bit RAM per bank
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# The flow drops MACRO_PLACE_HALO after placement, so the final check reads this copy
export SGI_MACRO_HALO = $(MACRO_PLACE_HALO)

# Supply check after the grid, and the slack of each corner and the macro
# halos at the end
export POST_PDN_TCL = $(SGI_ROOT)/syn/check_pdn.tcl
export POST_FINAL_REPORT_TCL = $(SGI_ROOT)/syn/report_final.tcl

# Repair hold to a slack of 20 ps. The last repair runs on
# global-route wires, and after detailed routing the write data paths into
# the RAM macros of the fetch block came out up to 12 ps short.
export HOLD_SLACK_MARGIN = 20

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

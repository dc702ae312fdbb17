# Layout settings for OpenROAD-flow-scripts, ASAP7

SGI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SGI_FILE_LIST ?= $(SGI_ROOT)/rtl/sgi.f

export PLATFORM    = asap7
export DESIGN_NAME = sgi_top

# Sources and defines of the file list, with one level of -F
SGI_LIST_DIR := $(dir $(SGI_FILE_LIST))
SGI_LIST_WORDS := $(shell cd $(SGI_LIST_DIR) && sed -e 's://.*$$::' $(notdir $(SGI_FILE_LIST)) | \
  awk '$$1 == "-F" { while ((getline line < $$2) > 0) { sub("//.*", "", line); print line } next } { print }')
export VERILOG_FILES = $(addprefix $(SGI_LIST_DIR),$(filter %.sv %.v,$(SGI_LIST_WORDS)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(SGI_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(SGI_ROOT)/rtl
export SDC_FILE = $(SGI_ROOT)/syn/sgi_top.sdc

# Prefetch RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

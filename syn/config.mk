export PLATFORM = asap7

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
REPO_ROOT := $(abspath $(SYN_DIR)/..)

export DESIGN_NAME ?= ywm_dot_array
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# RTL from the unit file lists
FILELISTS := rtl/pkg/ywm_pkg.f rtl/dot/ywm_dot.f
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell sed -e '/^[-+]/d' -e '/^\/\//d' -e '/^$$/d' $(addprefix $(REPO_ROOT)/,$(FILELISTS))))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement for the reduced layout builds
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export PLATFORM = asap7

HNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_TOP ?= hnv_top
SYN_F ?= rtl/hnv.f
SYN_PARAMS ?=

# Source files of a file list, with nested -f lists expanded in place. The
# flow expands every variable once without arguments, hence the outer test.
hnv_sources = $(if $(1),$(foreach entry,\
  $(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-f[[:space:]]*|@|' $(HNV_ROOT)/$(1)),\
  $(if $(filter @%,$(entry)),\
    $(call hnv_sources,$(patsubst @%,%,$(entry))),\
    $(filter %.sv %.v,$(HNV_ROOT)/$(entry)))))

export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = hnv
export VERILOG_FILES = $(call hnv_sources,$(SYN_F))
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE = $(HNV_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=

# The whole block keeps its units as modules, for the per-unit figures
ifeq ($(SYN_TOP),hnv_top)
export SYNTH_CANONICALIZE_TCL = $(HNV_ROOT)/syn/keep_units.tcl
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(HNV_BC_MACRO_LIBS)

# OpenSTA refuses a second library of the same name, so BC reads renamed
# copies of the macro Liberty under the work directory. A failed copy leaves
# a missing file in the list, which stops the flow at read_liberty.
# The list is made once per make process and then kept, because make expands
# exported variables for every recipe line and the copy script would
# otherwise run about 80 times in each step.
HNV_BC_MACRO_LIBS = $(eval HNV_BC_MACRO_LIBS := $(shell python3 \
  $(HNV_ROOT)/syn/corner_libs.py $(WORK_HOME)/lib BC $(ADDITIONAL_LIBS) \
  || echo $(WORK_HOME)/lib/copy_failed.lib))$(HNV_BC_MACRO_LIBS)

# Every macro shape the RAM wrappers can pick. The fakeram Liberty files
# carry one corner only, so both corners read the same tables.
HNV_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(HNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HNV_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export TAPCELL_TCL = $(HNV_ROOT)/syn/tapcell.tcl

# Macros take about two thirds of the area of these units. At 40% most of
# the die is empty, and the detail router's memory grows with the die.
ifeq ($(SYN_TOP),hnv_dma_h2c)
export CORE_UTILIZATION = 60
endif

# The 26 and 36 macros of these units leave channels too narrow for the
# clock tree, and detailed placement could not place some clock buffers at
# 2 um. The wider halo takes room that 60% utilization does not leave. At
# 50% five of the context table's 4,027 hold buffers found no place near its
# macro pins.
ifneq ($(filter hnv_ctx_table hnv_desc_fetch,$(SYN_TOP)),)
export CORE_UTILIZATION = 50
export MACRO_PLACE_HALO = 4 4
endif
ifeq ($(SYN_TOP),hnv_ctx_table)
export CORE_UTILIZATION = 45
endif

# Hold is repaired to a 10 ps margin here because, with no margin, the write
# data pins of the stage RAM macros came out just short at BC once routed.
ifeq ($(SYN_TOP),hnv_dma_c2h)
export HOLD_SLACK_MARGIN = 10
endif

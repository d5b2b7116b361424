# OpenROAD flow configuration, one unit or the whole block

export PLATFORM = asap7
export UNIT ?= hd_top
export BUILD_DEFINE ?= HD_LARGE
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(BUILD_DEFINE)

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# Sources: the package first, the two wrappers replaced by their cell versions
FILE_LIST := $(RTL_DIR)/$(if $(filter HD_SMALL,$(BUILD_DEFINE)),hd_small.f,hd_large.f)
RTL_SOURCES := $(filter-out %/hd_clock_gate.sv %/hd_ram_sp.sv %/hd_pkg.sv, \
  $(shell sed -n 's|^rtl/|$(RTL_DIR)/|p' $(FILE_LIST)))
export VERILOG_FILES = $(RTL_DIR)/hd_pkg.sv $(SYN_DIR)/hd_clock_gate_asap7.sv \
  $(SYN_DIR)/hd_ram_sp_asap7.sv $(RTL_SOURCES)
export VERILOG_DEFINES = -D $(BUILD_DEFINE)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Admit the 16 kbit sine table, which Yosys infers as a ROM and maps to cells
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDER_MAP_FILE :=

# RAM macros for the elastic buffer and the capture RAM
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Map to the WC libraries, time setup and hold at both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan per unit. hd_out is sized for its three macro columns, each 166.6 um tall.
ifeq ($(UNIT),hd_out)
  export DIE_AREA = 0 0 130 200
  export CORE_AREA = 5 5 125 195
else ifeq ($(UNIT),hd_mon)
  # Sized for the two capture RAM macros, each 166.6 um tall, side by side
  export DIE_AREA = 0 0 90 200
  export CORE_AREA = 5 5 85 195
else ifeq ($(UNIT),hd_pwr)
  # Sized by its 1,828 pins, which need a perimeter of 176 um
  export DIE_AREA = 0 0 56 56
  export CORE_AREA = 4 4 52 52
else
  export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.5

# Repair hold at both corners with 20 ps to spare, to cover the spread between the
# router's estimate and the extracted parasitics
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(SYN_DIR)/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/repair_buffers.tcl

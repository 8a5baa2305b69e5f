# Unit layout on ASAP7

PNR_UNIT ?= ysmt_wakeup
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
# Module of each unit name that is a further instance of another unit's module
PNR_MODULES = ysmt_iq1:ysmt_issue_queue ysmt_mq:ysmt_issue_queue ysmt_fq:ysmt_issue_queue \
  ysmt_fp_free_list:ysmt_free_list ysmt_fp_busy_table:ysmt_busy_table
PNR_MODULE = $(or $(patsubst $(PNR_UNIT):%,%,$(filter $(PNR_UNIT):%,$(PNR_MODULES))),$(PNR_UNIT))
export DESIGN_NAME = $(PNR_MODULE)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources and front end
# A unit of the load-store unit (ysmt_lsu_<unit>) is read from the LSU's own file
# list. Its queues are flops, so it uses no macro.
ifneq ($(filter ysmt_lsu_%,$(PNR_UNIT)),)
PNR_FILE_LIST = rtl/lsu/ysmt_lsu.f
PNR_MACROS =
else
PNR_FILE_LIST = rtl/ysmt_engine.f
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
endif
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(filter-out +incdir%,$(shell cat $(PNR_ROOT)/$(PNR_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D YSMT_RAM_MACROS
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraints.sdc

# Reduced sizes of the units over 40,000 cells
# Each keeps its port list and structure with fewer entries. The index and count ports of
# the reorder buffer and free_o of the free lists are narrower. The reorder buffer with 2
# rows per bank holds its trace RAMs (2 x 160 bits) in flops, because they are under
# 4,096 bits.
ifeq ($(PNR_UNIT),ysmt_rob)
export VERILOG_DEFINES += -D YSMT_ROB_ROWS=2
endif
ifeq ($(PNR_UNIT),ysmt_issue_queue)
export VERILOG_TOP_PARAMS = Entries 8
endif
ifeq ($(PNR_UNIT),ysmt_mq)
export VERILOG_TOP_PARAMS = Queue ysmt_pkg::QueueMq Entries 16
endif
ifeq ($(PNR_UNIT),ysmt_free_list)
export VERILOG_TOP_PARAMS = NumPregs 128 MappedPerThread 24
endif
ifeq ($(PNR_UNIT),ysmt_fp_free_list)
export VERILOG_TOP_PARAMS = NumPregs 128 RegClass ysmt_pkg::RegFp FirstMapped 0 MappedPerThread 24
endif
# The map table has no depth of its own (the snapshots are in the checkpoint unit), so
# it holds the maps of two threads, and the other two are tied to their reset maps.
ifeq ($(PNR_UNIT),ysmt_map_table)
export VERILOG_TOP_PARAMS = HeldThreads 2
endif

# Parameters of the other instances, at full size
ifeq ($(PNR_UNIT),ysmt_iq1)
export VERILOG_TOP_PARAMS = Queue ysmt_pkg::QueueIq1 Entries 24
endif
ifeq ($(PNR_UNIT),ysmt_fq)
export VERILOG_TOP_PARAMS = Queue ysmt_pkg::QueueFq Entries 24
endif
ifeq ($(PNR_UNIT),ysmt_fp_busy_table)
export VERILOG_TOP_PARAMS = NumPregs 192 RegClass ysmt_pkg::RegFp
endif

# Register-file macros
# An array over 4,096 bits of the engine is placed in these macros (checkpoint
# snapshots). The macro libraries have one corner, which is used at both corners.
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Map adders to plain gates instead of the platform's full-adder cells
export ADDER_MAP_FILE :=

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# A core at 40 % use with placement density 0.55 leaves room for the wide buses of
# the unit ports and for the buffers of timing repair.
export CORE_UTILIZATION ?= 40

# Lower the use of units with many ports for their cells
# The pin placer needs about 0.1 um of die edge per port on M4 and M5, so these units
# take a larger die than their cells need, with room to spare for the pin placer.
PNR_PIN_LIMITED_USE = ysmt_dispatch:7 ysmt_issue_stage:7 ysmt_regs:9 ysmt_rename:16 \
  ysmt_replay:25 ysmt_retire:14 ysmt_rob:35
PNR_UNIT_USE = $(patsubst $(PNR_UNIT):%,%,$(filter $(PNR_UNIT):%,$(PNR_PIN_LIMITED_USE)))
ifneq ($(PNR_UNIT_USE),)
export CORE_UTILIZATION = $(PNR_UNIT_USE)
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Timing repair
# Hold is repaired with 10 ps of margin at every corner. The incremental repair during
# routing is skipped, because after a far-missed clock the router can stop with DRT-9419.
export HOLD_SLACK_MARGIN = 10
export SKIP_INCREMENTAL_REPAIR = 1

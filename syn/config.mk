# ASAP7 flow settings

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Pick the file list of the build
# The flow's base variant is the scalar build, and FLOW_VARIANT=vector selects the vector build.
# FLOW_VARIANT=small is the layout configuration: the scalar build at the small sizes of
# GRT_SMALL, which keep every width of the group, retirement and walk paths.
# FLOW_VARIANT=sched selects the issue scheduler, a design of its own, and FLOW_VARIANT=sched_vector
# its vector build. FLOW_VARIANT=sched_small is the scheduler's layout configuration: the scalar
# build at the small sizes of GRT_SCHED_SMALL, which keep every port, bus and width of the
# wakeup-select loop and of the arrival path.
# FLOW_VARIANT=sched_unit_<unit> lays out one unit of the scheduler from the scalar build on its
# own, at full size or, with the suffix _small, at the sizes of GRT_SCHED_SMALL. The units are
# iq_alu (grt_iq on port I0), iq_mem (grt_iq on port M0), wake (grt_sched_wake) and load
# (grt_sched_load).
SCHED_UNIT := $(patsubst sched_unit_%,%,$(patsubst %_small,%,$(filter sched_unit_%,$(FLOW_VARIANT))))
ifeq ($(FLOW_VARIANT),vector)
FILE_LIST := $(ROOT_DIR)/rtl/grt_vector.f
else ifneq ($(filter sched sched_small,$(FLOW_VARIANT))$(SCHED_UNIT),)
FILE_LIST := $(ROOT_DIR)/rtl/sched/grt_sched.f
else ifeq ($(FLOW_VARIANT),sched_vector)
FILE_LIST := $(ROOT_DIR)/rtl/sched/grt_sched_vector.f
else
FILE_LIST := $(ROOT_DIR)/rtl/grt_scalar.f
endif
FILE_LIST_LINES := $(shell grep -v '^[[:space:]]*\(//\|$$\)' $(FILE_LIST))
ifeq ($(FLOW_VARIANT),small)
FILE_LIST_LINES += +define+GRT_SMALL
endif
ifneq ($(filter sched_small sched_unit_%_small,$(FLOW_VARIANT)),)
FILE_LIST_LINES += +define+GRT_SCHED_SMALL
endif

# Design
ifneq ($(filter sched sched_vector sched_small,$(FLOW_VARIANT)),)
export DESIGN_NAME = grt_sched
else ifneq ($(filter iq_alu iq_mem,$(SCHED_UNIT)),)
export DESIGN_NAME = grt_iq
else ifneq ($(filter wake load,$(SCHED_UNIT)),)
export DESIGN_NAME = grt_sched_$(SCHED_UNIT)
else ifneq ($(SCHED_UNIT),)
$(error unknown scheduler unit $(SCHED_UNIT) in FLOW_VARIANT=$(FLOW_VARIANT))
else
export DESIGN_NAME = grt_rename
endif

# Pick the queue of a grt_iq unit, the first integer ALU queue or the first memory queue
ifeq ($(SCHED_UNIT),iq_alu)
export VERILOG_TOP_PARAMS = Port grt_sched_pkg::GRT_PORT_I0
else ifeq ($(SCHED_UNIT),iq_mem)
export VERILOG_TOP_PARAMS = Port grt_sched_pkg::GRT_PORT_M0
endif
export PLATFORM = asap7
export VERILOG_FILES = $(addprefix $(ROOT_DIR)/,$(filter-out +%,$(FILE_LIST_LINES)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(FILE_LIST_LINES)))
ifneq ($(SCHED_UNIT),)
export SDC_FILE = $(SYN_DIR)/grt_sched_unit.sdc
else
export SDC_FILE = $(SYN_DIR)/$(DESIGN_NAME).sdc
endif
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The arrival check of the scheduler's vector build unrolls past the front end's loop limit of 4000
ifeq ($(FLOW_VARIANT),sched_vector)
export SYNTH_SLANG_ARGS = --unroll-limit=16000
endif

# Map for least area, since the clock leaves slack at the slow corner
export ABC_AREA = 1

# Flow folders
export WORK_HOME = $(ROOT_DIR)/build/orfs
export NUM_CORES := $(shell nproc)
export TMPDIR = /tmp

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave adders to ABC
export ADDER_MAP_FILE :=

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

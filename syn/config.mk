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
ifeq ($(FLOW_VARIANT),vector)
FILE_LIST := $(ROOT_DIR)/rtl/grt_vector.f
else ifneq ($(filter sched sched_small,$(FLOW_VARIANT)),)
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
ifeq ($(FLOW_VARIANT),sched_small)
FILE_LIST_LINES += +define+GRT_SCHED_SMALL
endif

# Design
ifneq ($(filter sched sched_vector sched_small,$(FLOW_VARIANT)),)
export DESIGN_NAME = grt_sched
else
export DESIGN_NAME = grt_rename
endif
export PLATFORM = asap7
export VERILOG_FILES = $(addprefix $(ROOT_DIR)/,$(filter-out +%,$(FILE_LIST_LINES)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(FILE_LIST_LINES)))
export SDC_FILE = $(SYN_DIR)/$(DESIGN_NAME).sdc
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

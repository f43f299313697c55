export PLATFORM = asap7
export DESIGN_NAME ?= eph_dmc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

# sources, used only when no netlist is given in SYNTH_NETLIST_FILES
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^[-+]' $(PROJECT_DIR)/rtl/eph_dmc.f) \
  rtl/common/eph_ram_asap7.sv)
export VERILOG_DEFINES = -D EPH_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(SYN_DIR)/eph_dmc.sdc

# register file macros
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10
export TNS_END_PERCENT = 100

# Hold is repaired to 10 ps above zero, not to zero, because extraction after detailed routing gives
# port nets less delay than the global route estimate. The stream inputs of eph_ingress lost 6.6 ps
# that way and missed hold at the fast corner after a repair that had met it.
export HOLD_SLACK_MARGIN = 10

# the queue and scheduler units have up to 9,300 ports, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# at 50% the scheduler's 9,241 ports take three quarters of the edge tracks, and its layout there left
# router shorts, so its die is larger
ifeq ($(DESIGN_NAME),eph_scheduler)
export CORE_UTILIZATION = 35
endif

# At 50% the 32-bit write queue's die edge has 11,096 pin positions for its 11,153 ports, so its die is
# larger too. The ECC build's larger write queue fitted at 50% with 11,340.
ifeq ($(DESIGN_NAME),eph_write_queue)
export CORE_UTILIZATION = 45
# The ECC build's write queue missed fast-corner hold by 0.4 ps at a register file macro's data pin
# after a repair to 10 ps, so its repair aims higher.
export HOLD_SLACK_MARGIN = 20
endif

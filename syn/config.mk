# one unit of the block, named by DESIGN_NAME, from its synthesized netlist
SYN_DIR := $(dir $(DESIGN_CONFIG))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)cfi.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros of the RAM wrappers
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# bank and line buffer macros of 20 x 167 um
ifeq ($(DESIGN_NAME),cfi_corner_turn)
  export CORE_UTILIZATION = 55
endif
# sixteen of them, which fit one row of a core twice as wide as tall
ifneq ($(filter $(DESIGN_NAME),cfi_ecf_corner_turn cfi_ecf_block_store),)
  export CORE_ASPECT_RATIO = 0.5
endif
ifeq ($(DESIGN_NAME),cfi_postproc)
  export CORE_ASPECT_RATIO = 2
endif
# The beamformer control drives both geometry pages out on 12,428 ports, twice what the pin tracks of one
# layer pair give around its core at the default size, so the pins take two pairs and the core grows.
ifeq ($(DESIGN_NAME),cfi_das_ctrl)
  export CORE_UTILIZATION = 20
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# timing repair, with hold repaired once more after detailed routing
export HOLD_SLACK_MARGIN = 10
export ROUTED_HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0
export HOLD_BUFFER_PERCENT = 100
export POST_CTS_TCL = $(SYN_DIR)pnr_hold.tcl

# The reset exception of the constraints is taken back once the reset net has its buffers.
export PRE_CTS_TCL = $(SYN_DIR)pnr_reset.tcl

# per-corner sign-off figures for the report check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)pnr_report.tcl

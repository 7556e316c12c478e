export DESIGN_NAME = slb_top
export PLATFORM = asap7

PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

# layout size
# The top's port and priority counts are reduced, because the full size is far
# past what a layout run can take. The netlist must be synthesized at the same size.
export LAYOUT_PORTS = 2
export LAYOUT_PRIOS = 2
export VERILOG_TOP_PARAMS = NUM_PORTS $(LAYOUT_PORTS) NUM_PRIOS $(LAYOUT_PRIOS)

# sources and constraints
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(filter rtl/%.v,$(file < $(PROJECT_DIR)/rtl/slb_top.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE = $(PROJECT_DIR)/syn/slb_top.sdc

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# hooks
export PRE_CTS_TCL = $(PROJECT_DIR)/pnr/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/signoff_report.tcl

# Half the processors, because the machine is shared with other runs.
NPROC := $(shell nproc)
export NUM_CORES ?= $(shell echo $$(( $(NPROC) > 1 ? $(NPROC) / 2 : 1 )))

# one config for every unit; UNIT selects the design, UNIT_FILES its sources
export PLATFORM = asap7
export DESIGN_NAME ?= $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(UNIT_FILES)
export SDC_FILE = $(QS_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_BLACKBOXES ?= $(UNIT_BLACKBOXES)
export VERILOG_DEFINES = -D QS_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?= $(UNIT_PARAMS)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100
# Hold is repaired after clock tree synthesis and after global routing, and detailed routing
# then loses up to about 10 ps on register-to-macro paths, so repair aims 20 ps above zero.
export HOLD_SLACK_MARGIN ?= 20

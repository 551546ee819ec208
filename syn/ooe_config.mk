# UNIT
# mk/syn.mk sets OOE_ROOT, OOE_UNIT, OOE_TOP, OOE_FILES and OOE_PARAMS for each unit of units.txt.
export PLATFORM          = asap7
export DESIGN_NAME       = $(OOE_TOP)
export DESIGN_NICKNAME   = $(OOE_UNIT)
export VERILOG_FILES     = $(OOE_FILES)
export VERILOG_INCLUDE_DIRS = $(OOE_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(OOE_PARAMS)
export SDC_FILE          = $(OOE_ROOT)/syn/ooe_constraints.sdc

# The RAM and clock-gate wrappers pick fakeram macros and ICG cells under this define.
export VERILOG_DEFINES  += -DOOE_ASAP7

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang

# Yosys's generic ABC pass runs before the Liberty mapping and restructures the
# parallel-prefix adders of the operator mapping, so it is skipped. Cells are
# still mapped by ABC against the slow-corner Liberty.
export SYNTH_ARGS        = -noabc

# An empty adder map keeps carry chains of full-adder cells out of the netlist.
export ADDER_MAP_FILE    =

# CORNERS
# The fakeram models have one Liberty view, so both corners read the same one.
export CORNER            = WC
export CORNERS           = WC BC
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                           $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY   = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Hold is repaired at both corners with a margin for the routed parasitics.
export HOLD_SLACK_MARGIN ?= 20

# REORDER-BUFFER MACROS
# The reorder-buffer banks hold 32 or 64 rows at the supported depths, so they
# take the two smaller register-file macros.
export ADDITIONAL_LEFS  += $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                           $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# DATA CACHE MACROS
# The tag RAMs of the data cache are one-port 64 x 28 macros.
export ADDITIONAL_LEFS  += $(PLATFORM_DIR)/lef/fakeram7_64x28.lef
export ADDITIONAL_LIBS  += $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x28.lib

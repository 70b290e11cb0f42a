# Starboard-BPU on ASAP7

# Set the top, sources and include directories from syn/synth.mk
export PLATFORM         = asap7
export DESIGN_NAME      = $(SBP_TOP)
export DESIGN_NICKNAME  = $(SBP_TOP)

export VERILOG_FILES        = $(SBP_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SBP_INCLUDE_DIRS)
export VERILOG_DEFINES      = -D SBP_ASAP7_MACROS
export SDC_FILE             = $(SBP_ORFS_DIR)/constraint.sdc

# Read SystemVerilog through slang
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Map with the flow's area script
# The speed script's SOP balancing (&if -g) stops ABC on an internal assertion
# on the value record, and its five mapping rounds per module do not fit the
# whole design into the step limit.
export ABC_AREA = 1

# Keep every unit as its own module so the cell report splits by unit
export SYNTH_HIERARCHICAL = 1

# Time at the slow corner and check hold at the fast one
export CORNER  = WC
export CORNERS = WC BC

# List the macros the RAM wrappers map to
SBP_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
             fakeram7_128x64 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(SBP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SBP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Leave adders to the generic mapping
export ADDER_MAP_FILE :=

# Size the floorplan
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export MACRO_PLACE_HALO  = 2 2

# Layout of the four-engine build of fnp_top with the stock ASAP7 flow.
# The netlist comes from our own synthesis run (SYNTH_NETLIST_FILES), and
# FNP_ROOT names the project folder; both are given by make pnr.

export PLATFORM        = asap7
export DESIGN_NAME     = fnp_top
export DESIGN_NICKNAME = fnp_top_engines4

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(FNP_ROOT)/syn/fnp_top.sdc

# Macros behind the RAM wrappers
FNP_MACROS = fakeram_256x128 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(FNP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FNP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, each with the macros
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# Layout of fnp_top with the stock ASAP7 flow. The netlist comes from our own
# synthesis run (SYNTH_NETLIST_FILES), and FNP_ROOT names the project folder.
# Both are given by make pnr.

export PLATFORM        = asap7
export DESIGN_NAME     = fnp_top
export DESIGN_NICKNAME = fnp_top_engines4

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(FNP_ROOT)/syn/fnp_top.sdc

# The units stay modules through layout, so that the routed netlist can be
# proved unit by unit. The hook keeps their ports.
export OPENROAD_HIERARCHICAL = 1
export PRE_SYNTH_TCL         = $(FNP_ROOT)/tools/pnr_keep_units.tcl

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
#
# The register-file macros carry dense M4 pins along one edge, next to the
# supply straps. We keep the platform's 10 um halo, because 2 um left more of
# those pins without a way in for the router.
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 10 10

# A via on a register-file pin clears the macro's M4 rail ends only when its
# centre lies just outside the macro, so every macro is nudged onto the M3,
# M4 and M5 tracks after placement.
export POST_MACRO_PLACE_TCL = $(FNP_ROOT)/syn/macro_pin_access.tcl

# Hold repair keeps 15 ps in hand at every corner, because the routed wires
# differ from the estimate that the repair before routing sees. With no
# margin a register-file data pin of a small test block ended 3 ps short of
# hold at BC after routing. Far larger margins pad so many short paths that
# the repair reaches its buffer limit.
export HOLD_SLACK_MARGIN = 15

# Slack and DRC of the routed design at both corners
export POST_FINAL_REPORT_TCL = $(FNP_ROOT)/syn/corner_report.tcl

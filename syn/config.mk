# Layout of one unit of the four-engine build with the stock ASAP7 flow.
# make pnr-unit-UNIT gives FNP_UNIT (the unit's module, or fnp_top_glue for
# the top's own cells), its netlist from our own synthesis run
# (SYNTH_NETLIST_FILES) and FNP_ROOT, the project folder.

export PLATFORM        = asap7
export FNP_UNIT       ?= fnp_csr
export DESIGN_NAME     = $(FNP_UNIT)
export DESIGN_NICKNAME = $(FNP_UNIT)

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
#
# The register-file macros carry dense M4 pins along one edge, next to the
# supply straps. We keep the platform's 10 um halo, because 2 um left more of
# those pins without a way in for the router.
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 10 10

# The top's own cells are two AND gates, far too few to size a core from
# their area, so they get a fixed die that the supply grid fits in.
ifeq ($(FNP_UNIT),fnp_top_glue)
export DIE_AREA  = 0 0 30 30
export CORE_AREA = 5 5 25 25
else
export CORE_UTILIZATION = 40
endif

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

# The vector unit's scale-word register at 8 lanes, fed from the port's read
# data, ended 2.2 ps short of hold at WC after routing with 15 ps and 0.8 ps
# short with 25 ps, so its repair keeps 40 ps in hand.
ifeq ($(FNP_UNIT),fnp_vpu)
export HOLD_SLACK_MARGIN = 40
endif

# The unified memory ended 1.6 ps short of hold at WC after routing with
# 15 ps on one synthesis run, so its repair keeps 25 ps in hand.
ifeq ($(FNP_UNIT),fnp_umem)
export HOLD_SLACK_MARGIN = 25
endif

# Slack and DRC of the routed design at both corners
export POST_FINAL_REPORT_TCL = $(FNP_ROOT)/syn/corner_report.tcl

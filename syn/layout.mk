# Layout settings for one unit, read by the OpenROAD flow scripts
# The caller sets DESIGN_NAME, the netlist, the macros it holds and the utilization.

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_PROJECT)/syn/constraints.sdc

# Both corners, the slow one for synthesis and repair
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros of the RAM wrappers, which have one timing view for both corners
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60

# Repair hold with room to spare, in picoseconds, because the routed clock tree reaches the
# register-file macros later than the estimate after placement; the unit table sets the margin
export HOLD_SLACK_MARGIN ?= 30

# Repair setup with room to spare as well, because extraction after routing differs from the
# estimate that repair works with
export SETUP_SLACK_MARGIN = 20

# Tool commands

GATESYN ?= gatesyn
POPPY ?= poppy

# Elaboration: latches, loops, undriven and multiply driven nets are refused
MACRO_MODELS_TRUSTED = $(addprefix --ours ,$(wildcard dv/macro_models/*.v))
ELAB_COMMAND = $(GATESYN) lint --top $(1) --rules chip --no-latches $(MACRO_MODELS_TRUSTED) -f $(2)

# Simulation in Poppy, with registers starting unknown
# A harness build goes through Poppy's Verilator-compatible front end instead.
POPPY_DIR = $(BUILD_DIR)/poppy
POPPY_SIM = $(POPPY) sim --cache $(POPPY_DIR) --timescale 1ns/1ps --top $(TOP) $(SIM_PARAMS) $(SOURCES)
POPPY_HARNESS = $(POPPY) verilate --cc --exe --build $(VERILATOR_OPTIONS) -Mdir $(POPPY_DIR) \
	--top-module $(TOP) $(SIM_PARAMS) $(SOURCES)

sim-build-poppy:
	@mkdir -p $(POPPY_DIR)
	$(if $(HARNESS),$(POPPY_HARNESS),$(POPPY_SIM) --lint-only)

sim-run-poppy:
	$(if $(HARNESS),$(POPPY_DIR)/V$(TOP) $(PLUSARGS),$(POPPY_SIM) --seed $(SEED) $(PLUSARGS))

# Synthesis at the slow corner, standard cells first because the first library sets the units
ifneq ($(wildcard rtl/iol_top.v),)
SYNTH_TOP ?= iol_top
SYNTH_LIST ?= rtl/iol_top.f
else
SYNTH_TOP ?= iol_fifo
SYNTH_LIST ?= rtl/common/common.f
endif
SYNTH_DIR = build/synth/$(SYNTH_TOP)
SYNTH_THREADS ?= 3
SYNTH_PARAMS ?=
SYNTH_RESET ?= rst_n
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(patsubst dv/macro_models/%.v,$(ASAP7_LIB_DIR)/%.lib,$(wildcard dv/macro_models/*.v))
ASAP7_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# The script prints the latest paths of each kind after the cell usage
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	SYNTH_RESET="$(SYNTH_RESET)" SYNTH_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_DONT_USE="$(subst ',,$(ASAP7_DONT_USE))" \
	  $(GATESYN) tools/synth.tcl $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_DIR) $(SYNTH_THREADS) $(SYNTH_PARAMS) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log; exit $${PIPESTATUS[0]}

include tools/pnr.mk

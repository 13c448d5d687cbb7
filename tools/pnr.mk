# Place and route of each unit: synthesis, the OpenROAD flow scripts under laypnr, the layout
# checks and the equivalence check of the routed netlist

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_ROOT ?= build/pnr
PNR_JOBS ?= 3
PNR_CORES ?= $(shell echo $$(( ($$(nproc) + $(PNR_JOBS) - 1) / $(PNR_JOBS) )))

include syn/units.mk

# The flow's make runs one step at a time, with none of the parallel or keep-going flags of make pnr
PNR_FLOW = MAKEFLAGS= $(MAKE) --no-print-directory -j 1 -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/layout.mk LAYOUT_PROJECT=$(CURDIR) \
	WORK_HOME=$(CURDIR)/$(PNR_ROOT)/$(1)/flow DESIGN_NAME=$(1) \
	SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_ROOT)/$(1)/synth/$(1).v \
	LAYOUT_MACROS="$$(cat $(PNR_ROOT)/$(1)/synth/macros.txt)" \
	CORE_UTILIZATION=$(or $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION_DEFAULT)) \
	HOLD_SLACK_MARGIN=$(or $(PNR_HOLD_MARGIN_$(1)),$(PNR_HOLD_MARGIN_DEFAULT)) \
	OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

PNR_RESULTS = $(PNR_ROOT)/$(1)/flow/results/asap7/$(1)/base

# Lay out every unit and run the gate-level checks beside them, then judge all results
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) is not installed"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "pnr: $(EQCHECK) is not installed"; exit 1; }
	@mkdir -p $(PNR_ROOT)
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) pnr-gate $(addprefix pnr-unit-,$(PNR_UNITS)) || true
	@$(PYTHON) scripts/pnr_report.py --root $(PNR_ROOT) --gate $(PNR_ROOT)/gate $(PNR_UNITS)

# One unit, from a clean folder; each step logs to its own file and the result file is written last
pnr-unit-%:
	@rm -rf $(PNR_ROOT)/$*; mkdir -p $(PNR_ROOT)/$*/synth
	@echo "pnr: $*: synthesis"
	@SYNTH_STAGES=$(PNR_ROOT)/$*/synth/stages SYNTH_RESET="$(or $(PNR_RESET_$*),rst_n)" \
	  SYNTH_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_DONT_USE="$(subst ',,$(ASAP7_DONT_USE))" \
	  $(GATESYN) tools/synth.tcl $* $(TOP_LIST) $(PNR_ROOT)/$*/synth $(PNR_CORES) $(PNR_PARAMS_$*) \
	  > $(PNR_ROOT)/$*/synth.log 2>&1 || { echo "pnr: $*: synthesis failed"; exit 1; }
	@grep -ohE '^\s*fake(ram|regfile)[0-9a-z_]+ ' $(PNR_ROOT)/$*/synth/$*.v | sort -u | tr -d ' ' \
	  | tr '\n' ' ' > $(PNR_ROOT)/$*/synth/macros.txt
	@echo "pnr: $*: layout with macros: $$(cat $(PNR_ROOT)/$*/synth/macros.txt)"
	@$(call PNR_FLOW,$*) > $(PNR_ROOT)/$*/flow.log 2>&1 || { echo "pnr: $*: layout failed"; exit 1; }
	@echo "pnr: $*: checks"
	@$(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/tools/layout_check.tcl \
	  LAYOUT_CHECK_FILE=$(CURDIR)/$(PNR_ROOT)/$*/layout_check.txt \
	  > $(PNR_ROOT)/$*/check.log 2>&1 || { echo "pnr: $*: layout checks failed to run"; exit 1; }
# Keep only the final layout, because every stage's database is as large as the design
	@rm -f $(call PNR_RESULTS,$*)/[1-5]_*.odb $(call PNR_RESULTS,$*)/6_1_*.odb \
	  $(call PNR_RESULTS,$*)/6_1_merged.gds
	@$(MAKE) --no-print-directory pnr-equivalence-$* > $(PNR_ROOT)/$*/equivalence.log 2>&1 \
	  || { echo "pnr: $*: equivalence check failed"; exit 1; }
	@echo "pnr: $*: done"

include tools/equivalence.mk
include tools/gate.mk

# Gate-level checks of the synthesized top: one harness test and a reset from unknown state

PNR_GATE_DIR = $(PNR_ROOT)/gate
PNR_GATE_NETLIST = $(PNR_GATE_DIR)/synth/iol_top.v
PNR_GATE_THREADS ?= $(PNR_CORES)

# Test row of the list whose geometry the top is synthesized at, the small one of the top-level tests
PNR_GATE_TEST ?= top_dr17_partial_valid_short
PNR_GATE_ROW = $(shell awk '$$1 == "$(PNR_GATE_TEST)" && $$2 == "iol_top"' dv/tests.list)
PNR_GATE_PARAMS = $(filter-out +%,$(wordlist 3,$(words $(PNR_GATE_ROW)),$(PNR_GATE_ROW)))
PNR_GATE_PLUSARGS = $(filter +%,$(PNR_GATE_ROW))

# Wall-clock limits in seconds; a step past its limit fails
PNR_GATE_SYNTH_LIMIT ?= 3600
PNR_GATE_BUILD_LIMIT ?= 7200
PNR_GATE_RUN_LIMIT ?= 3600
PNR_GATE_RESET_LIMIT ?= 3600

# Cell models of the kit, and the macro models of the project
ASAP7_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_MODEL_DIR)/*RVT*.v) $(ASAP7_CELL_MODEL_DIR)/empty.v
PNR_GATE_SOURCES = $(ASAP7_CELL_MODELS) $(wildcard dv/macro_models/*.v) $(PNR_GATE_NETLIST)

# Harness without the bound checkers, which need the RTL hierarchy
# Poppy's Verilator-compatible front end builds it, because Verilator itself was still reading the
# flat netlist after 32 minutes at 11.6 GB when it ran out of memory. The build's own make runs
# without the flags of this one, which may name files of the project folder.
PNR_GATE_HARNESS = $(filter-out dv/top/model_selftest.cpp,$(wildcard dv/top/*.cpp))
PNR_GATE_HARNESS_BUILD = $(POPPY) verilate --cc --exe --build --build-jobs $(PNR_GATE_THREADS) -j 1 \
	--timing -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Mdir $(PNR_GATE_DIR)/harness --top-module iol_top -o Viol_top

.PHONY: pnr-gate pnr-gate-synth pnr-gate-test pnr-gate-reset

# Every gate-level step, then a line for each result file
pnr-gate: pnr-gate-synth
	@$(MAKE) --no-print-directory -k pnr-gate-test pnr-gate-reset || true
	@failed=0; \
	for check in test reset; do \
	  if [ "$$(cat $(PNR_GATE_DIR)/$$check.result 2> /dev/null)" = passed ]; then \
	    echo "pnr-gate: $$check passed"; \
	  else echo "pnr-gate: $$check failed"; failed=1; fi; \
	done; \
	exit $$failed

# Synthesis of the top at the small geometry, from a clean folder
pnr-gate-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr-gate: set FLOW_HOME to the OpenROAD flow folder"; exit 1; }
	@command -v $(GATESYN) > /dev/null || { echo "pnr-gate: $(GATESYN) is not installed"; exit 1; }
	@test -n "$(PNR_GATE_ROW)" || { echo "pnr-gate: no iol_top row $(PNR_GATE_TEST) in dv/tests.list"; exit 1; }
	@rm -rf $(PNR_GATE_DIR); mkdir -p $(PNR_GATE_DIR)/synth
	@echo "pnr-gate: synthesis of iol_top with $(PNR_GATE_PARAMS)"
	@start=$$(date +%s); \
	SYNTH_RESET=rst_n SYNTH_LIBS="$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(subst ',,$(ASAP7_DONT_USE))" \
	  timeout $(PNR_GATE_SYNTH_LIMIT) $(GATESYN) tools/synth.tcl iol_top $(TOP_LIST) $(PNR_GATE_DIR)/synth \
	  $(PNR_GATE_THREADS) $(PNR_GATE_PARAMS) > $(PNR_GATE_DIR)/synth.log 2>&1 \
	  || { echo "pnr-gate: synthesis failed or passed $(PNR_GATE_SYNTH_LIMIT) s"; exit 1; }; \
	test -s $(PNR_GATE_NETLIST) || { echo "pnr-gate: synthesis wrote no netlist"; exit 1; }; \
	echo "pnr-gate: synthesis done in $$(( $$(date +%s) - start )) s:" \
	  "$$(sed -n 's/.*FLOW-040\] \([0-9]*\) cells.*/\1/p' $(PNR_GATE_DIR)/synth.log) cells"

# One harness test against the netlist; its own reference model judges it
pnr-gate-test:
	@rm -f $(PNR_GATE_DIR)/test.result
	@test -n "$(PNR_GATE_ROW)" || { echo "pnr-gate: no iol_top row $(PNR_GATE_TEST) in dv/tests.list"; exit 1; }
	@test -d "$(ASAP7_CELL_MODEL_DIR)" || { echo "pnr-gate: no cell models in $(ASAP7_CELL_MODEL_DIR)"; exit 1; }
	@test -s $(PNR_GATE_NETLIST) || { echo "pnr-gate: no netlist, run pnr-gate-synth first"; exit 1; }
	@command -v $(POPPY) > /dev/null || { echo "pnr-gate: $(POPPY) is not installed"; exit 1; }
	@rm -rf $(PNR_GATE_DIR)/harness; mkdir -p $(PNR_GATE_DIR)/harness
	@echo "pnr-gate: harness build against the netlist"
	@start=$$(date +%s); \
	MAKEFLAGS= timeout $(PNR_GATE_BUILD_LIMIT) $(PNR_GATE_HARNESS_BUILD) $(PNR_GATE_SOURCES) $(PNR_GATE_HARNESS) \
	  > $(PNR_GATE_DIR)/test_build.log 2>&1 \
	  || { echo "pnr-gate: harness build failed or passed $(PNR_GATE_BUILD_LIMIT) s"; exit 1; }; \
	echo "pnr-gate: harness built in $$(( $$(date +%s) - start )) s"
	@echo "pnr-gate: running $(PNR_GATE_TEST): $(PNR_GATE_PLUSARGS)"
	@start=$$(date +%s); \
	timeout $(PNR_GATE_RUN_LIMIT) $(PNR_GATE_DIR)/harness/Viol_top +verilator+rand+reset+2 \
	  $(PNR_GATE_PLUSARGS) > $(PNR_GATE_DIR)/test.log 2>&1; code=$$?; \
	echo "pnr-gate: test ended with exit code $$code in $$(( $$(date +%s) - start )) s"; \
	tail -n 3 $(PNR_GATE_DIR)/test.log; \
	test $$code -eq 0 && grep -q '^PASS ' $(PNR_GATE_DIR)/test.log \
	  || { echo "pnr-gate: gate-level test failed"; exit 1; }
	@echo passed > $(PNR_GATE_DIR)/test.result

# Reset from unknown state in the four-state simulator, timing checks and paths off
pnr-gate-reset:
	@rm -f $(PNR_GATE_DIR)/reset.result
	@test -d "$(ASAP7_CELL_MODEL_DIR)" || { echo "pnr-gate: no cell models in $(ASAP7_CELL_MODEL_DIR)"; exit 1; }
	@test -s $(PNR_GATE_NETLIST) || { echo "pnr-gate: no netlist, run pnr-gate-synth first"; exit 1; }
	@command -v $(POPPY) > /dev/null || { echo "pnr-gate: $(POPPY) is not installed"; exit 1; }
	@echo "pnr-gate: reset from unknown state"
	@start=$$(date +%s); \
	timeout $(PNR_GATE_RESET_LIMIT) $(POPPY) sim --cache $(PNR_GATE_DIR)/poppy --timescale 1ns/1ps -nospecify \
	  --top tb_gate_reset $(PNR_GATE_SOURCES) dv/gate/tb_gate_reset.sv > $(PNR_GATE_DIR)/reset.log 2>&1; \
	code=$$?; \
	echo "pnr-gate: reset check ended with exit code $$code in $$(( $$(date +%s) - start )) s"; \
	tail -n 12 $(PNR_GATE_DIR)/reset.log; \
	test $$code -eq 0 && grep -q '^PASS ' $(PNR_GATE_DIR)/reset.log \
	  || { echo "pnr-gate: reset check failed"; exit 1; }
	@echo passed > $(PNR_GATE_DIR)/reset.result

# Equivalence check of each routed unit against its RTL

EQUIVALENCE_BUDGET ?= 1800
EQUIVALENCE_MEMORY ?= 12
EQUIVALENCE_DIR = $(PNR_ROOT)/$(1)/equivalence
EQUIVALENCE_COMMA := ,
EQUIVALENCE_SPACE := $(subst ,, )
EQUIVALENCE_LIBS = $(subst $(EQUIVALENCE_SPACE),$(EQUIVALENCE_COMMA)$(EQUIVALENCE_SPACE),$(strip \
	$(foreach lib,$(realpath $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)),'$(lib)')))
PHYSICAL_CELLS = TAPCELL|FILLER|DECAP

# Units whose RTL reads past the end of an array, where the reference holds x
EQUIVALENCE_OPEN_X_UNITS := iol_block iol_page_writer iol_power iol_map

# One unit; the result file holds exactly "equivalent" only after a pass
pnr-equivalence-%:
	@rm -rf $(call EQUIVALENCE_DIR,$*) $(PNR_ROOT)/$*/equivalence.result
	@test -f $(call PNR_RESULTS,$*)/6_final.v || { echo "pnr: $*: no routed netlist"; \
	  echo "did not run: no routed netlist" > $(PNR_ROOT)/$*/equivalence.result; exit 1; }
	@mkdir -p $(call EQUIVALENCE_DIR,$*)/in

# Write the reference with the macros as boxes of their Liberty pins
	@echo "pnr: $*: reference of the RTL"
	@$(GATESYN) ref --top $* $(addprefix --lib ,$(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)) \
	  $(addprefix -G ,$(PNR_PARAMS_$*)) --threads $(PNR_CORES) -f $(TOP_LIST) \
	  -o $(call EQUIVALENCE_DIR,$*)/in/ref.v --findings $(call EQUIVALENCE_DIR,$*)/in/findings.txt \
	  > $(call EQUIVALENCE_DIR,$*)/ref.log 2>&1 \
	  || { echo "refused: no reference of the RTL was written" > $(PNR_ROOT)/$*/equivalence.result; \
	       cat $(call EQUIVALENCE_DIR,$*)/ref.log; exit 1; }
	@echo "pnr: $*: reference findings:$$(cut -d' ' -f1 $(call EQUIVALENCE_DIR,$*)/in/findings.txt \
	  | sort | uniq -c | tr -s ' \n' ' ')"

# Drop the physical-only cells, which carry no logic. The flow already leaves them out of
# its netlist, so the count is normally zero.
	@awk -v cells='^($(PHYSICAL_CELLS))' '!skip && $$1 ~ cells { skip = 1; dropped++ } \
	  !skip { print } skip && /\);/ { skip = 0 } END { print dropped + 0 > "/dev/stderr" }' \
	  $(call PNR_RESULTS,$*)/6_final.v > $(call EQUIVALENCE_DIR,$*)/in/net.v \
	  2> $(call EQUIVALENCE_DIR,$*)/dropped.txt \
	  || { echo "did not run: the routed netlist was not copied" > $(PNR_ROOT)/$*/equivalence.result; exit 1; }
	@echo "pnr: $*: physical-only cells dropped: $$(cat $(call EQUIVALENCE_DIR,$*)/dropped.txt)"

# Fill in the job, with the synthesis stages as hints
	@cp -r $(PNR_ROOT)/$*/synth/stages $(call EQUIVALENCE_DIR,$*)/in/stages \
	  || { echo "did not run: no synthesis stages" > $(PNR_ROOT)/$*/equivalence.result; exit 1; }
	@sed -e 's|@TOP@|$*|g' -e "s|@LIBS@|$(EQUIVALENCE_LIBS)|" \
	  -e 's|@RESET@|$(or $(PNR_RESET_$*),rst_n)|' -e 's|@THREADS@|$(PNR_CORES)|' \
	  -e 's|@BUDGET@|$(EQUIVALENCE_BUDGET)|' \
	  -e 's|@GOLDEN_X@|$(if $(filter $*,$(EQUIVALENCE_OPEN_X_UNITS)),dont_care,free)|' \
	  -e 's|@MEMORY@|$(EQUIVALENCE_MEMORY)|' tools/equivalence.yaml > $(call EQUIVALENCE_DIR,$*)/job.yaml

# Run the check in the resolved folder, because the checker refuses a path through a link
	@echo "pnr: $*: equivalence check"
	@cd "$$(realpath $(call EQUIVALENCE_DIR,$*))" && { $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; \
	  code=$$?; verdict=$$(grep -h 'Verdict' eqcheck.out | sed 's/.*Verdict: //'); \
	  echo "pnr: $*: $${verdict:-no verdict (exit $$code)}"; \
	  case $$code in \
	    0) echo equivalent ;; \
	    1) echo "not equivalent: $$verdict" ;; \
	    2) echo "no answer: $$verdict" ;; \
	    3|4) echo "refused: $$verdict" ;; \
	    *) echo "did not run (exit $$code): $$verdict" ;; \
	  esac > ../equivalence.result; exit $$code; }

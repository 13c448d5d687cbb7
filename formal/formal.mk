# Formal proofs, run from the top Makefile

FORMAL_SCRIPT := scripts/formal.sh

.PHONY: formal

formal:
	@bash $(FORMAL_SCRIPT)

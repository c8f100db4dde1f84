# SymbiYosys proofs, run side by side

FORMAL_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
FORMAL_JOBS ?= 4

.PHONY: formal

formal:
	sh $(FORMAL_DIR)run_proofs.sh build/formal $(FORMAL_JOBS)

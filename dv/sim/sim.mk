# Capture replay program al_sim and the scapy and tshark flow on the committed cases

SIM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SIM_BUILD := $(SIM_ROOT)/build/sim
SIM_OBJ := $(SIM_BUILD)/obj
SIM_BIN := $(SIM_BUILD)/al_sim
SIM_CASES := $(SIM_ROOT)/dv/tests/cases
SIM_JOBS ?= 4
SIM_SEED ?= $(or $(SEED),7)

# Debian's interpreter, because python3-scapy installs there
SIM_PYTHON ?= /usr/bin/python3

SIM_UNITS := common enc gcm frg sad ras dec csr top
SIM_RTL := $(sort $(foreach u,$(SIM_UNITS),$(if $(wildcard $(SIM_ROOT)/rtl/$(u).f), \
	$(addprefix $(SIM_ROOT)/,$(shell cat $(SIM_ROOT)/rtl/$(u).f)), \
	$(wildcard $(SIM_ROOT)/rtl/$(u)/*.v))))
SIM_CHECKERS := $(sort $(wildcard $(SIM_ROOT)/dv/checkers/*.sv))
SIM_DEPS := $(SIM_RTL) $(SIM_CHECKERS) $(wildcard $(SIM_ROOT)/rtl/include/*.vh) \
	$(foreach u,$(SIM_UNITS),$(wildcard $(SIM_ROOT)/rtl/$(u).f)) \
	$(SIM_ROOT)/dv/sim/al_sim.cpp $(SIM_ROOT)/sw/al_regs.h

SIM_VFLAGS := --cc --exe --build -j $(SIM_JOBS) --top-module al_top --prefix Vsim_top \
	--Mdir $(SIM_OBJ) -o $(SIM_BIN) \
	--assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	-I$(SIM_ROOT)/rtl/include \
	-CFLAGS "-O2 -std=c++17 -I$(SIM_ROOT)/sw" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

.PHONY: sim-build sim-flow

sim-build: $(SIM_BIN)

$(SIM_BIN): $(SIM_DEPS)
	@mkdir -p $(SIM_OBJ)
	@echo "verilating al_top into $(SIM_BIN)"
	@verilator $(SIM_VFLAGS) $(SIM_RTL) $(SIM_CHECKERS) $(SIM_ROOT)/dv/sim/al_sim.cpp \
	  > $(SIM_BUILD)/build.log 2>&1 || \
	  { grep -E -A4 '%Error|error:' $(SIM_BUILD)/build.log | head -60; exit 1; }

sim-flow: $(SIM_BIN)
	@SIM_PYTHON=$(SIM_PYTHON) $(SIM_ROOT)/dv/sim/run_cases.sh $(SIM_BIN) $(SIM_CASES) \
	  $(SIM_BUILD)/runs $(SIM_SEED)

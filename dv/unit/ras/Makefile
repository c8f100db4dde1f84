# al_ras unit testbench
ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/ras
SEED ?= 7
SOURCES := $(shell sed 's|^|$(ROOT)/|' $(ROOT)/rtl/ras.f) $(ROOT)/dv/checkers/al_ras_chk.sv

.PHONY: run test build clean

test: run

run: $(BUILD)/Val_ras
	$(BUILD)/Val_ras $(SEED)

build: $(BUILD)/Val_ras

$(BUILD)/Val_ras: $(SOURCES) tb_ras.cpp ras.vlt $(ROOT)/rtl/include/al_defs.vh
	mkdir -p $(BUILD)
	verilator --cc --exe --build -j 2 --assert -I$(ROOT)/rtl/include \
	  --top-module al_ras --Mdir $(BUILD)/obj -o $(BUILD)/Val_ras \
	  -CFLAGS "-O2 -std=c++17" $(CURDIR)/ras.vlt $(SOURCES) $(CURDIR)/tb_ras.cpp >$(BUILD)/build.log 2>&1 || \
	  (cat $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)

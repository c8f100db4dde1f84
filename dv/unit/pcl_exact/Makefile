# al_pcl_exact unit testbench
ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/pcl_unit/exact
SEED ?= 7
SOURCES := $(CURDIR)/al_pcl_exact_tb.sv $(ROOT)/rtl/pcl/al_pcl_exact.v \
  $(ROOT)/dv/checkers/al_pcl_exact_chk.sv
LIBRARY := $(wildcard $(ROOT)/rtl/pcl/*.v) $(ROOT)/rtl/common/al_ram_1p.v

.PHONY: run test build clean

test: run

run: $(BUILD)/Val_pcl_exact
	$(BUILD)/Val_pcl_exact $(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

build: $(BUILD)/Val_pcl_exact

$(BUILD)/Val_pcl_exact: $(SOURCES) $(LIBRARY) tb_pcl_exact.cpp $(ROOT)/rtl/include/al_pcl_defs.vh
	mkdir -p $(BUILD)
	verilator --cc --exe --build -j 2 --assert -I$(ROOT)/rtl/include \
	  -y $(ROOT)/rtl/pcl -y $(ROOT)/rtl/common \
	  --top-module al_pcl_exact_tb --prefix Val_pcl_exact --Mdir $(BUILD)/obj \
	  -o $(BUILD)/Val_pcl_exact -CFLAGS "-O2 -std=c++17" \
	  $(SOURCES) $(CURDIR)/tb_pcl_exact.cpp >$(BUILD)/build.log 2>&1 || \
	  (cat $(BUILD)/build.log; exit 1)

clean:
	rm -rf $(BUILD)

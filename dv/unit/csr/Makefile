# al_pwr_csr unit testbench on Verilator, built in build/csr

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/csr
SEED ?= 7

SOURCES := $(shell sed 's|^|$(ROOT)/|' $(ROOT)/rtl/csr.f) \
           $(ROOT)/dv/checkers/al_csr_chk.sv \
           $(ROOT)/dv/unit/csr/tb_csr.cpp \
           $(ROOT)/sw/al_regs.h

VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
          -I$(ROOT)/rtl/include --top-module al_pwr_csr --prefix Val_csr \
          -CFLAGS "-O2 -std=c++17 -I$(ROOT)/sw" -Mdir $(BUILD) -o Val_csr

.PHONY: build run test

test: run

build: $(BUILD)/Val_csr

$(BUILD)/Val_csr: $(SOURCES) $(ROOT)/rtl/csr.f
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/csr.f dv/checkers/al_csr_chk.sv dv/unit/csr/tb_csr.cpp

run: build
	$(BUILD)/Val_csr +seed=$(SEED)

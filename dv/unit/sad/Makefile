# Unit test of al_sad on Verilator
ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/sad
SEED ?= 7
CYCLES ?= 200000

VERILATOR_FLAGS = --cc --exe --build -j 2 --assert -Wall -Wno-fatal \
	-I$(ROOT)/rtl/include --top-module al_sad --prefix Val_sad \
	-CFLAGS "-O2 -std=c++17" -Mdir $(BUILD)

.PHONY: test build clean

test: build
	$(BUILD)/Val_sad --seed=$(SEED) --cycles=$(CYCLES)

# The RAM wrapper is replaced by a model whose output is noise outside the
# cycle after a read, because the macro datasheet does not promise a hold
SAD_FILES = $(filter-out rtl/common/al_ram_1p.v,$(shell cat $(ROOT)/rtl/sad.f))

build:
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) $(SAD_FILES) $(CURDIR)/al_ram_1p_noisy.v \
		dv/checkers/al_sad_chk.sv $(CURDIR)/tb_sad.cpp

clean:
	rm -rf $(BUILD)

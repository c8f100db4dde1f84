# al_enc unit test on Verilator
REPO := $(abspath ../../..)
BUILD := $(REPO)/build/enc
SEED ?= 7
TOP := al_enc
SOURCES := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/enc.f)) $(REPO)/dv/checkers/al_enc_chk.sv

.PHONY: test build clean

test: build
	$(BUILD)/Val_enc +seed=$(SEED)

build: $(BUILD)/Val_enc

# The bound checker samples rst_n in its disable iff, which Verilator reports
# as a mix of synchronous and asynchronous use of the reset net.
$(BUILD)/Val_enc: $(SOURCES) tb_enc.cpp
	verilator --cc --exe --build -j 4 --assert -Wall -Wno-SYNCASYNCNET \
	  -I$(REPO)/rtl/include --top-module $(TOP) --prefix Val_enc \
	  -CFLAGS "-O2 -std=c++17" --Mdir $(BUILD) -o Val_enc \
	  $(SOURCES) $(abspath tb_enc.cpp)

clean:
	rm -rf $(BUILD)

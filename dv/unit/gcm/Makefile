# al_gcm unit test on Verilator, linked with OpenSSL libcrypto
REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/gcm
SEED ?= 7
JOBS ?= 4

OBJ := $(BUILD)/obj
BIN := $(OBJ)/tb_gcm
SOURCES := $(shell sed 's|^|$(REPO)/|' $(REPO)/rtl/gcm.f) $(REPO)/dv/checkers/al_gcm_chk.sv

.PHONY: all build test clean

all: test

build: $(BIN)

$(BIN): $(SOURCES) tb_gcm.cpp
	mkdir -p $(OBJ)
	verilator --cc --exe --build -j $(JOBS) --assert --timing \
	  --x-assign unique --x-initial unique \
	  --top-module al_gcm -I$(REPO)/rtl/include \
	  --Mdir $(OBJ) -o tb_gcm \
	  -CFLAGS "-O2 -std=c++17" -LDFLAGS "-lcrypto" \
	  $(SOURCES) $(abspath tb_gcm.cpp)

test: $(BIN)
	$(BIN) SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

clean:
	rm -rf $(OBJ)

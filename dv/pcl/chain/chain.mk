# al_top's red out into al_pcl, built on the IPsec harness. Run alone with
# make -f dv/pcl/chain/chain.mk pcl-chain-test

CHAIN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
CHAIN_DV := $(CHAIN_ROOT)/dv/pcl/chain
CHAIN_BUILD := $(CHAIN_ROOT)/build/pcl_chain
CHAIN_OBJ := $(CHAIN_BUILD)/obj
CHAIN_BIN := $(CHAIN_BUILD)/pcl_chain
CHAIN_LOGS := $(CHAIN_BUILD)/logs
CHAIN_JOBS ?= 2
CHAIN_TIMEOUT ?= 300
SEED ?= 7

CHAIN_TESTS := pcl_chain_fragment_entry pcl_chain_no_fragment_entry

# Both blocks from their file lists, every bound checker
# The unit file lists of al_top and al_pcl, read directly so that no
# generated list is needed
CHAIN_LISTS := common enc gcm frg sad ras dec csr top pcl
CHAIN_RTL = $(sort $(addprefix $(CHAIN_ROOT)/,$(shell cat $(addprefix $(CHAIN_ROOT)/rtl/,$(addsuffix .f,$(CHAIN_LISTS))))))
CHAIN_SV := $(sort $(wildcard $(CHAIN_ROOT)/dv/checkers/*.sv) $(wildcard $(CHAIN_ROOT)/dv/tb/*.sv)) \
	$(CHAIN_DV)/al_pcl_chain_tb.sv
CHAIN_CPP := $(CHAIN_DV)/pcl_chain.cpp $(CHAIN_ROOT)/dv/tb/tb_env.cpp \
	$(CHAIN_ROOT)/dv/tb/tb_util.cpp $(CHAIN_ROOT)/dv/tb/tb_hooks.cpp \
	$(CHAIN_ROOT)/dv/model/al_model.cpp $(CHAIN_ROOT)/dv/model/al_crypto.cpp \
	$(CHAIN_ROOT)/dv/pcl/pcl_model.cpp $(CHAIN_ROOT)/dv/pcl/pcl_host.cpp

CHAIN_VFLAGS := --cc --exe --build -j $(CHAIN_JOBS) --top-module al_pcl_chain_tb --prefix Val_top \
	--Mdir $(CHAIN_OBJ) -o $(CHAIN_BIN) \
	--assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	-I$(CHAIN_ROOT)/rtl/include \
	-CFLAGS "-O2 -std=c++17 -I$(CHAIN_ROOT)/dv/model -I$(CHAIN_ROOT)/dv/tb -I$(CHAIN_ROOT)/dv/pcl" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	-LDFLAGS -lcrypto

.PHONY: chain-build pcl-chain-test

chain-build:
	@test -f $(CHAIN_ROOT)/rtl/pcl.f || { echo "missing rtl/pcl.f"; exit 1; }
	@mkdir -p $(CHAIN_OBJ)
	@echo "verilating al_pcl_chain_tb into $(CHAIN_BIN)"
	@verilator $(CHAIN_VFLAGS) $(CHAIN_RTL) $(CHAIN_SV) $(CHAIN_CPP) > $(CHAIN_BUILD)/build.log 2>&1 || \
	  { grep -E -A4 '%Error|error:' $(CHAIN_BUILD)/build.log | head -60; exit 1; }

# One line per test, then the totals. A failed build fails every test.
pcl-chain-test:
	@rm -f $(CHAIN_BIN); $(MAKE) --no-print-directory -f $(CHAIN_DV)/chain.mk chain-build || true
	@mkdir -p $(CHAIN_LOGS); \
	pass=0; fail=0; \
	for t in $(CHAIN_TESTS); do \
	  log=$(CHAIN_LOGS)/$$t.log; \
	  start=$$(date +%s); \
	  if [ -x $(CHAIN_BIN) ]; then \
	    timeout $(CHAIN_TIMEOUT) $(CHAIN_BIN) +test=$$t +seed=$(SEED) +verilator+seed+$(SEED) \
	      +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  else \
	    echo "missing binary $(CHAIN_BIN)" > $$log; rc=127; \
	  fi; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t" $$log; then \
	    pass=$$((pass + 1)); printf '%-30s passed       %4ds\n' $$t $$secs; \
	  else \
	    fail=$$((fail + 1)); \
	    printf '%-30s FAILED (rc %d) %3ds  %s\n' $$t $$rc $$secs "$$(grep -m1 -E 'ERROR|FATAL|%Error|missing' $$log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

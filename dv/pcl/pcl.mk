# al_pcl model, testbench and tests, included from the top Makefile or run
# alone with make -f dv/pcl/pcl.mk pcl-test

PCL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PCL_DV := $(PCL_ROOT)/dv/pcl
PCL_BUILD := $(PCL_ROOT)/build/pcl_tb
PCL_OBJ := $(PCL_BUILD)/obj
PCL_BIN := $(PCL_BUILD)/pcl_tb
PCL_LOGS := $(PCL_BUILD)/logs
PCL_TESTS := $(PCL_DV)/tests.txt
PCL_JOBS ?= 2
PCL_TIMEOUT ?= 300
SEED ?= 7

PCL_MODEL := $(PCL_DV)/pcl_model.cpp $(PCL_DV)/pcl_host.cpp
PCL_HDRS := $(wildcard $(PCL_DV)/*.h)
PCL_TB_CPP := $(PCL_DV)/tb_pcl.cpp $(PCL_DV)/pcl_env.cpp $(PCL_DV)/pcl_tests.cpp $(PCL_MODEL)
PCL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra

# RTL from its file list, checkers when present, and the clock-enable probe.
# PCL_RTL_ROOT takes the RTL of another tree, such as a layout's.
PCL_RTL_ROOT ?= $(PCL_ROOT)
PCL_RTL = $(addprefix $(PCL_RTL_ROOT)/,$(shell cat $(PCL_RTL_ROOT)/rtl/pcl.f))
PCL_CHECKERS := $(sort $(wildcard $(PCL_ROOT)/dv/checkers/al_pcl_chk.sv) \
	$(wildcard $(PCL_ROOT)/dv/checkers/al_pcl_*_chk.sv))
PCL_PROBE := $(PCL_DV)/al_pcl_tb_probe.sv

# PCL_TRACE=1 builds with waveforms, written where PCL_TB_VCD points at run time
PCL_TRACE ?=
PCL_TRACE_FLAGS := $(if $(PCL_TRACE),--trace -CFLAGS -DPCL_TRACE)

PCL_VFLAGS := --cc --exe --build -j $(PCL_JOBS) --top-module al_pcl --prefix Vpcl $(PCL_TRACE_FLAGS) \
	--Mdir $(PCL_OBJ) -o $(PCL_BIN) \
	--assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	-I$(PCL_RTL_ROOT)/rtl/include \
	-CFLAGS "-O2 -std=c++17 -I$(PCL_DV)" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

.PHONY: pcl-model-selftest pcl-build pcl-test

pcl-model-selftest: $(PCL_BUILD)/pcl_selftest
	$(PCL_BUILD)/pcl_selftest

$(PCL_BUILD)/pcl_selftest: $(PCL_MODEL) $(PCL_HDRS) $(PCL_DV)/pcl_selftest.cpp
	@mkdir -p $(PCL_BUILD)
	$(CXX) $(PCL_CXXFLAGS) -o $@ $(PCL_MODEL) $(PCL_DV)/pcl_selftest.cpp

pcl-build:
	@test -f $(PCL_ROOT)/rtl/pcl.f || { echo "missing rtl/pcl.f"; exit 1; }
	@mkdir -p $(PCL_OBJ)
	@echo "verilating al_pcl into $(PCL_BIN)"
	@verilator $(PCL_VFLAGS) $(PCL_RTL) $(PCL_CHECKERS) $(PCL_PROBE) $(PCL_TB_CPP) > $(PCL_BUILD)/build.log 2>&1 || \
	  { grep -E -A4 '%Error|error:' $(PCL_BUILD)/build.log | head -60; exit 1; }

# The model self-test first, then one line per test and the totals. A failed build fails every test.
pcl-test:
	@rm -f $(PCL_BIN); $(MAKE) --no-print-directory -f $(PCL_DV)/pcl.mk pcl-build SEED=$(SEED) || true
	@mkdir -p $(PCL_LOGS); \
	pass=0; fail=0; \
	start=$$(date +%s); \
	if $(MAKE) --no-print-directory -f $(PCL_DV)/pcl.mk pcl-model-selftest > $(PCL_LOGS)/model_selftest.log 2>&1; then \
	  pass=$$((pass + 1)); printf '%-24s passed       %4ds\n' model_selftest $$(( $$(date +%s) - start )); \
	else \
	  fail=$$((fail + 1)); printf '%-24s FAILED       %4ds\n' model_selftest $$(( $$(date +%s) - start )); \
	fi; \
	for t in $$(sed -e 's/#.*//' $(PCL_TESTS) | awk 'NF { print $$1 }'); do \
	  log=$(PCL_LOGS)/$$t.log; \
	  start=$$(date +%s); \
	  if [ -x $(PCL_BIN) ]; then \
	    timeout $(PCL_TIMEOUT) $(PCL_BIN) +test=$$t +seed=$(SEED) +verilator+seed+$(SEED) \
	      +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  else \
	    echo "missing binary $(PCL_BIN)" > $$log; rc=127; \
	  fi; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t" $$log; then \
	    pass=$$((pass + 1)); printf '%-24s passed       %4ds\n' $$t $$secs; \
	  else \
	    fail=$$((fail + 1)); \
	    printf '%-24s FAILED (rc %d) %3ds  %s\n' $$t $$rc $$secs "$$(grep -m1 -E 'ERROR|FATAL|%Error|missing' $$log)"; \
	  fi; \
	  grep -h '^FIGURE ' $$log || true; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

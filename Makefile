# Alliston-IPsec build, lint and test entry points

SEED ?= 7
BUILD := build
TOP := al_top
INCLUDES := -Irtl/include
export TMPDIR ?= /tmp

RTL_LISTS := rtl/common.f rtl/enc.f rtl/gcm.f rtl/frg.f rtl/sad.f rtl/ras.f rtl/dec.f rtl/csr.f rtl/top.f

.PHONY: all lint elab test model synth clean

all: lint elab test

rtl/all.f: $(RTL_LISTS)
	cat $(RTL_LISTS) | awk '!seen[$$0]++' > $@

# Lint of the shipped build
lint: rtl/all.f
	verilator --lint-only -Wall $(INCLUDES) -f rtl/all.f --top-module $(TOP)
	slang -q $(INCLUDES) -f rtl/all.f --top $(TOP)

# Whole-design read by Yosys with latch, loop and driver checks
elab: rtl/all.f
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Every unit testbench and every top-level test, on one seed
test:
	dv/run_tests.sh $(SEED)

include dv/tb/tb.mk
include model/model.mk
include dv/model/model.mk

clean:
	rm -rf $(BUILD) rtl/all.f

# Full-size synthesis and static timing, outside CI
synth: rtl/all.f
	mkdir -p $(BUILD)/syn
	SYN_OUT=$(BUILD)/syn yosys -q -l $(BUILD)/syn/synth.log -c syn/synth.tcl
	SYN_OUT=$(BUILD)/syn sta -no_splash -exit syn/sta.tcl > $(BUILD)/syn/sta.log
	sh syn/report.sh $(BUILD)/syn

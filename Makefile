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
include dv/cov/cov.mk
include model/model.mk
include dv/model/model.mk
include dv/sim/sim.mk
include formal/formal.mk
include dv/mutants/mutants.mk

clean:
	rm -rf $(BUILD) rtl/all.f

# Full-size synthesis and static timing, outside CI
synth: rtl/all.f
	out=$(BUILD)/syn$${SYN_TOP:+_$$SYN_TOP}; mkdir -p $$out && \
	SYN_OUT=$$out yosys -q -l $$out/synth.log -c syn/synth.tcl && \
	SYN_OUT=$$out openroad -no_splash -exit syn/place.tcl > $$out/place.log 2>&1 && \
	sh syn/report.sh $$out

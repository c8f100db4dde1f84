# Alliston-IPsec build, lint and test entry points

SEED ?= 7
BUILD := build
TOP := al_top
INCLUDES := -Irtl/include
export TMPDIR ?= /tmp

RTL_LISTS := rtl/common.f rtl/enc.f rtl/gcm.f rtl/frg.f rtl/sad.f rtl/ras.f rtl/dec.f rtl/csr.f rtl/top.f

.PHONY: all lint elab test model synth ports pnr gate clean

all: lint elab test

rtl/all.f: $(RTL_LISTS)
	cat $(RTL_LISTS) | awk '!seen[$$0]++' > $@

# Lint of the shipped builds, the IPsec engine, al_kex and al_pcl
lint: rtl/all.f
	verilator --lint-only -Wall $(INCLUDES) -f rtl/all.f --top-module $(TOP)
	slang -q $(INCLUDES) -f rtl/all.f --top $(TOP)
	verilator --lint-only -Wall $(INCLUDES) -f rtl/kex.f --top-module al_kex
	slang -q $(INCLUDES) -f rtl/kex.f --top al_kex
	verilator --lint-only -Wall $(INCLUDES) -f rtl/pcl.f --top-module al_pcl
	slang -q $(INCLUDES) -f rtl/pcl.f --top al_pcl

# Whole-design read by Yosys with latch, loop and driver checks
elab: rtl/all.f
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	ELAB_TOP=al_kex ELAB_FILES=rtl/kex.f yosys -q -l $(BUILD)/elab/elab_kex.log -c syn/elab.tcl
	ELAB_TOP=al_pcl ELAB_FILES=rtl/pcl.f yosys -q -l $(BUILD)/elab/elab_pcl.log -c syn/elab.tcl

# Every unit testbench and every top-level test, on one seed
test:
	dv/run_tests.sh $(SEED)

include dv/tb/tb.mk
include dv/kex/kex.mk
include dv/pcl/pcl.mk
include dv/pcl/chain/chain.mk
include dv/cov/cov.mk
include model/model.mk
include dv/model/model.mk
include dv/sim/sim.mk
include formal/formal.mk
include dv/mutants/mutants.mk
include dv/gate/gate.mk
include syn/pnr/power.mk
include syn/pnr/kex_power.mk
include syn/pnr/pcl_power.mk

clean:
	rm -rf $(BUILD) rtl/all.f

# Synthesis of the whole block, or of one unit with SYN_TOP and SYN_FILES, and
# timing of the netlist before placement, outside CI. SYN_PLACE=1 also places
# it and times it again on the placement.
SYN_PLACE ?= 0
synth: rtl/all.f
	out=$(BUILD)/syn$${SYN_TOP:+_$$SYN_TOP}; mkdir -p $$out && \
	rm -f $$out/wall.txt $$out/timing.rpt $$out/placed.rpt $$out/placed_timing.rpt && \
	start=$$(date +%s) && \
	SYN_OUT=$$out yosys -q -l $$out/synth.log -c syn/synth.tcl && \
	{ SYN_OUT=$$out openroad -no_splash -exit syn/sta.tcl > $$out/sta.log 2>&1 || \
	  { tail -n 20 $$out/sta.log; exit 1; }; } && \
	{ [ "$(SYN_PLACE)" != 1 ] || SYN_OUT=$$out openroad -no_splash -exit syn/place.tcl > $$out/place.log 2>&1 || \
	  { tail -n 20 $$out/place.log; exit 1; }; } && \
	echo "wall_min $$(( ($$(date +%s) - start + 59) / 60 ))" > $$out/wall.txt && \
	sh syn/report.sh $$out

# Output ports reached from an input port through logic alone, of one unit
# with SYN_TOP and SYN_FILES, the check that make synth runs per unit
ports: rtl/all.f
	out=$(BUILD)/ports$${SYN_TOP:+_$$SYN_TOP}; mkdir -p $$out && \
	SYN_OUT=$$out yosys -q -l $$out/io_paths.log -c syn/io_paths.tcl && \
	cat $$out/io_paths.rpt

# Layout of one unit or of al_top with the stock OpenROAD flow, outside CI
PNR_TOP ?= al_top
PNR_FILES ?= rtl/all.f
PNR_CORES ?= 4
PNR_OUT = $(BUILD)/pnr_$(PNR_TOP)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	WORK_HOME=$(CURDIR)/$(PNR_OUT) NUM_CORES=$(PNR_CORES) \
	PNR_TOP=$(PNR_TOP) PNR_FILES=$(PNR_FILES) PNR_PARAMS='$(PNR_PARAMS)'

pnr: $(PNR_FILES)
	mkdir -p $(PNR_OUT)
	start=$$(date +%s); $(PNR_FLOW) > $(PNR_OUT)/flow.log 2>&1; status=$$?; \
	echo "wall_min $$(( ($$(date +%s) - start + 59) / 60 ))" > $(PNR_OUT)/wall.txt; \
	[ $$status -eq 0 ] || { tail -n 40 $(PNR_OUT)/flow.log; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/summary.tcl > $(PNR_OUT)/summary.log 2>&1
	sh syn/pnr_report.sh $(PNR_OUT)

# Power of the al_pcl layout idle and at full rate, from a gate-level replay, outside CI

PCL_PWR_LAYOUT ?= $(BUILD)/pnr_al_pcl
PCL_PWR_OUT ?= $(BUILD)/pcl_power
PCL_PWR_WINDOWS ?= idle full
PCL_PWR_SEED ?= 7
PCL_PWR_IDLE_CYCLES ?= 4000

# Sixteen periods of a 1,500-byte packet (188 beats)
PCL_PWR_FULL_CYCLES ?= 3008
PCL_PWR_INIT ?= 0
PCL_PWR_MIN_ANNOTATED ?= 95
PCL_PWR_LIBS := $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	$(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)
PCL_PWR_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
PCL_PWR_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
PCL_PWR_SRAM_CORES := $(notdir $(wildcard $(PCL_PWR_SRAM)/*_core_behavioral*.v))
PCL_PWR_RESULTS = $(PCL_PWR_LAYOUT)/results/ihp-sg13g2/al_pcl/base

# The repository the layout was made from, whose RTL the recording runs on
PCL_PWR_SRC ?= $(abspath $(PCL_PWR_LAYOUT)/../..)

# Stages and parasitics as in kex_power.mk
PCL_PWR_STAGE ?= 6_final
ifeq ($(PCL_PWR_STAGE),6_final)
PCL_PWR_FILES := odb v spef sdc
PCL_PWR_NETLIST = $(PCL_PWR_RESULTS)/6_final.v
PCL_PWR_PARASITICS = $(PCL_PWR_RESULTS)/6_final.spef
else
PCL_PWR_FILES := odb sdc
PCL_PWR_NETLIST = $(PCL_PWR_OUT)/$(PCL_PWR_STAGE).v
PCL_PWR_PARASITICS = $(if $(filter 3_% 4_% 5_%,$(PCL_PWR_STAGE)),placement,none)
endif

# Flops and the macros' output registers start at 0, because the datapath
# flops have no reset and a table not yet read drives unknown data into
# them; PCL_PWR_INIT=x starts both unknown
ifeq ($(PCL_PWR_INIT),x)
PCL_PWR_UDP = $(PCL_PWR_CELLS)/sg13g2_udp.v
PCL_PWR_CORES = $(addprefix $(PCL_PWR_SRAM)/,$(PCL_PWR_SRAM_CORES))
else
PCL_PWR_UDP = $(PCL_PWR_OUT)/sg13g2_udp_init$(PCL_PWR_INIT).v
PCL_PWR_CORES = $(addprefix $(PCL_PWR_OUT)/init$(PCL_PWR_INIT)_,$(PCL_PWR_SRAM_CORES))
endif
PCL_PWR_FLOPS = $(PCL_PWR_OUT)/sg13g2_stdcell_delay.v
PCL_PWR_VECTORS = $(PCL_PWR_OUT)/power.vec

.PHONY: pcl-pnr-power pcl-pwr-check

pcl-pnr-power: $(PCL_PWR_OUT)/whole.log $(foreach w,$(PCL_PWR_WINDOWS),$(PCL_PWR_OUT)/$(w).txt)
	@grep '^PASS replay' $(PCL_PWR_OUT)/whole.log
	sh syn/pnr/block_power_report.sh al_pcl $(PCL_PWR_OUT) "$(PCL_PWR_WINDOWS)" $(PCL_PWR_MIN_ANNOTATED) \
	  $(PCL_PWR_STAGE) $(PCL_PWR_LAYOUT)

pcl-pwr-check:
	@[ -n "$(PCL_PWR_WINDOWS)" ] || { echo "FAIL pcl-pnr-power: PCL_PWR_WINDOWS is empty"; exit 1; }
	@for w in $(PCL_PWR_WINDOWS); do case $$w in idle|full) ;; \
	  *) echo "FAIL pcl-pnr-power: unknown window $$w"; exit 1;; esac; done
	@[ -f $(PCL_PWR_SRC)/rtl/pcl.f ] || { echo "FAIL pcl-pnr-power: no $(PCL_PWR_SRC)/rtl/pcl.f"; exit 1; }
	@for f in $(PCL_PWR_FILES); do [ -f $(PCL_PWR_RESULTS)/$(PCL_PWR_STAGE).$$f ] || \
	  { echo "FAIL pcl-pnr-power: no $(PCL_PWR_RESULTS)/$(PCL_PWR_STAGE).$$f"; exit 1; }; done
	@[ -n "$(PCL_PWR_SRAM_CORES)" ] || { echo "FAIL pcl-pnr-power: no SRAM models in $(PCL_PWR_SRAM)"; exit 1; }
	rm -rf $(PCL_PWR_OUT)
	mkdir -p $(PCL_PWR_OUT)

$(PCL_PWR_OUT)/$(PCL_PWR_STAGE).v: pcl-pwr-check
	@BLOCK_PWR_LIBS="$(PCL_PWR_LIBS)" BLOCK_PWR_ODB=$(PCL_PWR_RESULTS)/$(PCL_PWR_STAGE).odb BLOCK_PWR_WRITE_NETLIST=$@ \
	  openroad -threads 1 -no_splash -exit syn/pnr/block_power.tcl > $(PCL_PWR_OUT)/netlist.log 2>&1 || \
	  { tail -n 20 $(PCL_PWR_OUT)/netlist.log; exit 1; }

$(PCL_PWR_OUT)/sg13g2_udp_init%.v: pcl-pwr-check
	awk -v v=$* -f dv/gate/flop_init.awk $(PCL_PWR_CELLS)/sg13g2_udp.v > $@

$(PCL_PWR_OUT)/init$(PCL_PWR_INIT)_%.v: pcl-pwr-check
	awk -v v=$(PCL_PWR_INIT) -f dv/gate/sram_init.awk $(PCL_PWR_SRAM)/$*.v > $@

$(PCL_PWR_FLOPS): pcl-pwr-check
	awk -v d=0.01 -f dv/gate/flop_delay.awk $(PCL_PWR_CELLS)/sg13g2_stdcell.v > $@

# The recording: the dv/pcl harness on the layout's RTL, test power
$(PCL_PWR_VECTORS): pcl-pwr-check
	@$(MAKE) --no-print-directory -f dv/pcl/pcl.mk pcl-build PCL_BUILD=$(abspath $(PCL_PWR_OUT))/tb \
	  PCL_RTL_ROOT=$(PCL_PWR_SRC)
	@$(PCL_PWR_OUT)/tb/pcl_tb +test=power +seed=$(PCL_PWR_SEED) +verilator+seed+$(PCL_PWR_SEED) \
	  +verilator+rand+reset+2 +idle_cycles=$(PCL_PWR_IDLE_CYCLES) +full_cycles=$(PCL_PWR_FULL_CYCLES) \
	  +vectors=$@ > $(PCL_PWR_OUT)/record.log 2>&1 || true
	@grep -q '^PASS power' $(PCL_PWR_OUT)/record.log || \
	  { rm -f $@; tail -n 20 $(PCL_PWR_OUT)/record.log; exit 1; }
	@grep '^power-window' $(PCL_PWR_OUT)/record.log

$(PCL_PWR_OUT)/gate.vvp: pcl-pwr-check $(PCL_PWR_NETLIST) $(PCL_PWR_UDP) $(PCL_PWR_FLOPS) $(PCL_PWR_CORES)
	@iverilog -g2012 -gno-specify $(INCLUDES) -s al_pcl_replay_tb -o $@ dv/gate/al_pcl_replay_tb.v \
	  $(PCL_PWR_NETLIST) $(PCL_PWR_FLOPS) $(PCL_PWR_UDP) -y $(PCL_PWR_SRAM) $(PCL_PWR_CORES) > $@.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $@.log | head -40; exit 1; }

# The whole recording on the netlist, drain and counter reads included
$(PCL_PWR_OUT)/whole.log: $(PCL_PWR_OUT)/gate.vvp $(PCL_PWR_VECTORS)
	@start=$$(date +%s); \
	vvp -n $(PCL_PWR_OUT)/gate.vvp +vectors=$(PCL_PWR_VECTORS) > $@.run 2>&1 || true; \
	grep -q '^PASS replay' $@.run || { grep -E '^(replay|FAIL)' $@.run | head -30; exit 1; }; \
	echo "wall whole netlist $$(( $$(date +%s) - start ))" >> $@.run; \
	mv $@.run $@

# One window: the netlist replays the recording up to the window's end with
# every output compared, writes a VCD of the window that must hold no
# unknown but the cells' timing-check notifiers, and OpenSTA reads it on
# the database
$(PCL_PWR_OUT)/%.txt: $(PCL_PWR_OUT)/gate.vvp $(PCL_PWR_VECTORS)
	@set -e; w=$*; d=$(PCL_PWR_OUT)/$$w; mkdir -p $$d; \
	range=$$(awk -v w=$$w '$$1 == "power-window" && $$2 == w { print $$3, $$4 }' $(PCL_PWR_OUT)/record.log); \
	[ -n "$$range" ] || { echo "FAIL pcl-pnr-power: no $$w window in the recording"; exit 1; }; \
	set -- $$range; \
	echo "pcl-pnr-power: $$w, $(PCL_PWR_STAGE) netlist, cycles $$1 to $$2"; \
	start=$$(date +%s); \
	vvp -n $(PCL_PWR_OUT)/gate.vvp +vectors=$(PCL_PWR_VECTORS) +vcd=$$d/$$w.vcd +vcd_from=$$1 +vcd_to=$$2 \
	  > $$d/gate.log 2>&1 || true; \
	grep -q '^PASS replay' $$d/gate.log || { grep -E '^(replay|FAIL)' $$d/gate.log | head -30; exit 1; }; \
	echo "wall $$w netlist $$(( $$(date +%s) - start ))" > $$d.steps; \
	echo "window $$w $$1 $$2" >> $$d.steps; \
	echo "check compared_cycles $$2" >> $$d.steps; \
	sed -n -e '/^\$$enddefinitions/q' -e 's/^\$$var reg 1 \([^ ]*\) notifier \$$end$$/x\1/p' \
	  $$d/$$w.vcd > $$d/notifiers; \
	if grep -E '^([xz]|b[01]*[xz])' $$d/$$w.vcd | grep -qvxF -f $$d/notifiers; then \
	  echo "FAIL pcl-pnr-power: $$w: unknown value in the VCD"; exit 1; fi; \
	start=$$(date +%s); \
	BLOCK_PWR_LIBS="$(PCL_PWR_LIBS)" BLOCK_PWR_ODB=$(PCL_PWR_RESULTS)/$(PCL_PWR_STAGE).odb \
	  BLOCK_PWR_SDC=$(PCL_PWR_RESULTS)/$(PCL_PWR_STAGE).sdc BLOCK_PWR_PARASITICS=$(PCL_PWR_PARASITICS) \
	  BLOCK_PWR_VCD=$$d/$$w.vcd BLOCK_PWR_SCOPE=al_pcl_replay_tb/u_dut BLOCK_PWR_OUT=$(PCL_PWR_OUT)/$$w \
	  openroad -threads 1 -no_splash -exit syn/pnr/block_power.tcl > $$d/sta.log 2>&1 || \
	  { tail -n 20 $$d/sta.log; exit 1; }; \
	echo "wall $$w sta $$(( $$(date +%s) - start ))" >> $$d.steps; \
	echo "pcl-pnr-power: $$w done, report_power in $(PCL_PWR_OUT)/$$w.rpt"

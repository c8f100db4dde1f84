# Power of the al_kex layout idle and busy, from a gate-level replay, outside CI

KEX_PWR_LAYOUT ?= $(BUILD)/pnr_al_kex
KEX_PWR_OUT ?= $(BUILD)/kex_power
KEX_PWR_WINDOWS ?= idle p256
KEX_PWR_IDLE_CYCLES ?= 4000

# Busy windows start in the second step of the scalar ladder and span four
# P256_KEYGEN ladder steps (2,103 cycles each on this revision), which keeps
# the target within about 20 minutes (see doc/layout.rst)
KEX_PWR_SKIP ?= 3000
KEX_PWR_BUSY_CYCLES ?= 8412
KEX_PWR_INIT ?= 0
KEX_PWR_MIN_ANNOTATED ?= 95
KEX_PWR_LIBS := $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	$(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)
KEX_PWR_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
KEX_PWR_RESULTS = $(KEX_PWR_LAYOUT)/results/ihp-sg13g2/al_kex/base

# The repository the layout was made from, whose RTL the netlist must match
KEX_PWR_SRC ?= $(abspath $(KEX_PWR_LAYOUT)/../..)

# The routed layout with its extracted parasitics; with KEX_PWR_STAGE=4_cts
# (or another placed stage) the platform's wire RC on the placement; before
# placement (1_synth, 2_floorplan) no wires at all. Stages other than
# 6_final have their netlist written from the database.
KEX_PWR_STAGE ?= 6_final
ifeq ($(KEX_PWR_STAGE),6_final)
KEX_PWR_FILES := odb v spef sdc
KEX_PWR_NETLIST = $(KEX_PWR_RESULTS)/6_final.v
KEX_PWR_PARASITICS = $(KEX_PWR_RESULTS)/6_final.spef
else
KEX_PWR_FILES := odb sdc
KEX_PWR_NETLIST = $(KEX_PWR_OUT)/$(KEX_PWR_STAGE).v
KEX_PWR_PARASITICS = $(if $(filter 3_% 4_% 5_%,$(KEX_PWR_STAGE)),placement,none)
endif

# Flops start at 0, since the datapath flops have no reset and in the idle
# window no command has loaded them; KEX_PWR_INIT=x starts them unknown
KEX_PWR_UDP = $(if $(filter x,$(KEX_PWR_INIT)),$(KEX_PWR_CELLS)/sg13g2_udp.v,$(KEX_PWR_OUT)/sg13g2_udp_init$(KEX_PWR_INIT).v)

# Flops switch 10 ps after their clock edge, since the clock tree has no delay
KEX_PWR_FLOPS = $(KEX_PWR_OUT)/sg13g2_stdcell_delay.v

kex_pwr_args_idle = +window=idle +skip=0 +cycles=$(KEX_PWR_IDLE_CYCLES)
kex_pwr_args_p256 = +window=p256 +skip=$(KEX_PWR_SKIP) +cycles=$(KEX_PWR_BUSY_CYCLES)
kex_pwr_args_x25519 = +window=x25519 +skip=$(KEX_PWR_SKIP) +cycles=$(KEX_PWR_BUSY_CYCLES)

KEX_PWR_ICARUS = iverilog -g2012 -gno-specify $(3) -s al_kex_power_tb -o $(1) \
	dv/gate/al_kex_power_tb.v dv/gate/al_kex_sram_2p.v $(2) > $(1).log 2>&1 || \
	{ grep -v 'sorry: ifnone' $(1).log | head -40; exit 1; }

.PHONY: kex-pnr-power kex-pwr-check

kex-pnr-power: $(foreach w,$(KEX_PWR_WINDOWS),$(KEX_PWR_OUT)/$(w).txt)
	sh syn/pnr/block_power_report.sh al_kex $(KEX_PWR_OUT) "$(KEX_PWR_WINDOWS)" $(KEX_PWR_MIN_ANNOTATED) \
	  $(KEX_PWR_STAGE) $(KEX_PWR_LAYOUT)

kex-pwr-check:
	@[ -n "$(KEX_PWR_WINDOWS)" ] || { echo "FAIL kex-pnr-power: KEX_PWR_WINDOWS is empty"; exit 1; }
	@for w in $(KEX_PWR_WINDOWS); do case $$w in idle|p256|x25519) ;; \
	  *) echo "FAIL kex-pnr-power: unknown window $$w"; exit 1;; esac; done
	@[ -f $(KEX_PWR_SRC)/rtl/kex.f ] || { echo "FAIL kex-pnr-power: no $(KEX_PWR_SRC)/rtl/kex.f"; exit 1; }
	@for f in $(KEX_PWR_FILES); do [ -f $(KEX_PWR_RESULTS)/$(KEX_PWR_STAGE).$$f ] || \
	  { echo "FAIL kex-pnr-power: no $(KEX_PWR_RESULTS)/$(KEX_PWR_STAGE).$$f"; exit 1; }; done
	rm -rf $(KEX_PWR_OUT)
	mkdir -p $(KEX_PWR_OUT)

$(KEX_PWR_OUT)/$(KEX_PWR_STAGE).v: kex-pwr-check
	@BLOCK_PWR_LIBS="$(KEX_PWR_LIBS)" BLOCK_PWR_ODB=$(KEX_PWR_RESULTS)/$(KEX_PWR_STAGE).odb BLOCK_PWR_WRITE_NETLIST=$@ \
	  openroad -threads 1 -no_splash -exit syn/pnr/block_power.tcl > $(KEX_PWR_OUT)/netlist.log 2>&1 || \
	  { tail -n 20 $(KEX_PWR_OUT)/netlist.log; exit 1; }

$(KEX_PWR_OUT)/sg13g2_udp_init%.v: kex-pwr-check
	awk -v v=$* -f dv/gate/flop_init.awk $(KEX_PWR_CELLS)/sg13g2_udp.v > $@

$(KEX_PWR_FLOPS): kex-pwr-check
	awk -v d=0.01 -f dv/gate/flop_delay.awk $(KEX_PWR_CELLS)/sg13g2_stdcell.v > $@

# The netlist, and the RTL with the same macro model and clock gate cell
$(KEX_PWR_OUT)/gate.vvp: kex-pwr-check $(KEX_PWR_NETLIST) $(KEX_PWR_UDP) $(KEX_PWR_FLOPS)
	@$(call KEX_PWR_ICARUS,$@,$(KEX_PWR_NETLIST) $(KEX_PWR_FLOPS) $(KEX_PWR_UDP),$(INCLUDES))

$(KEX_PWR_OUT)/rtl.vvp: kex-pwr-check
	@$(call KEX_PWR_ICARUS,$@,$(addprefix $(KEX_PWR_SRC)/,$(shell cat $(KEX_PWR_SRC)/rtl/kex.f)) \
	  $(KEX_PWR_CELLS)/sg13g2_stdcell.v $(KEX_PWR_CELLS)/sg13g2_udp.v,-DSYNTHESIS -I$(KEX_PWR_SRC)/rtl/include)

# One window: the RTL and the netlist run it, their RAM traces must match and
# hold no unknown, the VCD must hold no unknown but the cells' timing-check
# notifiers, and OpenSTA reads it on the database
$(KEX_PWR_OUT)/%.txt: $(KEX_PWR_OUT)/gate.vvp $(KEX_PWR_OUT)/rtl.vvp
	@set -e; w=$*; d=$(KEX_PWR_OUT)/$$w; mkdir -p $$d; \
	echo "kex-pnr-power: $$w, $(KEX_PWR_STAGE) netlist, $(kex_pwr_args_$*)"; \
	start=$$(date +%s); \
	vvp -n $(KEX_PWR_OUT)/rtl.vvp $(kex_pwr_args_$*) +trace=$$d/rtl.trace > $$d/rtl.log 2>&1 || true; \
	grep -q "^PASS power-tb $$w" $$d/rtl.log || { tail -n 20 $$d/rtl.log; exit 1; }; \
	echo "wall $$w rtl $$(( $$(date +%s) - start ))" > $$d.steps; \
	start=$$(date +%s); \
	vvp -n $(KEX_PWR_OUT)/gate.vvp $(kex_pwr_args_$*) +trace=$$d/gate.trace +vcd=$$d/$$w.vcd \
	  > $$d/gate.log 2>&1 || true; \
	grep -q "^PASS power-tb $$w" $$d/gate.log || { tail -n 20 $$d/gate.log; exit 1; }; \
	echo "wall $$w netlist $$(( $$(date +%s) - start ))" >> $$d.steps; \
	awk '/^power-window / { print "window", $$2, $$3, $$4 }' $$d/gate.log >> $$d.steps; \
	for t in rtl gate; do \
	  [ -s $$d/$$t.trace ] || { echo "FAIL kex-pnr-power: $$w: empty RAM trace of the $$t run"; exit 1; }; \
	  ! grep -q '[xz]' $$d/$$t.trace || \
	    { echo "FAIL kex-pnr-power: $$w: unknown RAM access in the $$t run"; exit 1; }; \
	  sort $$d/$$t.trace > $$d/$$t.sorted; \
	done; \
	cmp -s $$d/rtl.sorted $$d/gate.sorted || \
	  { echo "FAIL kex-pnr-power: $$w: RAM traces of the RTL and the netlist differ"; \
	    diff $$d/rtl.sorted $$d/gate.sorted | head -n 10; exit 1; }; \
	echo "check ram_accesses $$(wc -l < $$d/gate.sorted)" >> $$d.steps; \
	sed -n -e '/^\$$enddefinitions/q' -e 's/^\$$var reg 1 \([^ ]*\) notifier \$$end$$/x\1/p' \
	  $$d/$$w.vcd > $$d/notifiers; \
	if grep -E '^([xz]|b[01]*[xz])' $$d/$$w.vcd | grep -qvxF -f $$d/notifiers; then \
	  echo "FAIL kex-pnr-power: $$w: unknown value in the VCD"; exit 1; fi; \
	start=$$(date +%s); \
	BLOCK_PWR_LIBS="$(KEX_PWR_LIBS)" BLOCK_PWR_ODB=$(KEX_PWR_RESULTS)/$(KEX_PWR_STAGE).odb \
	  BLOCK_PWR_SDC=$(KEX_PWR_RESULTS)/$(KEX_PWR_STAGE).sdc BLOCK_PWR_PARASITICS=$(KEX_PWR_PARASITICS) \
	  BLOCK_PWR_VCD=$$d/$$w.vcd BLOCK_PWR_SCOPE=al_kex_power_tb/u_dut BLOCK_PWR_OUT=$(KEX_PWR_OUT)/$$w \
	  openroad -threads 1 -no_splash -exit syn/pnr/block_power.tcl > $$d/sta.log 2>&1 || \
	  { tail -n 20 $$d/sta.log; exit 1; }; \
	echo "wall $$w sta $$(( $$(date +%s) - start ))" >> $$d.steps; \
	echo "kex-pnr-power: $$w done, report_power in $(KEX_PWR_OUT)/$$w.rpt"

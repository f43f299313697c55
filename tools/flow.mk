# recipes for the in-house synthesis, simulation, layout and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_MACRO_LIBS := $(foreach m,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
MACRO_BOXES := $(foreach m,$(ASAP7_MACROS),--blackbox $(m))

# ECC=1 runs synthesis, layout, equivalence and the gate check on the ECC build, with results in folders
# of their own; a unit alone then takes the build's configuration, since most units default to the 32-bit one
ECC ?= 0
ifeq ($(ECC),1)
FLOW_SUFFIX := _ecc
SYNTH_F := $(RTL_MACRO_ECC_F)
SYNTH_SOURCES_F := $(RTL_ECC_F)
UNIT_PARAMETERS := CFG=eph_pkg::EphCfgBuild
else
FLOW_SUFFIX :=
SYNTH_F := $(RTL_MACRO_F)
SYNTH_SOURCES_F := $(RTL_F)
UNIT_PARAMETERS :=
endif
SYNTH_DIR := $(BUILD)/synth$(FLOW_SUFFIX)
GATE_DIR := $(BUILD)/gate$(FLOW_SUFFIX)
FOUR_STATE_TESTS ?= register_smoke worked_example full_capture random_traffic pd_entry_exit init_open_bank \
  eight_way_tie all_ones_ts rearm sr_entry_exit reset_midtraffic reset_in_sr reset_triggered reset_stopping \
  reset_done reset_in_pd

.PHONY: elab synth synth-units pnr pnr-report equiv equiv-routed gate test-4state

# elab: no latch, loop, undriven or multiply driven net in any build, with and without ECC
elab:
	@command -v $(GATESYN) > /dev/null || { echo "elab: $(GATESYN) not found"; exit 1; }
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches -f $(RTL_F) > $(BUILD)/elab/flops.log 2>&1 || { cat $(BUILD)/elab/flops.log; exit 1; }
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches $(MACRO_BOXES) -f $(RTL_MACRO_F) -f $(MACRO_MODELS_F) > $(BUILD)/elab/macros.log 2>&1 || { cat $(BUILD)/elab/macros.log; exit 1; }
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches -DEPH_ECC_BUILD -f $(RTL_F) > $(BUILD)/elab/ecc_flops.log 2>&1 || { cat $(BUILD)/elab/ecc_flops.log; exit 1; }
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches -DEPH_ECC_BUILD $(MACRO_BOXES) -f $(RTL_MACRO_F) -f $(MACRO_MODELS_F) > $(BUILD)/elab/ecc_macros.log 2>&1 || { cat $(BUILD)/elab/ecc_macros.log; exit 1; }
	@echo "elab: all four builds clean"

# synth: full-size design at the slow corner, then each unit alone
SYNTH_UNITS := eph_ingress eph_merger eph_trace_buffer eph_axi_port eph_write_queue eph_read_queue \
  eph_scheduler eph_refresh eph_power eph_init_seq eph_data_path eph_regs $(if $(FLOW_SUFFIX),eph_scrub eph_fill)
ASAP7_LEFS := $(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef \
  $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(ASAP7_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
SYNTH_ENV := SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_LEFS="$(ASAP7_LEFS)" \
  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" SYNTH_BOXES="$(ASAP7_MACROS)"
SYNTH_RUN = $(SYNTH_ENV) SYNTH_THREADS=$(2) SYNTH_PARAMETERS="$(4)" $(GATESYN) tools/synth.tcl $(1) $(3) \
  syn/eph_dmc.sdc $(SYNTH_F) $(MACRO_MODELS_F) > $(3)/synth.log 2>&1 || { tail -30 $(3)/synth.log; exit 1; }
SYNTH_DEPS := $(shell cat $(RTL_F) 2>/dev/null | grep -v '^[-+]') $(SYNTH_F) $(SYNTH_SOURCES_F) tools/synth.tcl \
  syn/eph_dmc.sdc

synth: $(SYNTH_DIR)/eph_dmc/eph_dmc.v synth-units

$(SYNTH_DIR)/eph_dmc/eph_dmc.v: $(SYNTH_DEPS)
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(@D)
	@echo "synth: eph_dmc"
	@$(call SYNTH_RUN,eph_dmc,$(JOBS),$(@D))
	@grep -hE "FLOW-04[06]" $(@D)/synth.log

synth-units: $(foreach u,$(SYNTH_UNITS),$(SYNTH_DIR)/$(u)/$(u).v)
	@for unit in $(SYNTH_UNITS); do printf "%-18s " $$unit; grep -h "\\[FLOW-040\\]" $(SYNTH_DIR)/$$unit/synth.log | sed 's/.*FLOW-040\] //'; done

# eph_power has no configuration
$(SYNTH_DIR)/eph_%.v: $(SYNTH_DEPS)
	mkdir -p $(@D)
	@echo "synth: $(notdir $(@D))"
	@$(call SYNTH_RUN,$(notdir $(@D)),$(JOBS),$(@D),$(if $(filter eph_power,$(notdir $(@D))),,$(UNIT_PARAMETERS)))

# pnr: each unit from its own netlist through the stock flow, one config and SDC for all
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_DIR = $(abspath $(BUILD)/pnr$(FLOW_SUFFIX))
# the stock flow makes some files as side effects of others, so it runs serially even under make -j
PNR_FLOW = $(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(JOBS) POST_FINAL_REPORT_TCL=$(CURDIR)/syn/corner_report.tcl

pnr: $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u).log)
	@failed=0; $(MAKE) --no-print-directory equiv-routed || failed=1; \
	$(MAKE) --no-print-directory pnr-report || failed=1; exit $$failed

# a unit's result folders are removed first, since the flow would rerun only some of its stages
.SECONDEXPANSION:
$(PNR_DIR)/%.log: $$(SYNTH_DIR)/$$*/$$*.v syn/config.mk syn/eph_dmc.sdc syn/corner_report.tcl
	@mkdir -p $(PNR_DIR)
	@rm -rf $(foreach d,logs results reports objects,$(PNR_DIR)/$(d)/asap7/$*) $@
	@echo "pnr: $*"
	@$(PNR_FLOW) DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(abspath $<) > $(PNR_DIR)/$*.run 2>&1 \
	  || { tail -5 $(PNR_DIR)/$*.run; exit 1; }
	@mv $(PNR_DIR)/$*.run $@

# worst setup (with recovery) and hold (with removal) slack over all clock groups per corner, router DRC
# count, unrouted nets and placed cells, failing on any miss
pnr-report:
	@printf "%-18s %9s %9s %9s %9s %6s %9s %8s\n" unit "WC setup" "WC hold" "BC setup" "BC hold" DRC unrouted cells
	@fail=0; for unit in $(PNR_UNITS); do \
	  reports=$(PNR_DIR)/reports/asap7/$$unit/base; logs=$(PNR_DIR)/logs/asap7/$$unit/base; \
	  drc=$$(grep -o '"detailedroute__route__drc_errors": [0-9]*' $$logs/5_2_route.json 2>/dev/null | grep -o '[0-9]*$$'); \
	  cells=$$(grep -o '"finish__design__instance__count__stdcell": [0-9]*' $$logs/6_report.json 2>/dev/null | grep -o '[0-9]*$$'); \
	  row=$$(awk '/^== /{kind = $$2 ($$3 ~ /max_delay|recovery/ ? " setup" : " hold")} \
	    /^[a-z_]+ +-?[0-9.]+$$/ {if (!(kind in slack) || $$2 + 0 < slack[kind] + 0) slack[kind] = $$2} /^unrouted/{open = $$3} \
	    END {printf "%s %s %s %s %s", slack["WC setup"], slack["WC hold"], slack["BC setup"], slack["BC hold"], open}' \
	    $$reports/6_corners.rpt 2>/dev/null); \
	  set -- $$row; printf "%-18s %9s %9s %9s %9s %6s %9s %8s\n" $$unit "$$1" "$$2" "$$3" "$$4" "$$drc" "$$5" "$$cells"; \
	  [ $$# -eq 5 ] || fail=1; case "$$1$$2$$3$$4" in *-*) fail=1;; esac; \
	  [ "$$drc" = 0 ] && [ "$$5" = 0 ] || fail=1; \
	done; exit $$fail

# equiv: synthesized netlists against the RTL; equiv-routed: the layouts' netlists
EQ_UNITS ?= $(SYNTH_UNITS) eph_dmc
# The top's clears come from its reset synchronizer, whose stages have no partner register in the
# reference. The pulse rule stays on there, with controls: plain, which admits clears from one
# synchronizer and clocks through buffers and clock gates alone.
EQ_RUN = EQCHECK=$(EQCHECK) EQCHECK_THREADS=$(JOBS) EQCHECK_KEYS="$$([ $(1) = eph_dmc ] && echo 'controls: plain')" tools/eqcheck_job.sh $(1) $(SYNTH_DIR)/$(1) $(2) $(BUILD)/eqcheck$(FLOW_SUFFIX)/$(1)/$(3) $(ASAP7_SLOW_LIBS) \
  $(ASAP7_MACRO_LIBS)

equiv: synth
	@set -o pipefail; fail=0; for unit in $(EQ_UNITS); do \
	  printf "%-18s synthesized: " $$unit; \
	  $(call EQ_RUN,$$unit,$(SYNTH_DIR)/$$unit/$$unit.v,synth) | grep -o "Verdict: [A-Z-]*" || fail=1; \
	done; exit $$fail

equiv-routed:
	@set -o pipefail; fail=0; for unit in $(PNR_UNITS); do \
	  printf "%-18s routed: " $$unit; \
	  netlist=$(PNR_DIR)/results/asap7/$$unit/base/6_final.v; \
	  test -f $$netlist || { echo "no layout"; fail=1; continue; }; \
	  cmp -s $(PNR_DIR)/results/asap7/$$unit/base/1_2_yosys.v $(SYNTH_DIR)/$$unit/$$unit.v \
	    || { echo "layout older than the synthesized netlist"; fail=1; continue; }; \
	  $(call EQ_RUN,$$unit,$$netlist,routed) | grep -o "Verdict: [A-Z-]*" || fail=1; \
	done; exit $$fail

# gate: the synthesized netlist from unknown state through reset and idle, then top-level tests on it
# behind a shell that takes the top's parameters, all in the four-state simulator; every test runs, and
# any failure fails the target
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# worked_example is not a test of the ECC build
ifeq ($(ECC),1)
GATE_TESTS ?= register_smoke full_capture ecc_host_corrected scrub_correct fill_zero
else
GATE_TESTS ?= register_smoke worked_example full_capture
endif
GATE_DV_FILES ?= $(if $(wildcard $(DV_F)),-f $(DV_F),dv/tb/eph_regs_pkg.sv dv/tb/eph_tb_pkg.sv \
  dv/model/eph_ref_pkg.sv $(filter-out %_pkg.sv,$(shell cat dv/tb/eph_tb.f)))
GATE_MODELS = -nospecify $(ASAP7_CELL_MODELS) -f $(MACRO_MODELS_F)
GATE_SIM = $(POPPY) sim $(GATE_MODELS) +incdir+dv/tests +define+EPH_GATE_NETLIST $(if $(FLOW_SUFFIX),+define+EPH_ECC_BUILD) \
  rtl/eph_pkg.sv rtl/eph_sched_pkg.sv

# the reset testbench declares the ports from the netlist's header, one input or output a line
$(GATE_DIR)/eph_gate_ports.svh: $(SYNTH_DIR)/eph_dmc/eph_dmc.v
	mkdir -p $(@D)
	awk '/^ *(input|output)/ { line = $$0; sub(/;.*/, "", line); n = split(line, word, " "); \
	  if (word[n] == "clk" || word[n] == "rst_n") next; \
	  width = (n == 3) ? word[2] " " : ""; \
	  if (word[1] == "input") printf "  logic %s%s = '"'"'0;\n", width, word[n]; else printf "  wire %s%s;\n", width, word[n] } \
	  /^ *wire/ { exit }' $< > $@

gate: $(SYNTH_DIR)/eph_dmc/eph_dmc.v $(GATE_DIR)/eph_gate_ports.svh
	@command -v $(POPPY) > /dev/null || { echo "gate: $(POPPY) not found"; exit 1; }
	@$(POPPY) sim $(GATE_MODELS) -I$(GATE_DIR) dv/gate/eph_gate_reset_tb.sv $< --top eph_gate_reset_tb \
	  > $(GATE_DIR)/reset.log 2>&1 && grep -q "^PASS" $(GATE_DIR)/reset.log && echo "gate reset: pass" \
	  || { echo "gate reset: FAIL"; tail -20 $(GATE_DIR)/reset.log; exit 1; }
	sed 's/^module eph_dmc(/module eph_dmc_gates(/' $< > $(GATE_DIR)/eph_dmc_gates.v
	@failed=0; for test in $(GATE_TESTS); do \
	  $(GATE_SIM) $(GATE_DIR)/eph_dmc_gates.v dv/gate/eph_dmc_gate_shell.sv $(GATE_DV_FILES) --top eph_tb --seed 1 \
	    +test=$$test > $(GATE_DIR)/$$test.log 2>&1 \
	    && grep -q "^PASS" $(GATE_DIR)/$$test.log && echo "gate $$test: pass" \
	    || { echo "gate $$test: FAIL"; tail -20 $(GATE_DIR)/$$test.log; failed=1; }; \
	done; exit $$failed

# four-state run of the top-level tests; every test runs, and any failure fails the target
test-4state:
	mkdir -p $(BUILD)/sim4
	@failed=0; for test in $(FOUR_STATE_TESTS); do \
	  $(POPPY) sim -f $(RTL_F) -f $(DV_F) --top eph_tb --seed 1 +test=$$test > $(BUILD)/sim4/$$test.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/sim4/$$test.log && echo "four-state $$test: pass" \
	    || { echo "four-state $$test: FAIL"; tail -20 $(BUILD)/sim4/$$test.log; failed=1; }; \
	done; exit $$failed

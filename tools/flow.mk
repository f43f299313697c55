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
FOUR_STATE_TESTS ?= smoke

.PHONY: elab synth synth-units test-4state

# elab: no latch, loop, undriven or multiply driven net in either build
elab:
	@for tool in $(GATESYN); do command -v $$tool > /dev/null || { echo "elab: $$tool not found"; exit 1; }; done
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches -f $(RTL_F) > $(BUILD)/elab/flops.log 2>&1 || { cat $(BUILD)/elab/flops.log; exit 1; }
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches $(MACRO_BOXES) -f $(RTL_MACRO_F) -f $(MACRO_MODELS_F) > $(BUILD)/elab/macros.log 2>&1 || { cat $(BUILD)/elab/macros.log; exit 1; }
	@echo "elab: both builds clean"

# synth: full-size design at the slow corner, then each unit alone
SYNTH_UNITS := eph_ingress eph_merger eph_trace_buffer eph_axi_port eph_write_queue eph_read_queue \
  eph_scheduler eph_refresh eph_init_seq eph_data_path eph_regs
ASAP7_LEFS := $(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef \
  $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(ASAP7_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
SYNTH_ENV := SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" SYNTH_LEFS="$(ASAP7_LEFS)" \
  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" SYNTH_BOXES="$(ASAP7_MACROS)"
SYNTH_RUN = $(SYNTH_ENV) SYNTH_THREADS=$(2) $(GATESYN) tools/synth.tcl $(1) $(3) syn/eph_dmc.sdc \
  $(RTL_MACRO_F) $(MACRO_MODELS_F) > $(3)/synth.log 2>&1 || { tail -30 $(3)/synth.log; exit 1; }

synth: $(BUILD)/synth/eph_dmc/eph_dmc.v synth-units

$(BUILD)/synth/eph_dmc/eph_dmc.v: $(shell cat $(RTL_F) 2>/dev/null | grep -v '^[-+]') tools/synth.tcl syn/eph_dmc.sdc
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(@D)
	$(call SYNTH_RUN,eph_dmc,$(JOBS),$(@D))
	@grep -hE "FLOW-04[06]" $(@D)/synth.log

synth-units: $(foreach u,$(SYNTH_UNITS),$(BUILD)/synth/$(u)/$(u).v)
	@for unit in $(SYNTH_UNITS); do printf "%-18s " $$unit; grep -h "FLOW-040" $(BUILD)/synth/$$unit/synth.log | sed 's/.*FLOW-040\] //'; done

$(BUILD)/synth/eph_%.v: $(shell cat $(RTL_F) 2>/dev/null | grep -v '^[-+]') tools/synth.tcl syn/eph_dmc.sdc
	mkdir -p $(@D)
	$(call SYNTH_RUN,$(notdir $(@D)),2,$(@D))

# four-state run of the top-level tests
test-4state:
	mkdir -p $(BUILD)/sim4
	@for test in $(FOUR_STATE_TESTS); do \
	  $(POPPY) sim -f $(RTL_F) -f $(DV_F) --top eph_tb --seed 1 +test=$$test > $(BUILD)/sim4/$$test.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/sim4/$$test.log && echo "four-state $$test: pass" \
	    || { echo "four-state $$test: FAIL"; tail -20 $(BUILD)/sim4/$$test.log; exit 1; }; \
	done

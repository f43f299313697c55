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

.PHONY: elab synth test-4state

# elab: no latch, loop, undriven or multiply driven net in either build
elab:
	@for tool in $(GATESYN); do command -v $$tool > /dev/null || { echo "elab: $$tool not found"; exit 1; }; done
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches -f $(RTL_F) > $(BUILD)/elab/flops.log 2>&1 || { cat $(BUILD)/elab/flops.log; exit 1; }
	$(GATESYN) lint --top eph_dmc --rules chip --no-latches $(MACRO_BOXES) -f $(RTL_MACRO_F) -f $(MACRO_MODELS_F) > $(BUILD)/elab/macros.log 2>&1 || { cat $(BUILD)/elab/macros.log; exit 1; }
	@echo "elab: both builds clean"

# synth: full-size design at the slow corner
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(BUILD)/synth
	$(GATESYN) --top eph_dmc $(foreach l,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),--lib $(l)) \
	  --sdc syn/eph_dmc.sdc --same-polarity --threads $(JOBS) $(MACRO_BOXES) \
	  --stat $(BUILD)/synth/cells.txt -o $(BUILD)/synth/eph_dmc.v \
	  -f $(RTL_MACRO_F) -f $(MACRO_MODELS_F) > $(BUILD)/synth/synth.log 2>&1 || { tail -30 $(BUILD)/synth/synth.log; exit 1; }
	grep -E "FLOW-04[0-2]" $(BUILD)/synth/synth.log

# four-state run of the top-level tests
test-4state:
	mkdir -p $(BUILD)/sim4
	@for test in $(FOUR_STATE_TESTS); do \
	  $(POPPY) sim -f $(RTL_F) -f $(DV_F) --top eph_tb --seed 1 +test=$$test > $(BUILD)/sim4/$$test.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/sim4/$$test.log && echo "four-state $$test: pass" \
	    || { echo "four-state $$test: FAIL"; tail -20 $(BUILD)/sim4/$$test.log; exit 1; }; \
	done

# unit testbenches of the merger, the scheduler, the timing engine, power and init, the ECC codec, the
# testbench's ECC models, the ECC error logs, the write data path, and scrub and fill

UNIT_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps -O2 -CFLAGS -O1 \
               --build-jobs $(JOBS) $(VLT_WAIVERS)

.PHONY: test-unit

# build and seeded runs of one testbench, given its target name, top module, file list and seed
# variable, in a build folder named as the target with _ for -
define SEEDED_UNIT
.PHONY: unit-$(1) test-unit-$(1)

unit-$(1):
	mkdir -p $$(BUILD)/unit/$(subst -,_,$(1))
	$$(VERILATOR) $$(UNIT_VFLAGS) --top-module $(2) -f $(3) \
	  -Mdir $$(BUILD)/unit/$(subst -,_,$(1))/obj -o ../$(2) > $$(BUILD)/unit/$(subst -,_,$(1))/build.log 2>&1 \
	  || { tail -30 $$(BUILD)/unit/$(subst -,_,$(1))/build.log; exit 1; }

test-unit-$(1): unit-$(1)
	@for seed in $$($(4)); do \
	  $$(BUILD)/unit/$(subst -,_,$(1))/$(2) +seed=$$$$seed $$(RUN_ARGS) > $$(BUILD)/unit/$(subst -,_,$(1))/seed$$$$seed.log 2>&1 \
	    && grep -q "^PASS" $$(BUILD)/unit/$(subst -,_,$(1))/seed$$$$seed.log \
	    && echo "$(2) seed $$$$seed: pass" \
	    || { tail -20 $$(BUILD)/unit/$(subst -,_,$(1))/seed$$$$seed.log; echo "$(2) seed $$$$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-$(1)
endef

MERGER_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,merger,tb_merger,dv/unit/merger/tb_merger.f,MERGER_SEEDS))

.PHONY: unit-scheduler test-unit-scheduler

unit-scheduler:
	mkdir -p $(BUILD)/unit/scheduler
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -O2 -CFLAGS -O1 --build-jobs $(JOBS) $(VLT_WAIVERS) \
	  --top-module tb_eph_scheduler -f dv/unit/scheduler/tb.f \
	  -Mdir $(BUILD)/unit/scheduler/obj -o ../tb_eph_scheduler > $(BUILD)/unit/scheduler/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/scheduler/build.log; exit 1; }

test-unit-scheduler: unit-scheduler
	@$(BUILD)/unit/scheduler/tb_eph_scheduler $(RUN_ARGS) > $(BUILD)/unit/scheduler/run.log 2>&1 \
	  && grep -q "^PASS" $(BUILD)/unit/scheduler/run.log && echo "tb_eph_scheduler: pass" \
	  || { tail -20 $(BUILD)/unit/scheduler/run.log; echo "tb_eph_scheduler: FAIL"; exit 1; }

test-unit: test-unit-scheduler

.PHONY: unit-scheduler-ecc test-unit-scheduler-ecc

# the same testbench on the ECC build, with the scrub read's cases
unit-scheduler-ecc:
	mkdir -p $(BUILD)/unit/scheduler_ecc
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -O2 -CFLAGS -O1 --build-jobs $(JOBS) $(VLT_WAIVERS) \
	  +define+EPH_ECC_BUILD --top-module tb_eph_scheduler -f dv/unit/scheduler/tb.f \
	  -Mdir $(BUILD)/unit/scheduler_ecc/obj -o ../tb_eph_scheduler > $(BUILD)/unit/scheduler_ecc/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/scheduler_ecc/build.log; exit 1; }

test-unit-scheduler-ecc: unit-scheduler-ecc
	@$(BUILD)/unit/scheduler_ecc/tb_eph_scheduler $(RUN_ARGS) > $(BUILD)/unit/scheduler_ecc/run.log 2>&1 \
	  && grep -q "^PASS" $(BUILD)/unit/scheduler_ecc/run.log && echo "tb_eph_scheduler (ECC build): pass" \
	  || { tail -20 $(BUILD)/unit/scheduler_ecc/run.log; echo "tb_eph_scheduler (ECC build): FAIL"; exit 1; }

test-unit: test-unit-scheduler-ecc

.PHONY: unit-timing test-unit-timing

unit-timing:
	mkdir -p $(BUILD)/unit/timing
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_timing -f dv/unit/timing/tb.f \
	  -Mdir $(BUILD)/unit/timing/obj -o ../tb_eph_timing > $(BUILD)/unit/timing/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/timing/build.log; exit 1; }

test-unit-timing: unit-timing
	@$(BUILD)/unit/timing/tb_eph_timing $(RUN_ARGS) > $(BUILD)/unit/timing/run.log 2>&1 \
	  && grep -q "^PASS" $(BUILD)/unit/timing/run.log && echo "tb_eph_timing: pass" \
	  || { tail -20 $(BUILD)/unit/timing/run.log; echo "tb_eph_timing: FAIL"; exit 1; }

test-unit: test-unit-timing

.PHONY: unit-timing-ranks test-unit-timing-ranks

# the same testbench on the two-rank geometry
unit-timing-ranks:
	mkdir -p $(BUILD)/unit/timing_ranks
	$(VERILATOR) $(UNIT_VFLAGS) +define+EPH_RANKS_BUILD --top-module tb_eph_timing -f dv/unit/timing/tb.f \
	  -Mdir $(BUILD)/unit/timing_ranks/obj -o ../tb_eph_timing > $(BUILD)/unit/timing_ranks/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/timing_ranks/build.log; exit 1; }

test-unit-timing-ranks: unit-timing-ranks
	@$(BUILD)/unit/timing_ranks/tb_eph_timing $(RUN_ARGS) > $(BUILD)/unit/timing_ranks/run.log 2>&1 \
	  && grep -q "^PASS" $(BUILD)/unit/timing_ranks/run.log && echo "tb_eph_timing (two ranks): pass" \
	  || { tail -20 $(BUILD)/unit/timing_ranks/run.log; echo "tb_eph_timing (two ranks): FAIL"; exit 1; }

test-unit: test-unit-timing-ranks

.PHONY: unit-power test-unit-power

# the power and refresh units together, and the init player with the update logic
POWER_BENCHES := tb_eph_power tb_eph_init_seq

unit-power:
	mkdir -p $(BUILD)/unit/power
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_power -f dv/unit/power/tb_power.f \
	  -Mdir $(BUILD)/unit/power/obj -o ../tb_eph_power > $(BUILD)/unit/power/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/power/build.log; exit 1; }
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_init_seq -f dv/unit/power/tb_init_seq.f \
	  -Mdir $(BUILD)/unit/power/init_obj -o ../tb_eph_init_seq > $(BUILD)/unit/power/init_build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/power/init_build.log; exit 1; }

test-unit-power: unit-power
	@for bench in $(POWER_BENCHES); do \
	  $(BUILD)/unit/power/$$bench $(RUN_ARGS) > $(BUILD)/unit/power/$$bench.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/power/$$bench.log && echo "$$bench: pass" \
	    || { tail -20 $(BUILD)/unit/power/$$bench.log; echo "$$bench: FAIL"; exit 1; }; \
	done

test-unit: test-unit-power

# the ECC encoder and decoder against a model of the code, with the proof's harness bound in
ECC_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,ecc,tb_eph_ecc,dv/unit/ecc/tb.f,ECC_SEEDS))

# the testbench's side of ECC: the reference code and the device and PHY models on 40-bit beats
ECC_MODEL_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,ecc-model,tb_eph_ecc_model,dv/unit/ecc_model/tb.f,ECC_MODEL_SEEDS))

# the error logs' take and clear, and the uncorrectable interrupt, at the register unit's ports
ECC_REGS_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,ecc-regs,tb_eph_ecc_regs,dv/unit/ecc_regs/tb.f,ECC_REGS_SEEDS))

# the write data path's merge, poison and injection against the reference code, beside the 32-bit build
WRITE_DATA_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,write-data,tb_eph_write_data,dv/unit/write_data/tb.f,WRITE_DATA_SEEDS))

.PHONY: unit-scrub test-unit-scrub

# the scrub unit's line rules and the fill unit, each against stand-ins of the queues
SCRUB_BENCHES := tb_eph_scrub tb_eph_fill
SCRUB_SEEDS ?= 1 2 3

unit-scrub:
	mkdir -p $(BUILD)/unit/scrub
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_scrub -f dv/unit/scrub/tb_scrub.f \
	  -Mdir $(BUILD)/unit/scrub/scrub_obj -o ../tb_eph_scrub > $(BUILD)/unit/scrub/scrub_build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/scrub/scrub_build.log; exit 1; }
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_fill -f dv/unit/scrub/tb_fill.f \
	  -Mdir $(BUILD)/unit/scrub/fill_obj -o ../tb_eph_fill > $(BUILD)/unit/scrub/fill_build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/scrub/fill_build.log; exit 1; }

test-unit-scrub: unit-scrub
	@for bench in $(SCRUB_BENCHES); do \
	  for seed in $(SCRUB_SEEDS); do \
	    $(BUILD)/unit/scrub/$$bench +seed=$$seed $(RUN_ARGS) > $(BUILD)/unit/scrub/$$bench.seed$$seed.log 2>&1 \
	      && grep -q "^PASS" $(BUILD)/unit/scrub/$$bench.seed$$seed.log \
	      && echo "$$bench seed $$seed: pass" \
	      || { tail -20 $(BUILD)/unit/scrub/$$bench.seed$$seed.log; echo "$$bench seed $$seed: FAIL"; exit 1; }; \
	  done; \
	done

test-unit: test-unit-scrub

# the command refusal rows and the init table's refused commands, at the control unit's ports
REGS_CONTROL_SEEDS ?= 1 2 3
$(eval $(call SEEDED_UNIT,regs-control,tb_eph_regs_control,dv/unit/regs/tb.f,REGS_CONTROL_SEEDS))

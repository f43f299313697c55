# unit testbenches of the merger, the scheduler, the timing engine, power and init, the ECC codec, the
# testbench's ECC models, the ECC error logs, the write data path, and scrub and fill

UNIT_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps -O2 -CFLAGS -O1 \
               --build-jobs $(JOBS) $(VLT_WAIVERS)
MERGER_SEEDS ?= 1 2 3

.PHONY: test-unit unit-merger test-unit-merger

unit-merger:
	mkdir -p $(BUILD)/unit/merger
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_merger -f dv/unit/merger/tb_merger.f \
	  -Mdir $(BUILD)/unit/merger/obj -o ../tb_merger > $(BUILD)/unit/merger/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/merger/build.log; exit 1; }

test-unit-merger: unit-merger
	@for seed in $(MERGER_SEEDS); do \
	  $(BUILD)/unit/merger/tb_merger +seed=$$seed $(RUN_ARGS) > $(BUILD)/unit/merger/seed$$seed.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/merger/seed$$seed.log \
	    && echo "tb_merger seed $$seed: pass" \
	    || { tail -20 $(BUILD)/unit/merger/seed$$seed.log; echo "tb_merger seed $$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-merger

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

.PHONY: unit-ecc test-unit-ecc

# the ECC encoder and decoder against a model of the code, with the proof's harness bound in
ECC_SEEDS ?= 1 2 3

unit-ecc:
	mkdir -p $(BUILD)/unit/ecc
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_ecc -f dv/unit/ecc/tb.f \
	  -Mdir $(BUILD)/unit/ecc/obj -o ../tb_eph_ecc > $(BUILD)/unit/ecc/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/ecc/build.log; exit 1; }

test-unit-ecc: unit-ecc
	@for seed in $(ECC_SEEDS); do \
	  $(BUILD)/unit/ecc/tb_eph_ecc +seed=$$seed $(RUN_ARGS) > $(BUILD)/unit/ecc/seed$$seed.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/ecc/seed$$seed.log \
	    && echo "tb_eph_ecc seed $$seed: pass" \
	    || { tail -20 $(BUILD)/unit/ecc/seed$$seed.log; echo "tb_eph_ecc seed $$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-ecc

.PHONY: unit-ecc-model test-unit-ecc-model

# the testbench's side of ECC: the reference code and the device and PHY models on 40-bit beats
ECC_MODEL_SEEDS ?= 1 2 3

unit-ecc-model:
	mkdir -p $(BUILD)/unit/ecc_model
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_ecc_model -f dv/unit/ecc_model/tb.f \
	  -Mdir $(BUILD)/unit/ecc_model/obj -o ../tb_eph_ecc_model > $(BUILD)/unit/ecc_model/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/ecc_model/build.log; exit 1; }

test-unit-ecc-model: unit-ecc-model
	@for seed in $(ECC_MODEL_SEEDS); do \
	  $(BUILD)/unit/ecc_model/tb_eph_ecc_model +seed=$$seed > $(BUILD)/unit/ecc_model/seed$$seed.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/ecc_model/seed$$seed.log \
	    && echo "tb_eph_ecc_model seed $$seed: pass" \
	    || { tail -20 $(BUILD)/unit/ecc_model/seed$$seed.log; echo "tb_eph_ecc_model seed $$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-ecc-model

.PHONY: unit-ecc-regs test-unit-ecc-regs

# the error logs' take and clear, and the uncorrectable interrupt, at the register unit's ports
ECC_REGS_SEEDS ?= 1 2 3

unit-ecc-regs:
	mkdir -p $(BUILD)/unit/ecc_regs
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_ecc_regs -f dv/unit/ecc_regs/tb.f \
	  -Mdir $(BUILD)/unit/ecc_regs/obj -o ../tb_eph_ecc_regs > $(BUILD)/unit/ecc_regs/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/ecc_regs/build.log; exit 1; }

test-unit-ecc-regs: unit-ecc-regs
	@for seed in $(ECC_REGS_SEEDS); do \
	  $(BUILD)/unit/ecc_regs/tb_eph_ecc_regs +seed=$$seed $(RUN_ARGS) > $(BUILD)/unit/ecc_regs/seed$$seed.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/ecc_regs/seed$$seed.log \
	    && echo "tb_eph_ecc_regs seed $$seed: pass" \
	    || { tail -20 $(BUILD)/unit/ecc_regs/seed$$seed.log; echo "tb_eph_ecc_regs seed $$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-ecc-regs

.PHONY: unit-write-data test-unit-write-data

# the write data path's merge, poison and injection against the reference code, beside the 32-bit build
WRITE_DATA_SEEDS ?= 1 2 3

unit-write-data:
	mkdir -p $(BUILD)/unit/write_data
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_eph_write_data -f dv/unit/write_data/tb.f \
	  -Mdir $(BUILD)/unit/write_data/obj -o ../tb_eph_write_data > $(BUILD)/unit/write_data/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/write_data/build.log; exit 1; }

test-unit-write-data: unit-write-data
	@for seed in $(WRITE_DATA_SEEDS); do \
	  $(BUILD)/unit/write_data/tb_eph_write_data +seed=$$seed $(RUN_ARGS) > $(BUILD)/unit/write_data/seed$$seed.log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/unit/write_data/seed$$seed.log \
	    && echo "tb_eph_write_data seed $$seed: pass" \
	    || { tail -20 $(BUILD)/unit/write_data/seed$$seed.log; echo "tb_eph_write_data seed $$seed: FAIL"; exit 1; }; \
	done

test-unit: test-unit-write-data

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

include tools/tools.mk

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
UNIT_LISTS := $(sort $(wildcard dv/unit/*/tests.list))
TOP_LISTS := $(wildcard dv/tb/tests.list dv/formal_sim/tests.list)
# top-level lines first, so that the short unit tests fill the cores at the end
TEST_LISTS ?= $(TOP_LISTS) $(UNIT_LISTS)
CI_STEPS := lint test elab formal mutants coverage

VERILATOR_LINT := verilator --lint-only -Wall --top-module hfps_top rtl/hfps.vlt
SLANG_LINT := slang --top hfps_top -Werror

.PHONY: ci lint lint-default lint-16k test test-model elab mutants coverage formal synth synth-16k gate pnr eqcheck model long perf clean

# each step in turn with its wall and processor time, stopping at the first failure
ci:
	@for step in $(CI_STEPS); do \
	  bash -c 'TIMEFORMAT="$$0 took %0R s, processor time %0U s user and %0S s system"; time $(MAKE) --no-print-directory $$0' \
	    $$step || exit 1; \
	done

lint: lint-default lint-16k

lint-default:
	$(VERILATOR_LINT) -f dv/macros.f -f rtl/hfps.f
	$(SLANG_LINT) -f dv/macros.f -f rtl/hfps.f

lint-16k:
	$(VERILATOR_LINT) -DHFPS_CFG_16K -f dv/macros.f -f rtl/hfps.f
	$(SLANG_LINT) -DHFPS_CFG_16K -f dv/macros.f -f rtl/hfps.f

test: test-model
	SIM_SCRIPT=$(SIM_SCRIPT) BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) dv/run_tests.sh $(TEST_LISTS)

test-model:
	python3 dv/model/test_ckdtree.py

long:
	SIM_SCRIPT=$(SIM_SCRIPT) BUILD_DIR=$(BUILD_DIR)/long JOBS=$(JOBS) TEST_TIMEOUT=14400 dv/run_tests.sh dv/tb/long.list

perf:
	SIM_SCRIPT=$(SIM_SCRIPT) BUILD_DIR=$(BUILD_DIR)/perf JOBS=$(JOBS) TEST_TIMEOUT=14400 dv/run_tests.sh dv/tb/perf.list

elab:
	$(ELAB_SCRIPT) $(BUILD_DIR)/elab rtl/hfps.f hfps_top

mutants:
	python3 dv/mutants/mutate.py run --sim $(SIM_SCRIPT) --build $(BUILD_DIR)/mutants --jobs $(JOBS)

formal:
	formal/run.sh $(BUILD_DIR)/formal

coverage:
	python3 dv/coverage/run.py --out $(BUILD_DIR)/coverage --jobs $(JOBS)

UNITS := hfps_clocks hfps_regs hfps_pwr hfps_mport hfps_ingest hfps_build hfps_cube hfps_pcache hfps_dist hfps_max hfps_topk hfps_seq hfps_out

synth:
	$(SYNTH_SCRIPT) $(BUILD_DIR)/synth/default default hfps_top $(UNITS)

synth-16k:
	$(SYNTH_SCRIPT) $(BUILD_DIR)/synth/16k 16k hfps_top $(UNITS)

# the full-size netlist of make synth, rebuilt into the simulator on every run
gate:
	GATE_SIM_SCRIPT=$(GATE_SIM_SCRIPT) dv/gate/run.sh $(BUILD_DIR)/gate $(BUILD_DIR)/synth/default/hfps_top/hfps_top.v

pnr:
	$(PNR_SCRIPT) $(BUILD_DIR)/pnr 16k $(UNITS)

eqcheck:
	@status=0; for top in $(UNITS); do \
	  $(EQ_SCRIPT) $(BUILD_DIR)/eqcheck/$$top 16k $$top $(BUILD_DIR)/pnr/$$top/results/asap7/$$top/base/6_final.v \
	    $(BUILD_DIR)/pnr/synth/$$top/stages $(BUILD_DIR)/pnr/synth/files.f || status=1; \
	done; exit $$status

model:
	model/run.sh $(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR) obj_dir

# Ruwenzori-SF build and test entry points. Tool commands live in tools/tools.mk.

BUILD ?= build
PYTHON ?= python3
BUILDS := full layout formal
JOBS ?= $(shell nproc)

include tools/tools.mk

LINT_LISTS = -F rtl/rwz_$(1).f -F rtl/rwz_sim.f -F rtl/rwz_chk.f

.PHONY: ci lint lint-verilator lint-slang test test-top test-unit test-alt mutants elab model tool-versions clean

ci: lint elab test test-alt mutants

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint (Verilator) $$b"; \
	  verilator --lint-only -Wall --timing rtl/lint/waivers.vlt $(call LINT_LISTS,$$b) \
	    --top-module rwz_top || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint (slang) $$b"; \
	  slang --quiet -Werror --top rwz_top $(call LINT_LISTS,$$b) || exit 1; \
	done

# ELAB
elab:
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(call ELAB_CMD,$$b) > $(BUILD)/elab_$$b.log 2>&1; rc=$$?; \
	  grep -E "ERROR|Warning" $(BUILD)/elab_$$b.log | head -n 40; \
	  if [ $$rc -ne 0 ] || grep -q "ERROR" $(BUILD)/elab_$$b.log; then \
	    echo "elab $$b failed"; exit 1; fi; \
	done

$(BUILD):
	mkdir -p $(BUILD)

elab: | $(BUILD)

# TESTS
test: test-unit test-top

test-top: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv --jobs $(JOBS)

# Unit testbenches run side by side, each in its own build folder.
UNIT_TESTS := unit-env unit-sf-pipe unit-trk unit-mem unit-regs unit-byp unit-rcfg unit-ingress
UNIT_JOBS ?= 4
UNIT_DIR = $(abspath $(BUILD))/unit

.PHONY: $(UNIT_TESTS)

test-unit: | $(BUILD)
	$(MAKE) --no-print-directory --output-sync=target -j$(UNIT_JOBS) $(UNIT_TESTS)

unit-env:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/env/tests

unit-sf-pipe:
	$(PYTHON) dv/unit/sf_pipe/run_sf_pipe.py --build layout --out $(UNIT_DIR)/sf_pipe

unit-trk:
	cd dv/unit/trk && RWZ_CFG=formal RWZ_BUILD_DIR=$(UNIT_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_rwz_trk.py

unit-mem:
	cd dv/unit/mem && RWZ_BUILD_DIR=$(UNIT_DIR)/mem $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-regs:
	cd dv/unit/regs && RWZ_BUILD_DIR=$(UNIT_DIR)/regs $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-byp:
	cd dv/unit/byp && RWZ_BUILD_DIR=$(UNIT_DIR)/byp $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-rcfg:
	$(PYTHON) dv/unit/rcfg/run_rcfg.py --build layout --out $(UNIT_DIR)/rcfg

unit-ingress:
	cd dv/unit/ingress && RWZ_BUILD_DIR=$(UNIT_DIR)/ingress $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

# The second simulator runs the directed modules; the long random and target tests stay on Verilator.
ALT_TESTS ?= test_table test_crossing test_sets test_errors test_reset test_model test_fairness

test-alt: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv_alt --jobs $(JOBS) --simulator alt \
	  --alt-cmd $(ALT_SIM_COCOTB) $(ALT_TESTS)

# SEED SWEEP, outside CI
SEEDS ?= 30
SEED_TESTS ?=
SEED_LIMITS ?=
SEED_OPTIONS ?=

.PHONY: seeds
seeds: | $(BUILD)
	$(PYTHON) dv/tests/seeds.py --build-dir $(BUILD)/dv --jobs $(JOBS) --seeds $(SEEDS) \
	  $(if $(SEED_LIMITS),--limit $(SEED_LIMITS)) $(SEED_OPTIONS) $(SEED_TESTS)

# MUTANTS
mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD)/mutants --jobs $(JOBS)

# SYNTHESIS
SYNTH_BUILD ?= full

.PHONY: synth
synth: | $(BUILD)
	mkdir -p $(BUILD)/synth
	$(call SYNTH_CMD,$(SYNTH_BUILD),$(BUILD)/synth)

# PROTOCOL MODELS, outside CI
model:
	$(MAKE) -f model/Makefile.inc BUILD=$(BUILD)

tool-versions:
	@$(TOOL_VERSIONS_CMD)

clean:
	rm -rf $(BUILD)

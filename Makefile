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

test-unit: | $(BUILD)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/env/tests
	$(PYTHON) dv/unit/sf_pipe/run_sf_pipe.py --build layout --out $(abspath $(BUILD))/unit/sf_pipe
	cd dv/unit/trk && RWZ_CFG=formal RWZ_BUILD_DIR=$(abspath $(BUILD))/unit $(PYTHON) -m pytest -q -p no:cacheprovider test_rwz_trk.py
	cd dv/unit/mem && RWZ_BUILD_DIR=$(abspath $(BUILD))/unit/mem $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py
	cd dv/unit/regs && RWZ_BUILD_DIR=$(abspath $(BUILD))/unit/regs $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py
	cd dv/unit/byp && RWZ_BUILD_DIR=$(abspath $(BUILD))/unit/byp $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py
	$(PYTHON) dv/unit/rcfg/run_rcfg.py --build layout --out $(abspath $(BUILD))/unit/rcfg
	cd dv/unit/ingress && RWZ_BUILD_DIR=$(abspath $(BUILD))/unit/ingress $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

# The second simulator runs the directed modules; the long random and target tests stay on Verilator.
ALT_TESTS ?= test_table test_crossing test_sets test_errors test_reset test_model test_fairness

test-alt: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv_alt --jobs $(JOBS) --simulator alt \
	  --alt-cmd $(ALT_SIM_COCOTB) $(ALT_TESTS)

# MUTANTS
mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD)/mutants --jobs 4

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

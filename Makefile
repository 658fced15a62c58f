BUILD ?= build
PYTHON ?= python3
BUILDS := full layout formal
JOBS ?= $(shell nproc)

include tools/tools.mk

LINT_LISTS = -F rtl/rwz_$(1).f -F rtl/rwz_sim.f -F rtl/rwz_chk.f

.PHONY: ci lint lint-verilator lint-slang lint-units test test-top test-top-build test-unit test-alt coverage \
  coverage-report formal formal-quiesce mutants mutants-equiv elab model tool-versions clean

# CI
# The parts of make ci run side by side under one jobserver of $(JOBS) slots, which the test and mutant
# runners take one test at a time. Each part logs to its own file in $(CI_DIR), and the run ends with a
# table of each part's result and time. It fails when any part fails.
CI_PARTS = test-top-build lint elab test-unit formal test-top test-alt mutants coverage-report
CI_DIR = $(abspath $(BUILD))/ci
CI_RUN = $(addprefix ci-,$(CI_PARTS))

ci: | $(BUILD)
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@echo "$$(date +%T) make ci on $(JOBS) jobs, part logs in $(CI_DIR)"
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -j$(JOBS) $(CI_RUN); \
	  echo; printf '%-16s %-7s %7s %7s\n' part result seconds "CPU s"; failed=0; \
	  for part in $(CI_PARTS); do \
	    set -- $$(cat $(CI_DIR)/$$part.status 2>/dev/null || echo none 0 0); \
	    if [ "$$1" = 0 ]; then result=passed; else result=FAILED; failed=1; fi; \
	    printf '%-16s %-7s %7s %7s\n' $$part $$result $$2 $$3; \
	  done; \
	  for part in $(CI_PARTS); do \
	    if [ "$$(cut -d' ' -f1 $(CI_DIR)/$$part.status 2>/dev/null)" != 0 ]; then \
	      echo; echo "last lines of $(CI_DIR)/$$part.log"; tail -n 20 $(CI_DIR)/$$part.log; fi; \
	  done; \
	  echo; echo "$$(date +%T) make ci $$([ $$failed = 0 ] && echo passed || echo FAILED) in $$(( $$(date +%s) - start )) s"; \
	  exit $$failed

# A part's recipe always succeeds, so that a failing part stops no other one. Its result is kept in
# $(CI_DIR)/PART.status as the exit code, the seconds it took and the CPU seconds of all its processes.
# The second simulator and the mutants run at a lower priority, so that the top-level build and tests,
# which the coverage report waits for, take the cores first.
CI_LOW_PRIORITY = test-alt mutants

ci-%: SHELL := /bin/bash
ci-%: | $(BUILD)
	@echo "$$(date +%T) $* started"
	@TIMEFORMAT='%0R %0U %0S'; \
	  { time $(if $(filter $*,$(CI_LOW_PRIORITY)),nice -n 5) $(MAKE) --no-print-directory $* \
	    > $(CI_DIR)/$*.log 2>&1; } 2> $(CI_DIR)/$*.time; rc=$$?; \
	  read seconds user system < $(CI_DIR)/$*.time; \
	  echo "$$rc $$seconds $$((user + system))" > $(CI_DIR)/$*.status; \
	  echo "$$(date +%T) $* $$([ $$rc = 0 ] && echo passed || echo FAILED) in $$seconds s"

# Only the top-level tests wait for the top-level build. The second simulator and the mutants compile
# their own designs, so they start at once and take the cores that the build leaves idle.
ci-test-top: $(filter ci-test-top-build,$(CI_RUN))
ci-coverage-report: $(filter ci-test-unit ci-test-top,$(CI_RUN))

# LINT
# Unit tops that are not yet under rwz_top are linted on their own, on every build. Parameters of a top
# follow its name, joined by colons (rwz_ram_1p:DEPTH=16:WIDTH=40).
LINT_UNITS ?= rwz_llc_tag_array rwz_llc_replace rwz_llc_plru_touch rwz_ram_1p rwz_ram_1p:DEPTH=4096:WIDTH=64 \
  rwz_ram_1p:DEPTH=16:WIDTH=40 rwz_ram_1p:DEPTH=4096:WIDTH=64:READ_LATENCY=2 \
  rwz_ram_1p:DEPTH=16:WIDTH=40:READ_LATENCY=2 rwz_llc_data

lint: lint-verilator lint-slang lint-units

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "lint (Verilator) $*"
	@verilator --lint-only -Wall --timing rtl/lint/waivers.vlt $(call LINT_LISTS,$*) --top-module rwz_top

lint-slang-%:
	@echo "lint (slang) $*"
	@slang --quiet -Werror --top rwz_top $(call LINT_LISTS,$*)

lint-units: $(addprefix lint-units-,$(BUILDS))

lint-units-%:
	@for unit in $(LINT_UNITS); do \
	  top=$${unit%%:*}; params=; \
	  for param in $$(echo $$unit | tr ':' ' ' | cut -s -d' ' -f2-); do params="$$params -G$$param"; done; \
	  echo "lint (Verilator, slang) $* $$unit"; \
	  verilator --lint-only -Wall --timing rtl/lint/waivers.vlt rtl/lint/units.vlt $(call LINT_LISTS,$*) \
	    --top-module $$top $$params || exit 1; \
	  slang --quiet -Werror --top $$top $(call LINT_LISTS,$*) $$params || exit 1; \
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

# Every Verilator build compiles the simulator's runtime files again, and a mutant's copy of a unit
# compiles again every module that it leaves alone. A compiler cache in the build folder serves those
# from the first build that made them, for the top level, the unit testbenches and the mutants alike.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR := $(abspath $(BUILD))/ccache
endif

# The top level runs its longest tests first, by the times recorded in dv/tests/durations.tsv.
test-top: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv --jobs $(JOBS) --coverage

# The build compiles with jobs of its own rather than the jobserver's, because every top-level test waits
# for it and it should not queue for slots behind the parts that run beside it.
test-top-build: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv --jobs $(JOBS) --build-jobs $(JOBS) --coverage --build-only

# Unit testbenches run side by side, each in its own build folder, the longest first. Under make -jN they
# take their slots from its jobserver, otherwise UNIT_JOBS run at once.
UNIT_TESTS := unit-trk unit-rsp-router unit-mem unit-sf-pipe unit-ingress unit-rcfg unit-byp unit-snp-eng \
  unit-regs unit-llc unit-llc-data unit-llc-decide unit-env
UNIT_JOBS ?= 4
UNIT_DIR = $(abspath $(BUILD))/unit

.PHONY: $(UNIT_TESTS)

test-unit: export RWZ_COVERAGE = 1
test-unit: | $(BUILD)
	$(MAKE) --no-print-directory --output-sync=target $(if $(filter --jobserver%,$(MAKEFLAGS)),,-j$(UNIT_JOBS)) \
	  $(UNIT_TESTS)

# the L1 models, reference model and invariants against a small home node in Python
unit-env:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/env/tests

unit-sf-pipe:
	$(PYTHON) dv/unit/sf_pipe/run_sf_pipe.py --build layout --out $(UNIT_DIR)/sf_pipe

unit-trk:
	cd dv/unit/trk && RWZ_CFG=formal RWZ_BUILD_DIR=$(UNIT_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_rwz_trk.py

unit-mem:
	cd dv/unit/mem && RWZ_BUILD_DIR=$(UNIT_DIR)/mem $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-llc-data:
	cd dv/unit/llc_data && RWZ_BUILD_DIR=$(UNIT_DIR)/llc_data $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

# The coverage report reads no data of the decision testbench, so it builds without coverage.
unit-llc-decide: export RWZ_COVERAGE = 0
unit-llc-decide:
	cd dv/unit/llc_decide && RWZ_BUILD_DIR=$(UNIT_DIR)/llc_decide $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-regs:
	cd dv/unit/regs && RWZ_BUILD_DIR=$(UNIT_DIR)/regs $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-llc:
	cd dv/unit/llc && RWZ_BUILD_DIR=$(UNIT_DIR)/llc $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-byp:
	cd dv/unit/byp && RWZ_BUILD_DIR=$(UNIT_DIR)/byp $(PYTHON) -m pytest -q -p no:cacheprovider test_runner.py

unit-rcfg:
	$(PYTHON) dv/unit/rcfg/run_rcfg.py --build layout --out $(UNIT_DIR)/rcfg

# The ingress runner holds three unit tops, which run as three targets.
unit-ingress unit-rsp-router unit-snp-eng: unit-%:
	cd dv/unit/ingress && RWZ_BUILD_DIR=$(UNIT_DIR)/ingress $(PYTHON) -m pytest -q -p no:cacheprovider \
	  test_runner.py -k rwz_$(subst -,_,$*)

# The second simulator runs the directed modules; the long random and target tests stay on Verilator.
# test_random_seed_1 runs here too, because the top-level mutants run it on this simulator.
ALT_TESTS ?= test_table test_crossing test_sets test_errors test_reset test_model test_fairness test_relcomp \
  test_registers test_firmware test_review test_bypass_burst_types test_bypass_decerr \
  test_bypass_outstanding_order test_bypass_coherent_order test_bypass_window_change_in_flight \
  test_bypass_memory_error test_random_seed_1 test_arbiter test_spec_narrow_read_lanes \
  test_llc_outcomes test_llc_meetings test_llc_review test_llc_ecc test_llc_buffers test_llc_reset \
  test_llc_hit_latency test_llc_read_miss_latency

test-alt: | $(BUILD)
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD)/dv_alt --jobs $(JOBS) --simulator alt \
	  --alt-cmd $(ALT_SIM_COCOTB) $(ALT_TESTS)

# COVERAGE
# The data comes from the Verilator runs of make test, so the suite runs once for both.
COVERAGE_DIR = $(abspath $(BUILD))/coverage
UNIT_COVERAGE = $(addprefix $(UNIT_DIR)/,sf_pipe/layout/coverage.dat trk_formal/coverage.dat \
  mem/coverage.dat regs/coverage.dat byp/coverage.dat rcfg/layout/coverage.dat \
  ingress/rwz_ingress/coverage.dat ingress/rwz_rsp_router/coverage.dat ingress/rwz_snp_eng/coverage.dat \
  llc/coverage.dat llc_data/formal/coverage.dat)

coverage: test
	$(MAKE) --no-print-directory coverage-report

coverage-report: | $(BUILD)
	$(PYTHON) dv/coverage/report.py --out $(COVERAGE_DIR) --lists $(BUILD)/dv/coverage.list \
	  --data $(UNIT_COVERAGE)

# FORMAL
# Each proof is a task of a SymbiYosys file in formal/. Any result but PASS fails the target.
# The longest tasks start first.
FORMAL_TASKS ?= snp:prove trk:safety_bmc trk:safety llc_decide:prove snp:cover trk:quiesce_inv llc_data:places \
  llc_data:places_cover sf:prove llc_data:lane llc_data:lane_cover
FORMAL_JOBS ?= 3

formal: | $(BUILD)
	formal/run.sh $(abspath $(BUILD))/formal $(FORMAL_JOBS) $(FORMAL_TASKS)

# The quiesce bounds run outside CI because their base cases and induction steps take about 18 minutes.
# The second pair lets every unit take two cycles to answer.
formal-quiesce: | $(BUILD)
	formal/run.sh $(abspath $(BUILD))/formal 1 trk:quiesce_inv trk:quiesce trk:quiesce_inv_d2 trk:quiesce_d2

# SEED SWEEP, outside CI
# With SEED_TESTS empty the sweep runs the random tests that seeds.py lists. SEED_LIMITS caps the seeds of
# single long tests (TEST=N,...).
SEEDS ?= 30
SEED_TESTS ?=
SEED_LIMITS ?=
SEED_OPTIONS ?=

.PHONY: seeds
seeds: | $(BUILD)
	$(PYTHON) dv/tests/seeds.py --build-dir $(BUILD)/dv --jobs $(JOBS) --seeds $(SEEDS) \
	  $(if $(SEED_LIMITS),--limit $(SEED_LIMITS)) $(SEED_OPTIONS) $(SEED_TESTS)

# MUTANTS
# A top-level test of a mutant runs on the second simulator, which compiles the design in seconds, and
# again on Verilator if the mutant survives there.
mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --build-dir $(BUILD)/mutants --jobs $(JOBS) --alt-cmd $(ALT_SIM_COCOTB)

# Surviving mutants, each proved equal to the RTL at the top named with it (outside CI). The equivalence
# check gave no answer on rcfg-03 within its budget, and trk-06 differs at its module's port until the
# first search reaches S3, so SymbiYosys miters prove those two. The rcfg-03 miter compares the engine
# together with the decode, through a wrapper that instantiates both.
MUTANTS_EQUIV ?= trk-04:rwz_trk_bi trk-07:rwz_trk_llc

mutants-equiv: | $(BUILD)
	@for m in $(MUTANTS_EQUIV); do \
	  echo "equivalence $$m"; \
	  $(MUTANT_EQUIV_CMD) $(BUILD)/mutants_equiv $${m%%:*} $${m##*:} rtl/rwz_formal.f || exit 1; \
	done
	formal/mutant_eq.sh $(BUILD)/mutants_equiv rcfg-03 formal/rwz_rcfg_eq_miter.sv \
	  onehot=rtl/rcfg/rwz_rcfg_domains.sv rtl/ingress/rwz_decode.sv wrapper=formal/rwz_rcfg_decode_eq.sv
	formal/mutant_eq.sh $(BUILD)/mutants_equiv trk-06 formal/rwz_trk_pins_eq_miter.sv

# SYNTHESIS
SYNTH_BUILD ?= full

.PHONY: synth
synth: | $(BUILD)
	mkdir -p $(BUILD)/synth
	$(call SYNTH_CMD,$(SYNTH_BUILD),$(BUILD)/synth)

# BANK PORT PATHS, outside CI
# OpenSTA reads the full build's netlist of make synth at BC and writes, for every port of each bank, the
# earliest arrival from the shared units or the latest hold requirement there. The minimum port delays of
# syn/rwz_bank.sdc come from its summary.
PORT_DELAY_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PORT_DELAY_LIBS = $(addprefix $(PORT_DELAY_LIB_DIR)/,asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib fakeregfile_128x64.lib \
  fakeram7_256x256.lib fakeram7_256x32.lib)

.PHONY: port-delays
port-delays: $(BUILD)/synth/rwz_top_full.v
	PORT_DELAY_NETLIST=$< PORT_DELAY_SDC=syn/rwz_top.sdc PORT_DELAY_LIBS='$(PORT_DELAY_LIBS)' \
	  PORT_DELAY_REPORT=$(BUILD)/synth/bank_ports.txt sta -no_init -no_splash -exit syn/bank_port_delays.tcl \
	  > $(BUILD)/synth/bank_ports.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q '^direction' $(BUILD)/synth/bank_ports.log; then \
	  grep -v '^Warning' $(BUILD)/synth/bank_ports.log | tail -n 20; echo "port-delays failed"; exit 1; fi; \
	sed -n '/^direction/,$$p' $(BUILD)/synth/bank_ports.log

# LAYOUT, outside CI
# Each bank of the layout build is synthesized, placed and routed by the flow scripts, checked against
# its reports and proved equal to its RTL. The banks differ only in parameter BANK, so both are run.
PNR_BANKS ?= 0 1
PNR_CORES ?= 4
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_TARGETS = $(addprefix pnr-bank,$(PNR_BANKS))
# The flow scripts' rules are not safe in parallel (2_floorplan.sdc needs 2_1_floorplan.sdc, which no rule
# makes), so each bank's flow runs serially even under make -j.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath flow/config.mk) WORK_HOME=$(PNR_DIR)/bank$(1) BANK_INDEX=$(1) \
  BANK_NETLIST=$(PNR_DIR)/bank$(1)/synth/rwz_bank.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_VARS)
PNR_RESULTS = $(PNR_DIR)/bank$(1)/results/asap7/rwz_bank$(1)/base

.PHONY: pnr $(PNR_TARGETS)

pnr: $(PNR_TARGETS)

$(PNR_TARGETS): pnr-bank%: | $(BUILD)
	rm -rf $(PNR_DIR)/bank$*
	mkdir -p $(PNR_DIR)/bank$*/synth
	$(call BANK_SYNTH_CMD,$*,$(PNR_DIR)/bank$*/synth)
	$(call PNR_FLOW,$*) finish > $(PNR_DIR)/bank$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/bank$*/flow.log; exit 1; }
	rc=0; \
	$(PYTHON) flow/check_reports.py $(PNR_DIR)/bank$* || rc=1; \
	$(call EQUIV_BANK_CMD,$(PNR_DIR)/bank$*/equiv,$(call PNR_RESULTS,$*)/6_final.v,$(PNR_DIR)/bank$*/synth/stages,$*) \
	  > $(PNR_DIR)/bank$*/equiv.out 2>&1 || rc=1; \
	tail -n 5 $(PNR_DIR)/bank$*/equiv.out; exit $$rc

# NETLIST SIMULATION, outside CI
# The top of the layout build is synthesized once, then runs one directed cocotb test and a reset check
# from unknown register values on the second simulator.
NETLIST_DIR = $(abspath $(BUILD))/netlist
NETLIST = $(NETLIST_DIR)/synth/rwz_top_layout.v
NETLIST_TEST ?= test_table_read_shared_owned
NETLIST_TEST_MODULE ?= test_table
NETLIST_TB_SOURCES = rtl/pkg/rwz_cfg_layout_pkg.sv rtl/pkg/rwz_pkg.sv dv/netlist/rwz_netlist_reset_tb.sv

.PHONY: netlist-sim netlist-test netlist-reset

netlist-sim: netlist-test netlist-reset

$(NETLIST): $(shell sed 's|^|rtl/|' rtl/rwz_layout.f) | $(BUILD)
	mkdir -p $(NETLIST_DIR)/synth
	$(call SYNTH_CMD,layout,$(NETLIST_DIR)/synth)

$(NETLIST_DIR)/netlist.f: $(NETLIST)
	$(call NETLIST_SIM_LIST,$(NETLIST),$@)

# The layout build has 256 sets per bank, so its init walk takes 128 cycles.
netlist-test: $(NETLIST_DIR)/netlist.f
	RWZ_INIT_WALK_CYCLES=128 $(ALT_SIM_COCOTB) $(NETLIST_DIR)/test rwz_top $(NETLIST_TEST_MODULE) '\.$(NETLIST_TEST)$$' \
	  $(abspath dv):$(abspath dv/tests) $(NETLIST_DIR)/netlist.f > $(NETLIST_DIR)/test.log 2>&1; \
	$(PYTHON) dv/netlist/results_pass.py $(NETLIST_DIR)/test/results.xml $(NETLIST_TEST)

netlist-reset: $(NETLIST_DIR)/netlist.f
	mkdir -p $(NETLIST_DIR)/reset
	$(call NETLIST_RESET_CMD,$(NETLIST_DIR)/netlist.f,rwz_netlist_reset_tb,$(NETLIST_TB_SOURCES)) \
	  > $(NETLIST_DIR)/reset/sim.log 2>&1; rc=$$?; tail -n 5 $(NETLIST_DIR)/reset/sim.log; exit $$rc

# PROTOCOL MODELS, outside CI
model:
	$(MAKE) -f model/Makefile.inc BUILD=$(BUILD)

tool-versions:
	@$(TOOL_VERSIONS_CMD)

clean:
	rm -rf $(BUILD)

# Commands of the synthesis, simulation, routing and equivalence tools used by this flow.
# The top Makefile names only the variables below, so another flow can replace this file.

SYNTH_BIN ?= gatesyn
ALT_SIM_BIN ?= poppy
PNR_BIN ?= laypnr
EQUIV_BIN ?= eqcheck

# ELAB
# Reads one build of the whole design and refuses latches, combinational loops, undriven and multiply
# driven nets. The macro models are read as trusted files so that the macros stay black boxes.
ELAB_CMD = $(SYNTH_BIN) lint --top rwz_top --rules chip --no-latches --check-all \
  --ours rtl/models/fakeregfile_128x64.sv --ours rtl/models/fakeram7_256x256.sv \
  --ours rtl/models/fakeram7_256x32.sv -F rtl/rwz_$(1).f

# SECOND SIMULATOR
# Runs one cocotb module against rwz_top with assertions on; the results file is read by the caller.
ALT_SIM_COCOTB = tools/alt_sim_cocotb.sh

# MUTANT EQUIVALENCE
# Synthesizes a copy of the RTL with one mutant of dv/mutants/mutants.tsv applied and proves the netlist
# equal to the unchanged RTL after reset. Arguments: output folder, mutant id, top, file list.
MUTANT_EQUIV_CMD = tools/mutant_equiv.sh

# TOOL VERSIONS
TOOL_VERSIONS_CMD = $(SYNTH_BIN) --version; $(ALT_SIM_BIN) --version 2>&1 | head -n 1; \
  $(PNR_BIN) -version 2>&1 | head -n 1; $(EQUIV_BIN) --version 2>&1 | head -n 1

# SYNTHESIS
# Slow-corner RVT cells as the platform lists them for its WC corner, then the register file and one-port
# macros. The macro libraries come last because the first library sets the time unit (ps for the cells,
# ns for them).
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeregfile_128x64.lib fakeram7_256x256.lib fakeram7_256x32.lib)
SYNTH_DONT_USE = $(shell sed -n 's/^export DONT_USE_CELLS *+\{0,1\}= *//p' $(FLOW_HOME)/platforms/asap7/config.mk)
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium
# make synth maps the full build at the high effort. At 2,777 ps its layout estimate met the clock by 7 ps
# there and missed it by 9 ps at medium, for 444 s of CPU time against 192 s.
synth: SYNTH_EFFORT = high

# Synthesizes one build of rwz_top into folder $(2): netlist, report and log, then prints the notes on
# slack and the table of units.
SYNTH_CMD = $(SYNTH_BIN) tools/synth.tcl -top rwz_top -filelist rtl/rwz_$(1).f -sdc syn/rwz_top.sdc \
  -netlist $(2)/rwz_top_$(1).v -descend u_bank -resets rst_n -effort $(SYNTH_EFFORT) \
  -threads $(SYNTH_THREADS) -dont_use '$(SYNTH_DONT_USE)' -libs '$(SYNTH_LIBS)' \
  > $(2)/rwz_top_$(1).rpt 2> $(2)/rwz_top_$(1).log; rc=$$?; \
  grep -E "ERROR|Warning|FLOW-04[0-6]" $(2)/rwz_top_$(1).log; \
  sed -n '/^UNITS/,/^outputs/p' $(2)/rwz_top_$(1).rpt; exit $$rc

# BANK SYNTHESIS FOR THE LAYOUT
# Synthesizes rwz_bank of the layout build with BANK=$(1) into folder $(2): netlist, report, log, and
# the stages that the equivalence check takes as hints.
BANK_SYNTH_CMD = $(SYNTH_BIN) tools/synth.tcl -top rwz_bank -filelist rtl/rwz_layout.f \
  -sdc syn/rwz_bank.sdc -params 'BANK=$(1)' -stages $(2)/stages -netlist $(2)/rwz_bank.v \
  -resets rst_n -effort $(SYNTH_EFFORT) -threads $(SYNTH_THREADS) -dont_use '$(SYNTH_DONT_USE)' \
  -libs '$(SYNTH_LIBS)' > $(2)/rwz_bank.rpt 2> $(2)/rwz_bank.log; rc=$$?; \
  grep -E "ERROR|Warning|FLOW-04[0-6]" $(2)/rwz_bank.log; \
  sed -n '/^UNITS/,/^outputs/p' $(2)/rwz_bank.rpt; exit $$rc

# LAYOUT
# The flow scripts call the router through OPENROAD_EXE. The clock tree is built to a skew limit of
# 60 ps (about 2% of the period), because the bank's port delays count from the clock at one register.
# Left free, the tree came out with 395 ps of skew, and hold repair stalled on thousands of ends.
# The router stops once its count of violations no longer falls, which can leave a few scattered ones.
# The flow's hook after detailed routing sources route_mend.tcl, which mends what it can with the
# router's own command, before it checks the whole design.
# The macro placer tries more arrangements at a higher effort. At the default effort it tried one for
# bank 1, which left about 5,970 wires too many between macros by its own count and 14,867 tracks of
# overflow after global routing; at effort 3 it chose the best of five. Its other arguments are those
# that the flow passes from config.mk (halo and placement density).
PNR_EXE = $(shell command -v $(PNR_BIN))
PNR_MACRO_EFFORTS ?= 1 3
PNR_FLOW_VARS = CTS_ARGS='-sink_clustering_enable -repair_clock_nets -max_skew 60' \
  ROUTE_MEND_TCL=$(abspath tools/route_mend.tcl) \
  RTLMP_ARGS='-halo_width 2 -halo_height 2 -target_util 0.6 -effort $(word $(if $(filter 0,$(1)),1,2),$(PNR_MACRO_EFFORTS))'

# EQUIVALENCE OF A ROUTED BANK
# Proves netlist $(2) of bank $(4) equal to its RTL in work folder $(1), with the stages of the bank's
# synthesis in $(3) as hints. An undecided proof after EQUIV_BUDGET_S seconds fails.
# The banks take turns under one lock in the layout folder, since a check of a bank with the LLC slice
# peaked at 11.8 GB. The budget counts from the checker's start, after the wait.
EQUIV_BUDGET_S ?= 2700
EQUIV_BANK_CMD = EQUIV_LOCK=$(PNR_DIR)/equiv.lock tools/equiv_bank.sh $(1) $(2) $(3) $(4) $(EQUIV_BUDGET_S) \
  $(SYNTH_THREADS) $(SYNTH_LIBS)

# NETLIST SIMULATION
# Writes file list $(2) for netlist $(1) with the platform's RVT cell models, timing checks off, and the
# project's own macro models, taken from rtl/rwz_sim.f so that a new macro is not missed.
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_MACRO_MODELS = $(addprefix $(abspath rtl)/,$(filter models/%,$(shell cat rtl/rwz_sim.f)))
NETLIST_SIM_LIST = printf '%s\n' -nospecify $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v) \
  $(NETLIST_CELL_DIR)/empty.v $(NETLIST_MACRO_MODELS) $(abspath $(1)) > $(2)

# Runs testbench top $(2) from sources $(3) and netlist list $(1), with every register unknown at the
# start. An $$error fails the run.
NETLIST_RESET_CMD = $(ALT_SIM_BIN) sim -F $(1) $(3) --top $(2) --seed 1

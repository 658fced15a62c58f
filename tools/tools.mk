# Commands of the synthesis, simulation, routing and equivalence tools used by this flow.
# The top Makefile names only the variables below, so another flow can replace this file.

SYNTH_BIN ?= gatesyn
ALT_SIM_BIN ?= poppy
PNR_BIN ?= laypnr
EQUIV_BIN ?= eqcheck

# ELAB
# Reads one build of the whole design and refuses latches, combinational loops, undriven and multiply
# driven nets. The macro model is read as a trusted file so that the macros stay black boxes.
ELAB_CMD = $(SYNTH_BIN) lint --top rwz_top --rules chip --no-latches --check-all \
  --ours rtl/models/fakeregfile_128x64.sv -F rtl/rwz_$(1).f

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
# Slow-corner RVT cells as the platform lists them for its WC corner, then the register file macro. The
# macro library comes last because the first library sets the time unit (ps for the cells, ns for it).
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeregfile_128x64.lib)
SYNTH_DONT_USE = $(shell sed -n 's/^export DONT_USE_CELLS *+\{0,1\}= *//p' $(FLOW_HOME)/platforms/asap7/config.mk)
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium

# Synthesizes one build of rwz_top into folder $(2): netlist, report and log, then prints the notes on
# slack and the table of units.
SYNTH_CMD = $(SYNTH_BIN) tools/synth.tcl -top rwz_top -filelist rtl/rwz_$(1).f -sdc syn/rwz_top.sdc \
  -netlist $(2)/rwz_top_$(1).v -descend u_bank -resets rst_n -effort $(SYNTH_EFFORT) \
  -threads $(SYNTH_THREADS) -dont_use '$(SYNTH_DONT_USE)' -libs '$(SYNTH_LIBS)' \
  > $(2)/rwz_top_$(1).rpt 2> $(2)/rwz_top_$(1).log; rc=$$?; \
  grep -E "ERROR|Warning|FLOW-04[0-6]" $(2)/rwz_top_$(1).log; \
  sed -n '/^UNITS/,/^outputs/p' $(2)/rwz_top_$(1).rpt; exit $$rc

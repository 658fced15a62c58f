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

# TOOL VERSIONS
TOOL_VERSIONS_CMD = $(SYNTH_BIN) --version; $(ALT_SIM_BIN) --version 2>&1 | head -n 1; \
  $(PNR_BIN) -version 2>&1 | head -n 1; $(EQUIV_BIN) --version 2>&1 | head -n 1

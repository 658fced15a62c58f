# Ruwenzori-SF

Ruwenzori-SF is the coherence home node of a 16-core baseband DSP cluster. It keeps an inclusive snoop
filter of 32,768 entries in two address-interleaved banks, orders every access to a line through a
64-entry transaction tracker per bank, snoops the cores that hold a line, forwards dirty data from an
owner straight to the requester, and reads and writes memory through one 256-bit AXI4 master per bank.
Firmware moves cores between eight coherence domains, opens non-coherent DMA windows and runs
maintenance sweeps while traffic runs. The node runs on one clock (360 MHz in the ASAP7 reference flow)
with one active-low reset.

```
 16 cores: REQ REL SRSP in, SNP RSP out        bypass AXI4 slave                 APB4
        |                                             |                            |
   ingress: per-core per-bank queues,         non-coherent bypass:          registers: map, irq,
   17-way bank arbiters, holds        <------ window check, line pieces     error log, counters,
   decode: domains, windows (active + shadow)         |                     ECC injection
        |                                             |                            |
        |                                   reconfiguration engine (MOVE, WINDOW, MAINT)
        |                                   sweep walker (init walk, sweep passes)
        |                                             |
   +------------------ bank 0 (bank 1 the same) -----------------+
   | snoop-filter pipeline A S1 S2 S3 S4, traffic lane + second   |
   |   lane (releases, sweep passes) on the idle sub-array        |
   |   2 sub-arrays x 512 sets x 16 ways, SECDED, pLRU            |
   | transaction tracker: 60 general + 4 BI entries, hazard CAM,  |
   |   sweep BIs, bypass pieces                                   |
   | snoop engine: per-target sends, release-seen bits            |
   | memory master: read queue, line-data and writeback buffers --+--> AXI4 master mem0_* / mem1_*
   +--------------------------------------------------------------+
        |
   response router --> RSP and SNP to the 16 cores
```

## Features

- 16 core ports on our own channel protocol (REQ, REL, SRSP in; SNP, RSP out), 256-bit data in two
  beats. Every ready on a core port comes from a register.
- Inclusive filter, 2 banks x 1,024 sets x 16 ways, each entry under a (48,41) SECDED code with
  correction and scrub. Replacement takes an invalid way, else the fewest-sharers way inside the pLRU
  root's older half.
- Fixed four-stage lookup with two lanes per bank: the traffic lane takes one request, replay, bypass
  piece or release per cycle, and the second lane takes a release or a sweep pass on the sub-array the
  traffic lane leaves idle. Forwarding between same-set ops of both lanes, and eager update.
- 64 tracker entries per bank with an address-hazard CAM, park and replay with wake notes, 4 entries
  reserved for back-invalidations handed out in age order, and up to 8 sweep back-invalidations in
  general entries.
- Snoop multicast to presence AND domain mask (strict mode snoops out-of-domain holders too), dirty data
  forwarded to the requester and written back, WriteBack crossing a snoop resolved with release-seen bits.
- One AXI4 master per bank, 64 reads outstanding, a 64-line writeback buffer with byte strobes,
  per-line memory ordering.
- Eight coherence domains with active and shadow masks. MOVE quiesces, drains, sweeps and settles the
  moving cores, then swaps the masks in one cycle while the other domains run.
- Eight bypass windows. WINDOW holds core requests and DMA bursts into the old and new range, drains
  and sweeps the new range, and makes only the named window live.
- MAINT clean or clean-invalidate by address range, core or domain, in the background.
- AXI4 bypass slave with INCR, WRAP and FIXED bursts, narrow and unaligned transfers, write strobes,
  several bursts outstanding and in-order responses. Each burst is cut into line pieces that pass the
  hazard CAM of their bank.
- APB4 register block with an interrupt, an error log that captures the first error and counts every
  event of eight classes, and ECC error injection.
- Bound checker modules with concurrent assertions on every unit.

The interface (ports, channel protocol, outcome table, ordering, register map, errors, reset) is
specified in `doc/interface.rst`. The microarchitecture is in `doc/architecture.rst`, the design review
in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the protocol models in
`doc/model_messages.rst` and `doc/model_pipeline.rst`. The register header for software is
`sw/rwz_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file; `rwz_full.f`, `rwz_layout.f`, `rwz_formal.f` pick a build, `rwz_sim.f` adds the macro model, `rwz_chk.f` the bound checkers |
| `dv/` | cocotb testbench (`env/`, `tests/`), unit testbenches (`unit/`), mutant table and scripts (`mutants/`) |
| `doc/` | specification and engineering notes |
| `model/` | Murphi models of the protocol |
| `syn/` | clock and port constraints of the top (`rwz_top.sdc`) and of one bank for the layout (`rwz_bank.sdc`) |
| `flow/` | layout configuration of a bank for the flow scripts, its hooks and the report check |
| `sw/` | register header |
| `tools/` | commands of the synthesis, second-simulator, routing and equivalence tools, with their versions |

## Running

The test command is `make ci`, which runs `make lint`, `make elab`, `make test`, `make test-alt` and
`make mutants`. `.ci/run` installs the Python packages into a virtual environment and calls it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds with checkers; waivers with reasons in `rtl/lint/waivers.vlt` and next to the code |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | model self-tests, the unit testbenches side by side, and the top-level suite on Verilator with assertions on |
| `make test-alt` | the directed top-level modules listed in `ALT_TESTS` on the second simulator |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its catching test |
| `make model` | the Murphi models (outside CI) |
| `make synth` | synthesis of the full build (outside CI) |
| `make pnr` | synthesis, place and route of each bank of the layout build, report check and equivalence of the routed netlist (outside CI) |
| `make netlist-sim` | the layout build's synthesized top in the second simulator: one directed test (`make netlist-test`) and the reset check from unknown state (`make netlist-reset`) (outside CI) |

`tools/README.rst` lists which tool runs each step.

## Measured results

Figures from the runs of this revision on the development machine (8 cores). Targets are the
requirements'.

| figure | target | measured | make target (test) |
|---|---|---|---|
| unloaded read miss, REQ transfer to ARVALID | 5 cycles or fewer | 5 cycles | `make test` (`test_read_miss_latency`, `test_throughput`) |
| random ReadShared/ReadUnique from 16 cores, 80-cycle memory, AR lines per cycle per bank | 0.45 or more | 0.469 (bank 0), 0.478 (bank 1) | `make test` (`test_throughput`) |
| MOVE of one core with 1,024 tracked lines, half dirty, 15 cores on random traffic | 6,000 cycles or fewer | 4,207 cycles (drain 152) | `make test` (`test_rcfg_move_target`) |
| other cores' accepted-request rate during that MOVE, against the same traffic without it | 85% or more | 97.0% (1.048 against 1.080 requests per cycle) | `make test` (`test_rcfg_move_target`) |
| W channel use during that MOVE (no target) | none | 0.202 and 0.207 lines per cycle (0.125 and 0.131 without the MOVE) | `make test` (`test_rcfg_move_target`) |
| MOVE with every core keeping its queues full (no target beyond 6,000) | 6,000 cycles or fewer | 2,282 cycles, drain 152 | `make test` (`test_dr10_move_drain`) |
| the throughput traffic with 30% CleanUnique and shared lines (no target) | none | 0.394, 0.371 | `make test` (`test_dr9_throughput_with_snoops`) |
| bypass bandwidth alone, and beside saturating core traffic (no target) | none | 38.8 and 3.8 bytes per cycle | `make test` (`test_bypass_bandwidth`, `test_bypass_no_starvation`) |
| top-level suite on Verilator with assertions, random start state | all pass | 92 passed, no known issues | `make test` |
| directed modules on the second simulator with assertions | all pass | 44 passed (modules `test_table`, `test_crossing`, `test_sets`, `test_errors`, `test_reset`, `test_model`, `test_fairness`) | `make test-alt` |
| mutants (30 drawn, deliberate test faults) | all killed, at most 2 waived | 28 killed, 2 waived with reasons in `dv/mutants/waived.tsv` | `make mutants` |
| Murphi message model, runs messages, window, window_queued, window_open | no error | 1,795,425, 782,207, 664,241 and 1,104,403 states, no error | `make model` |
| Murphi pipeline model, runs pipeline, pipeline_one_way, pipeline_sweep | no error | 3,880,430, 293,776 and 2,533,141 states, no error | `make model` |
| synthesis of the full build, slow corner | 2.78 ns | 688,488 cells, 161,377 um2; met by the layout estimate (+83 ps), netlist timing before repair short (below) | `make synth` |

Worst setup slack per unit from the synthesis report of `make synth` (ideal clocks, wires by fan-out,
before any repair; the layout estimate of the same run is in the table above):

| unit | cells (bank 0 / bank 1) | worst slack, ps |
|---|---|---|
| pipeline `u_sf_pipe` | 46,645 / 45,755 | -1,518.0 / -1,495.1 |
| tracker `u_trk` | 83,401 / 83,401 | -100.0 / -245.1 |
| memory master `u_mem_master` | 51,024 / 51,092 | -209.2 / -209.2 |
| snoop engine `u_snp_eng` | 66,084 / 66,102 | -76.3 / -112.4 |
| ingress `u_ingress` | 98,170 | -205.2 |
| response router `u_rsp_router` | 21,901 | +831.6 |
| bypass unit `u_byp` | 28,848 | +86.7 |
| register block `u_regs` | 5,366 | +471.5 |
| reconfiguration engine `u_rcfg` | 1,922 | +295.5 |
| sweep walker `u_sweep` | 1,065 | +421.9 |
| decode `u_decode` | 3,381 | +1,766.2 |

The pipeline figure is the pLRU macros' write-mask pins, reached from the flop that selects each
sub-array's write lane, which fans out to every bit of the S4 state. After this run the write rows and
the pLRU enable were given flops of their own (unit and top-level tests pass), but `make synth` was not
run again on that revision, so the figure above is the last measured one.

## Physical design

Each bank (`rwz_bank`: pipeline, tracker, snoop engine and memory master) is placed and routed at 256
sets per bank, the layout build of `rtl/rwz_layout.f` with `rtl/pkg/rwz_cfg_layout_pkg.sv`. `make pnr`
synthesizes the bank against `syn/rwz_bank.sdc`, then runs the stock OpenROAD-flow-scripts on the ASAP7
platform from `$(FLOW_HOME)` with `flow/config.mk`. The synthesized netlist enters the flow as
`SYNTH_NETLIST_FILES`, and the router takes OpenROAD's place (`tools/README.rst` names the tools). The
shared units (ingress, decode, response router, registers, reconfiguration engine, sweep walker and
bypass) are not laid out. They are timed at full size by `make synth` only.

The two banks are one module with parameter `BANK`, which sets the bank bit of line addresses, snoop
tags and error records. Both are synthesized, laid out, checked and proved, one after the other
(`PNR_BANKS = 0 1`, `PNR_CORES = 4`). `make -j2 pnr PNR_CORES=2` runs them side by side.

We set up the flow as follows:

- Corners WC and BC (`CORNER = WC`, `CORNERS = WC BC`), each with its RVT cell libraries and the macro
  library. The platform gives the macro one library only, so the same file serves both corners.
- Every array over 4,096 bits goes through `rtl/lib/rwz_ram_1r1w.sv` to the platform's
  `fakeregfile_128x64` (one read and one write port, bit write mask), with `MACRO_PLACE_HALO = 2 2` and
  `GDS_ALLOW_EMPTY = fake.*`. A bank holds 39 of them: 26 for the two tag sub-arrays, 8 for the
  line-data buffer and 5 for the writeback buffer. The pLRU arrays hold 1,920 bits each at 256 sets and
  stay in flops. The macro's simulation model is our own (`rtl/models/`).
- One clock of 2.78 ns. Every input and output port has a maximum delay of 30% of the period and a
  minimum delay of 20 ps, counted from the clock at a register of the bank, because the units across
  the ports hang on the same tree.
- The clock tree is built to a skew limit of 60 ps.
- The reset leaves synthesis as one unbuffered net to every register. From the floorplan through
  placement a hook (`flow/reset_untimed.tcl`) takes it out of timing, so that the floorplan repair and
  the timing-driven placement see data paths only. From clock tree synthesis on, after the placer's
  repair has buffered it, `flow/reset_timed.tcl` times it again like any other input.

A bank passes when every net is routed, the router reports no DRC violation, and setup and hold slack
are zero or more at WC and at BC. `flow/check_reports.py` reads the report that
`flow/signoff_report.tcl` writes at the end of the flow and the router's DRC report, and fails on a
missing report or figure, a line it cannot read, a negative slack, a violation or an unrouted net. The
equivalence checker then proves the routed netlist of the bank equal to its RTL, and only a proof
passes. An undecided answer after `EQUIV_BUDGET_S` (1,800 s) fails.

The bank netlists that `make pnr` laid out on this revision came from its synthesis step (slow
corner, ideal clocks, wires by fan-out, before any repair):

| bank | cells | registers | macros | area, um2 | worst setup slack, ps | layout estimate of synthesis |
|---|---|---|---|---|---|---|
| 0 | 270,467 | 37,988 | 39 | 47,886.9 | -26.2 (`u_mem_master`, `u_wb_buf.aw_line_q` from `slot_issued_q`) | met, +60 ps |
| 1 | 273,457 | 37,995 | 39 | 47,967.6 | +38.6 (`u_mem_master`) | met, +10 ps |

The routed figures come from `flow/check_reports.py` at the end of `make pnr`. On this revision only
the intermediate figures below were read, from the logs and reports of the flow while it ran.

| figure | bank 0 | bank 1 |
|---|---|---|
| design area after clock tree synthesis, utilisation of a 106,768 um2 core | 54,409 um2, 51% | 54,224 um2, 51% |
| clock tree latency at WC, skew | 420 to 462 ps, 42 ps | 381 to 426 ps, 45 ps |
| hold buffers inserted after the clock tree, and after global routing | 36,078 and 3,850 | 35,418 and 3,360 |
| after the clock tree, setup slack WC / BC (placement wires) | +243.9 / +650.3 ps | +236.5 ps, worst corner |
| after the clock tree, hold slack WC / BC (placement wires) | +23.7 / +4.5 ps | +5.5 ps, worst corner |
| after global routing and its repair, setup / hold slack, worst corner | +228.0 / +6.4 ps | +223.9 / +8.2 ps |
| detailed routing, violations after the first pass | 51,864 | 47,974 |
| detailed routing, violations left | 1,844 after 6 passes, still running | 3,053 after 4 passes, stopped |

Bank 0's per-corner figures come from `flow/signoff_report.tcl` run on the flow's clock tree result
(`4_cts.odb`), the others from the flow's own reports and repair logs.

Detailed routing of bank 1 did not close. The router stopped with 3,053 violations, most of them
metal spacing and end-of-line rules on M4, 2,112 of them against the VDD and VSS straps and about 500
at the pins of the tag-array macros, and the flow ended with unrouted nets. Bank 0 was still routing
with 1,844 violations at the time of this revision. The routed figures (area, utilisation, cells,
macros, slack per corner, DRC count and unrouted nets) and the equivalence proof of the routed
netlists were therefore not measured. Bank 1's flow ran 81 minutes to its stop, both banks side by side
with 2 cores each on a loaded machine. Global placement took 27 minutes, clock tree synthesis with its
repair 14, global routing 8 and detailed routing 12.

The first attempt built the clock tree without a skew limit and counted the port delays from the clock
port. The tree came out with 395 ps of skew (latency 295 to 690 ps), outputs lost the whole latency,
and hold repair stalled at -744 ps after inserting 62,000 buffers. The skew limit and the port delays
counted from a register of the bank are the fix.

The equivalence check was run once on the synthesized netlist of bank 0 (not the routed one) with one
thread and the 1,800 s budget, to try the job. The checker accepted the job and the netlist but ended
undecided (exit 2, 39,041 compare points open, 9 minutes of processor time in 30 minutes of wall time),
which counts as a failure.

## Netlist simulation

`make netlist-sim` synthesizes the top of the layout build (256 sets per bank, `syn/rwz_top.sdc`) and
runs the netlist in the second simulator with the platform's RVT cell models, timing checks off, and our
macro model. We chose the layout build because its banks are the ones laid out and its init walk takes
128 cycles instead of 512 (`RWZ_INIT_WALK_CYCLES` tells the testbench), which keeps the simulation
short. Its netlist is larger than the full build's, because the pLRU arrays are flops at this size.

- `make netlist-test` runs `test_table_read_shared_owned` (a read miss, a dirty line snooped from its
  owner with data forwarded and written back, and a clean one) against the netlist.
- `make netlist-reset` runs `dv/netlist/rwz_netlist_reset_tb.sv`. Every register starts unknown, inputs
  are quiet with valids low, sinks ready and payloads unknown, and reset is held for 16 cycles. Every
  valid and ready of the core ports, the AXI masters and the bypass slave, PREADY, PSLVERR and the
  interrupt must be known from the second reset cycle to 600 cycles after release, which covers the
  init walk.

| check | result | time | make target |
|---|---|---|---|
| `test_table_read_shared_owned` on the layout build's top netlist (720,519 cells, 511 cycles) | pass | 20 min (1,113 s of simulation) | `make netlist-test` |
| control outputs known from X, reset 16 cycles, 600 cycles after release | pass | 72 s | `make netlist-reset` |

The reset check was also run once on a copy of its testbench that never asserts reset, where it
failed on every control output from the first cycle, so the netlist does start from X.

## Known issues

Each line is a missed target, a failing test, a feature not yet built, a check not run or a known
weakness, with its reason.

- Timing: `make synth` meets 2.78 ns by its layout estimate (+83 ps), but its netlist timing before
  repair is short in five units (table above). The review's path, from the snoop-answer staging in
  ingress through the snoop engine into the writeback buffer's dependency registers, is now cut by
  flops: the memory master went from about -490 to -209 ps and the snoop engine from about -190 to
  -112 ps. What is left in the memory master runs from the B FIFO pointer into the read queue's
  dependency flops, and in the tracker and ingress from the request queue heads into the tracker's
  entry state. Only one synthesis run was made after the changes, and the pipeline's write-port fix
  has not been measured yet.
- Not run yet: line and branch coverage, SymbiYosys proofs (no property files exist yet).
- `make pnr` fails on this revision. Both banks passed global routing with no setup or hold violation
  at either corner, but detailed routing of bank 1 left 3,053 violations and unrouted nets, mostly on
  M4 where the tag-array macros' pins meet the power straps, and bank 0 had not finished routing. The
  report check and the equivalence proof of the routed netlists were not reached. A power grid for the
  macros (the platform's block grid strategy) or wider channels between the tag-array macros are the
  next things to try, since the macro halo stays at 2 um.
- The equivalence check of a bank (about 270,000 cells) ended undecided within its 1,800 s budget when
  tried on a synthesized netlist with one thread on a loaded machine. With more threads it may decide,
  else the bank has to be proved unit by unit.
- At 256 sets the pLRU arrays hold 1,920 bits each and are built from flops, so the pLRU macros of the
  full build (and their write-mask timing) are not in the layout.
- The platform has one library for the register file macro, which is read for both WC and BC, so the
  macro's own timing does not change between corners.
- Hold repair after the clock tree adds about 36,000 buffers (5.5% of the area) per bank, mostly on
  inputs that load registers directly, because the minimum port delay is 20 ps and the hold uncertainty
  is 50 ps.
- `pipe_ing_rel_ready` leaves the bank through about 1.5 ns of logic from the tracker's entry state
  (`u_trk/state_q`). It meets the 30% output budget only once the clock latencies on both sides are
  counted.
- The second simulator runs only the directed modules in `ALT_TESTS` of the Makefile. The modules of
  the register block, reconfiguration, bypass and review cases run on Verilator only.
- In the strict-mode random MOVE test the node logs more domain violations (564) than the model's
  count of lookups with an out-of-domain holder (316 to 321). The test checks only the lower bound.
  The difference is not explained.
- During integration one intermediate tree failed `test_rcfg_reset_mid_move` with DataE for a
  ReadShared while a core of the same domain held the line in S. It does not reproduce on this
  revision with seeds 1 to 3, and its cause was not found.
- The MOVE tests in non-strict mode share one line pool across domains, so after the swap many lines
  lose coherence as specified and the model stops checking them. The moving core's data after the
  swap is checked only on the lines that kept coherence.
- REQ ready is conservative: a full queue of one bank holds the core's requests to both banks.
- The timing fixes add cycles away from the read-miss path: snoop answers take one more cycle, WriteBack
  lookups two more and line-data writes one more.
- While a sweep runs, one general tracker entry is kept out of the credits for the next sweep BI, on a
  64-cycle timer. The first pass of a sweep never gets a BI, and passes that find no BI entry come back
  as revisits that take second-lane slots. The settle step waits for whole snoop target vectors, and
  the tracker's range status stays busy for 65 cycles after each range change.
- After a clean sweep two BIs of one line can exist at once. The tracker orders requests behind both,
  and a core can receive two BI snoops of the line.
- Bypass unit: a write piece goes to its bank only after the burst's last W beat, the read cut and the
  R side move one beat per cycle, each burst costs a one-cycle bubble, and write data leaves through
  one RAM port for both banks. Beside saturating core traffic the bypass gets about a tenth of its
  bandwidth alone, as the 17-way round robin gives it. The lanes outside a read beat's size are not
  checked by any test, and the number of bursts the port accepts before decode is not specified.
- An injected flip is overwritten when a same-set op rewrites that way within three cycles. A lookup
  with several erring ways cannot be produced through the injection registers, so counting per way is
  checked by the pipeline's unit testbench only.
- The message model never depends on the bypass hazard order, so a fault there is not caught by it.
  Both Murphi models are cut down to stay under five minutes; their notes say what each leaves out.
- RAM use: the line-data buffer's 8 macros per bank are half filled, the bypass RAMs about a quarter.
- The MOVE budget of the architecture notes (about 2,500 cycles) is below the measured 4,207. The gap
  is not broken down.
- Two mutants are waived, both as equivalent by reading, not proved with an equivalence tool: `trk-04`
  (a reset value that is never read) and `rcfg-03` (the reconfiguration engine's command register,
  loaded before any read of it).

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
- Bound checker modules with concurrent assertions on every unit, top-level quiesce checks for MOVE and
  WINDOW, and cover points for the outcome table, errors, commands, bypass responses and corner cases.

The interface (ports, channel protocol, outcome table, ordering, register map, errors, reset) is
specified in `doc/interface.rst`. The microarchitecture is in `doc/architecture.rst`, the design review
in `doc/design_review.rst`, the test plan in `doc/test_plan.rst`, the layout in
`doc/physical_design.rst` and the protocol models in `doc/model_messages.rst` and
`doc/model_pipeline.rst`. The register header for software is
`sw/rwz_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file; `rwz_full.f`, `rwz_layout.f`, `rwz_formal.f` pick a build, `rwz_sim.f` adds the macro model, `rwz_chk.f` the bound checkers and cover points |
| `dv/` | pyuvm testbench (`env/`, `tests/`), unit testbenches (`unit/`), coverage report and exclusions (`coverage/`), mutant table and scripts (`mutants/`), netlist reset testbench (`netlist/`) |
| `formal/` | SymbiYosys proof files and their harnesses |
| `doc/` | specification and engineering notes |
| `model/` | Murphi models of the protocol |
| `syn/` | clock and port constraints of the top (`rwz_top.sdc`) and of one bank for the layout (`rwz_bank.sdc`) |
| `flow/` | layout configuration of a bank for the flow scripts, its hooks and the report check |
| `sw/` | register header |
| `tools/` | commands of the synthesis, second-simulator, routing and equivalence tools, with their versions |

## Running

The test command is `make ci`, which runs `make lint`, `make elab`, `make test`, `make test-alt`,
`make coverage`, `make formal` and `make mutants`. `.ci/run` installs the Python packages into a
virtual environment and calls it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds with checkers; waivers with reasons in `rtl/lint/waivers.vlt` and next to the code |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | model self-tests, the unit testbenches side by side, and the top-level suite on Verilator with assertions on, all built with line coverage and the cover points |
| `make test-alt` | the top-level tests listed in `ALT_TESTS` (the directed modules and `test_random_seed_1`) on the second simulator, each ended by its first failed assertion |
| `make coverage` | `make test`, then the merged line and branch coverage per unit and the cover points, against the exclusions of `dv/coverage/exclusions.txt` |
| `make formal` | the SymbiYosys proofs of the formal build |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its catching test (a top-level one on the second simulator, then on Verilator if it survives there) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | synthesis of the full build (outside CI) |
| `make pnr` | synthesis, place and route of each bank of the layout build, report check and equivalence of the routed netlist (outside CI) |
| `make netlist-sim` | the layout build's synthesized top in the second simulator: one directed test (`make netlist-test`) and the reset check from unknown state (`make netlist-reset`) (outside CI) |
| `make formal-quiesce` | the quiesce-progress proof (outside CI) |
| `make mutants-equiv` | the equivalence proofs of the two waived mutants (outside CI) |
| `make seeds` | every random top-level test on many seeds, in parallel (outside CI) |

`tools/README.rst` lists which tool runs each step.

`make ci` runs its parts side by side under one make jobserver of `JOBS` slots (all cores by
default). The test and mutant runners take a slot for each test or mutant and start the longest
first, by the run times in `dv/tests/durations.tsv` and `dv/mutants/durations.tsv`
(`--save-durations` rewrites them). The second simulator and the mutants start once the top-level
coverage build is done, and the coverage report once the unit and top-level tests are. Each part logs
to `$(BUILD)/ci/PART.log`, and the output gives the time each part starts and ends, then a table of
each part's result, seconds and CPU seconds, and the last lines of any failed part's log. A failing
part stops no other part, and `make ci` fails if any part fails.

We have timed this `make ci` once, in a clean-clone `.ci/run` at nice 10 on the 8-core development
machine while other work kept its load average between 35 and 45. Its wall times are therefore many
times those of an idle machine. The CPU seconds add up every process of a part and depend much less on
the load. The run was stopped before the parts that wait for the top-level build had finished.

| part of `make ci` | wall time, s | CPU time, s |
|---|---|---|
| `test-top-build` (Verilator coverage build of the top level) | 3,083 | 760 |
| `lint` | 1,208 | 137 |
| `elab` | 104 | 5 |
| `test-unit` | 2,218 | 951 |
| `formal` | 2,712 | 192 |
| `test-top`, `test-alt`, `mutants`, `coverage-report` | not finished | not finished |

## Measured results

Figures from the runs of this revision on the development machine (8 cores). Targets are the
requirements'.

| figure | target | measured | make target (test) |
|---|---|---|---|
| unloaded read miss, REQ transfer to ARVALID | 5 cycles or fewer | 5 cycles | `make test` (`test_read_miss_latency`, `test_throughput`) |
| random ReadShared/ReadUnique from 16 cores, 80-cycle memory, AR lines per cycle per bank | 0.45 or more | 0.475 (bank 0), 0.473 (bank 1) | `make test` (`test_throughput`) |
| MOVE of one core with 1,024 tracked lines, half dirty, 15 cores on random traffic | 6,000 cycles or fewer | 4,262 cycles (drain 6, sweep 4,232, settle 19, swap 5) | `make test` (`test_rcfg_move_target`) |
| other cores' accepted-request rate during that MOVE, against the same traffic without it | 85% or more | 97.0% (1.039 against 1.071 requests per cycle) | `make test` (`test_rcfg_move_target`) |
| sweep passes of that MOVE (no target) | none | 2,048 first passes and 2,136 revisits | `make test` (`test_rcfg_move_target`) |
| W channel use during that MOVE (no target) | none | 0.202 and 0.202 lines per cycle (0.133 and 0.130 without the MOVE) | `make test` (`test_rcfg_move_target`) |
| MOVE with every core keeping its queues full (no target beyond 6,000) | 6,000 cycles or fewer | 2,306 cycles, drain 148 | `make test` (`test_dr10_move_drain`) |
| the throughput traffic with 30% CleanUnique and shared lines (no target) | none | 0.390, 0.348 | `make test` (`test_dr9_throughput_with_snoops`) |
| bypass bandwidth alone, and beside saturating core traffic (no target) | none | 38.8 and 3.8 bytes per cycle | `make test` (`test_bypass_bandwidth`, `test_bypass_no_starvation`) |
| top-level suite on Verilator with assertions and coverage, random start state | all pass | 100 passed, no known issues | `make test` |
| directed tests on the second simulator with assertions | all pass | 64 passed (modules `test_table`, `test_crossing`, `test_sets`, `test_errors`, `test_reset`, `test_model`, `test_fairness`, `test_relcomp`, `test_registers`, `test_firmware`, `test_review`, and six directed tests of `test_bypass`) | `make test-alt` |
| line and branch coverage of the shipped RTL, merged over unit and top-level runs | 90% each | lines 1,402 of 1,402 (100.0%), branches 1,181 of 1,183 (99.8%); per unit in `$(BUILD)/coverage` | `make coverage` |
| cover points of the test plan | every one hit | 59 of 59 hit | `make coverage` |
| proofs on the formal build | all pass | S3 ownership proved (k-induction), snoop engine send, count and done once proved (abc pdr), tracker ordering, bypass order, one ACTIVE entry per line and one response per admission with no counterexample to depth 14 | `make formal` |
| quiesce progress of a closed core within 160 cycles (formal build) | proved | not decided, time-out at 300 s | `make formal-quiesce` |
| mutants (30 drawn, deliberate test faults) | all killed, at most 2 waived | 28 killed, 2 waived with reasons in `dv/mutants/waived.tsv` | `make mutants` |
| the two waived mutants | shown equivalent | `trk-04` by the equivalence check, `rcfg-03` by a SymbiYosys miter | `make mutants-equiv` |
| Murphi message model, runs messages, window, window_queued, window_open | no error | 1,795,425, 782,207, 664,241 and 1,104,403 states, no error | `make model` |
| Murphi pipeline model, runs pipeline, pipeline_one_way, pipeline_sweep | no error | 3,880,430, 293,776 and 2,533,141 states, no error | `make model` |
| synthesis of the full build, slow corner | 2.78 ns | 694,892 cells, 162,174 um2; met by the layout estimate (+311 ps), netlist timing before repair short in two units (below) | `make synth` |

Worst setup slack per unit from the synthesis report of `make synth` on this revision (ideal clocks,
wires by fan-out, before any repair). The layout estimate of the same run meets 2.78 ns with 311 ps to
spare (694,892 cells, 162,174 um2).

| unit | cells (bank 0 / bank 1) | worst slack, ps |
|---|---|---|
| pipeline `u_sf_pipe` | 50,516 / 51,375 | +97.6 / +129.4 |
| tracker `u_trk` | 84,146 / 84,146 | +187.4 / +187.4 |
| memory master `u_mem_master` | 51,281 / 51,216 | +70.2 / +70.2 |
| snoop engine `u_snp_eng` (later run) | 65,266 / 65,017 | +564.6 / +584.3 |
| ingress `u_ingress` (later run) | 98,704 | +74.3 |
| response router `u_rsp_router` | 21,851 | +789.6 |
| bypass unit `u_byp` | 28,880 | +265.2 |
| register block `u_regs` | 5,388 | +320.2 |
| reconfiguration engine `u_rcfg` | 1,921 | +216.9 |
| sweep walker `u_sweep` | 1,048 | +183.1 |
| decode `u_decode` | 3,141 | +1,640.1 |

The ingress and snoop engine rows come from a later `make synth` run, after the changes that closed
their paths (695,217 cells, layout estimate +331 ps). In that run ingress no longer has stage A's
take reach REQ ready or the queue occupancy: each queue registers its pop and applies it a cycle later,
and the arbiter's pointer is chosen the same way. The snoop engine picks its done entry in groups of
eight. With no change of their own, the other units gave in that run: pipeline +50.3 / +72.5 ps,
tracker +234.6 / +274.5 ps, memory master +25.0 / +25.0 ps, router +800.4 ps, bypass unit +224.6 ps,
register block +454.0 ps, reconfiguration engine +54.1 ps, sweep walker +234.3 ps and decode
+1,745.3 ps. Its latest path by the layout estimate lies in the memory master's writeback buffer, from
`slot_issued_q` to `aw_line_q`. In the table's run it lay inside the tracker, from an entry's state to
the sweep BI start register.

## Physical design

`make pnr` places and routes each bank (`rwz_bank`: pipeline, tracker, snoop engine and memory
master) at 256 sets per bank, the layout build, from one config file (`flow/config.mk`) and one SDC
(`syn/rwz_bank.sdc`) under the stock OpenROAD-flow-scripts on ASAP7, with the router taking
OpenROAD's place. The shared units (ingress, decode, response router, registers, reconfiguration
engine, sweep walker and bypass) are not laid out; `make synth` times them at full size. Detailed
routing did not close in two attempts, so there are no routed figures yet. The flow set-up, the figures
reached up to global routing and the netlist simulations are in `doc/physical_design.rst`.

| figure, second attempt (RTL before the last timing changes) | bank 0 | bank 1 | make target |
|---|---|---|---|
| cells, registers, macros after the bank's synthesis | 270,467, 37,988, 39 | 273,457, 37,995, 39 | `make pnr` |
| design area after clock tree synthesis, utilisation | 54,409 um2, 51% | 54,224 um2, 51% | `make pnr` |
| setup / hold slack after global routing and repair, worst corner | +228.0 / +6.4 ps | +223.9 / +8.2 ps | `make pnr` |
| detailed routing, violations left | about 1,800, still routing | 3,053, stopped with unrouted nets | `make pnr` |
| directed test on the layout build's synthesized top | pass | | `make netlist-test` |
| control outputs known from X after reset | pass | | `make netlist-reset` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built, a check not run or a known
weakness, with its reason.

- Timing: `make synth` meets 2.78 ns by its layout estimate (+331 ps in the latest run), and before
  repair every unit now has positive slack. Ingress (+74.3 ps) and the snoop engine (+564.6 ps) were
  closed in the RTL. Results move by up to about 250 ps between runs after small RTL changes, so
  several margins are thin: in the latest run the memory master had +25.0 ps, the pipeline +50.3 ps
  and the reconfiguration engine +54.1 ps, none of them changed in that step.
- Layout, two attempts: `make pnr` fails. Both banks passed global routing with no setup or hold
  violation at either corner, but detailed routing left 3,053 violations and unrouted nets in bank 1,
  mostly on M4 where the tag-array macros' pins meet the power straps, and bank 0 had about 1,800 left
  when the run was read. The report check and the equivalence proof of the routed netlists were not
  reached. The layout and the netlist simulations ran on the RTL before the last timing changes of the
  pipeline, tracker, memory master and snoop engine.
- The equivalence check of a bank (about 270,000 cells) ended undecided within its 1,800 s budget when
  tried on a synthesized netlist with one thread. Its job lets an x of the RTL take any value, because
  the RTL reads past the end of some index ranges and assigns x in places. By reading, ingress, decode
  and the snoop engine hold no such place now: their only one, a `unique case` in the release
  staging, became a plain case with a default. The tracker no longer produces x either, but the
  equivalence reference of the bank still has one index that can go out of range, in the memory
  master, so the job keeps that setting.
- Layout set-up: at 256 sets the pLRU arrays are flops, so the pLRU macros of the full build are not in
  the layout. The platform has one library for the register file macro, read for both WC and BC. Hold
  repair adds about 36,000 buffers per bank (5.5% of the area), because the minimum port delay is
  20 ps. `pipe_ing_rel_ready` leaves the bank through about 1.5 ns of logic from the tracker's entry
  state and meets the output budget only once the clock latencies on both sides are counted.
- Formal: the quiesce-progress proof (`make formal-quiesce`, outside CI) timed out at 300 s and fails.
  Drain progress is checked in simulation only, by the quiesce checker's `a_closed_drained` (1,000
  cycles). The tracker's ordering, exclusivity and once-only properties are proved only to depth 14
  (`make formal`, `trk:safety_bmc`), which covers the first few requests after reset. No proof covers
  S2 forwarding, the second lane, the S4 write or the writeback buffer's memory order.
- The quiesce checks did not catch the reconfiguration engine's idle count cut to two on a copy (a
  deliberate test bug); a cut to one was caught by `test_move_request_at_close`. By reading, no status
  path between ingress, tracker and engine has a two-cycle gap, so two may be enough, and the shipped
  six leaves four cycles of margin. This was not proved.
- Coverage: two branches stay uncovered and are not excluded (the sweep-pass wait counter holding at
  its maximum in `rwz_sf_stage_a.sv`, and a sweep BI picked with empty targets in
  `rwz_trk_sweep_bi.sv`). Verilator gives continuous assignments no line point, so the line figure
  counts procedural code only. The crossing cover points count Evicts as well as WriteBacks. Several
  cover points of the test plan are not written yet (listed there). Exclusions are line ranges, so one
  that moves onto another line goes unnoticed.
- `make ci` took 39 minutes in a clean-clone `.ci/run` on the 8-core development machine while its
  parts ran one after another. By the file times of that run, the mutants took 16 minutes (seven
  Verilator builds of the top level among them), the top-level tests 8.4 (3.1 of them the coverage
  build), the second simulator 5.3, the unit tests 4.7, lint 2.3 and the proofs 2.0. The parts now run
  side by side and the top-level mutants run on the second simulator first, but this `make ci` has not
  been timed on an unloaded machine, so the half hour it aims at is not shown yet.
- The random, target and reconfiguration modules (`test_random` but for `test_random_seed_1`,
  `test_metrics`, `test_rcfg`, `test_rcfg_random`, `test_rcfg_target`), the cover-point and close
  tests, and the bypass module's random and bandwidth tests run on Verilator only, for run time (the
  test plan gives the figures).
- The strict MOVE test checks the domain violation counter between the model's two counts. Up to 29
  requests per run can't be decided at the ports, because a BI ahead of the lookup looks like the
  request's own snoop.
- The DataE for a ReadShared seen once in `test_rcfg_reset_mid_move` during an earlier integration did
  not recur in the 16 seeds of the sweep that reached it, and its cause is unknown.
- The seed sweep (`make seeds`) ran 8 to 20 seeds per random test, not 30 (the test plan lists them).
  Its two start-state failures (seeds 4 and 7) came from the testbench driving reset after the first
  clock edge and now pass as fixed-seed cases.
- In the non-strict MOVE tests the moving core's lines of its own domain pool are all checked after the
  swap. Its lines of the shared pool are checked only until they lose coherence.
- REQ ready is conservative: a full queue of one bank holds the core's requests to both banks, and a
  full queue lets REQ ready rise only two cycles after its head is granted.
- The timing fixes add cycles away from the read-miss path: snoop answers take one more cycle, WriteBack
  lookups two more, line-data writes one more, a snoop starts and reports done one cycle later, a read
  that cannot go straight to AR enters the read queue a cycle later, and a replay moves its entry to
  WAITING a cycle later.
- While a sweep runs, one general tracker entry per bank is kept out of the credits for the next sweep
  BI, from the sweep's start until the walker reports it done. A pass that finds no sweep BI entry
  ready comes back as a revisit. In `test_rcfg_move_target` 2,136 of the 4,184 passes are revisits.
  A second kept entry, tried on a working copy and not kept, removed the waits for a kept entry but
  left the MOVE at 4,299 cycles, so the sweep is bound by its 8 sweep BIs and how long each lives (the
  architecture notes give the run). The settle step waits for whole snoop target vectors, and the
  tracker's range status stays busy for 65 cycles after each range change.
- The MOVE budget of the architecture notes (about 2,500 cycles) is below the measured figure, which
  the notes break down by step: the sweep takes nearly all of it, about half of its passes revisits.
- Bypass unit: a write piece goes to its bank only after the burst's last W beat, the read cut and the
  R side move one beat per cycle, each burst costs a one-cycle bubble, and write data leaves through
  one RAM port for both banks. Beside saturating core traffic the bypass gets about a tenth of its
  bandwidth alone, as the 17-way round robin gives it. The lanes outside a read beat's size are not
  checked by any test.
- An injected flip is overwritten when a same-set op rewrites that way within three cycles. A lookup
  with several erring ways cannot be produced through the injection registers, so counting per way is
  checked by the pipeline's unit testbench only.
- Checks that are thin: the ingress tracker credit has no test of its own, the arbiter's bound of one
  grant in 17 for each core is not checked, the header check does not compare field positions, and the
  epoch wrap of the reconfiguration unit testbench runs only with its `--long` option, not in
  `make test`.
- The message model never depends on the bypass hazard order, so a fault there is not caught by it.
  Both Murphi models are cut down to stay under five minutes; their notes say what each leaves out.
- RAM use: the line-data buffer's 8 macros per bank are half filled, the bypass RAMs about a quarter.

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
   | LLC slice: 8-way tags and decision in the lookup, pins in    |
   |   the tracker, data unit with 2 one-port data sub-arrays     |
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
- MAINT clean or clean-invalidate by address range, core or domain, in the background. The sweep
  walker issues one pass every two cycles per bank whatever the traffic: each sub-array's cursor is
  owed one pass in four cycles, and a cursor three passes behind takes its sub-array from the traffic
  lane for one cycle.
- AXI4 bypass slave with INCR, WRAP and FIXED bursts, narrow and unaligned transfers, write strobes,
  several bursts outstanding and in-order responses. Each burst is cut into line pieces that pass the
  hazard CAM of their bank.
- Last-level cache slice per bank between the tracker and the memory master: 1,024 sets by 8 ways
  (512 KiB) per bank in the full build and 256 sets (128 KiB) in the layout build, write-back,
  allocating on a core read miss and on a WriteBack, with ways pinned while an op depends on them. Tags
  and data words are under SECDED, with correction and scrub.
- MAINT with an LLC target cleans or clean-invalidates the slice over an address range. Counters give
  hits, misses and dirty evictions per bank, a register bit disables allocation, and four LLC error
  classes (tag and data, corrected and uncorrected) have their own capture and ECC injection.
- APB4 register block with an interrupt, an error log that captures the first error and counts every
  event of eight classes, and ECC error injection.
- Bound checker modules with concurrent assertions on every unit, top-level quiesce checks for MOVE and
  WINDOW, and cover points for the outcome table, the slice's outcomes, errors, commands, bypass responses and corner cases.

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
| `make test-alt` | the top-level tests listed in `ALT_TESTS` (the directed modules, the slice's directed modules and latency tests, and `test_random_seed_1`) on the second simulator, each ended by its first failed assertion |
| `make coverage` | `make test`, then the merged line and branch coverage per unit and the cover points, against the exclusions of `dv/coverage/exclusions.txt` |
| `make formal` | the SymbiYosys proofs of the formal build |
| `make mutants` | the 40 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its catching test (a top-level one on the second simulator, then on Verilator if it survives there) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | synthesis of the full build (outside CI) |
| `make pnr` | synthesis, place and route of each bank of the layout build, report check and equivalence of the routed netlist (outside CI) |
| `make netlist-sim` | the layout build's synthesized top in the second simulator: one directed test (`make netlist-test`) and the reset check from unknown state (`make netlist-reset`) (outside CI) |
| `make formal-quiesce` | the quiesce-progress proof (outside CI) |
| `make mutants-equiv` | the equivalence proofs of the four surviving mutants (outside CI) |
| `make seeds` | every random top-level test on many seeds, in parallel (outside CI) |

`tools/README.rst` lists which tool runs each step.

`make ci` runs its parts side by side under one make jobserver of `JOBS` slots (all cores by
default). The test and mutant runners take a slot for each test or mutant and start the longest
first, by the run times in `dv/tests/durations.tsv` and `dv/mutants/durations.tsv`
(`--save-durations` rewrites them), and a test with no recorded time starts first. Only the top-level
tests wait for the top-level coverage build, which compiles with `JOBS` jobs of its own. The second
simulator and the mutants start at once at a lower priority (nice 5), and the coverage report waits
for the unit and top-level tests. Each part logs to `$(BUILD)/ci/PART.log`, and the output gives the
time each part starts and ends, then a table of each part's result, seconds and CPU seconds, and the
last lines of any failed part's log. A failing part stops no other part, and `make ci` fails if any
part fails. Tests marked as long (`test_epoch_wrap`) run only when named or with `run.py --long`.

We timed `make ci` in a clean-clone `.ci/run` with an empty HOME on the 8-core development machine,
while the layout of both banks, their equivalence checks and the netlist simulation ran beside it
for all of its 34 minutes. It passed in 2,044 s (34.1 minutes) and used 160 CPU minutes. The CPU seconds add up the processes of
a part as the shell's timer counts them.

| part of `make ci` | wall time, s | CPU time, s |
|---|---|---|
| `test-top-build` (Verilator coverage build of the top level) | 541 | 651 |
| `lint` | 375 | 196 |
| `elab` | 17 | 4 |
| `test-unit` | 690 | 879 |
| `formal` | 639 | 315 |
| `test-top` | 1,495 | 4,111 |
| `test-alt` | 1,900 | 2,545 |
| `mutants` | 878 | 1,282 |
| `coverage-report` | 7 | 6 |

## Measured results

Figures from the runs of this revision on the development machine (8 cores). Targets are the
requirements'. The figures of `make test`, `make test-alt`, `make coverage`, `make formal`,
`make mutants`, `make synth`, `make pnr` and `make netlist-sim` come from runs of this revision. The
rows of `make model`, `make formal-quiesce` and `make mutants-equiv`, and the seed sweep of the
sweep-rate rows, come from release 1.1 and were not run again, and rows marked "(before the slice)"
are older. The `test_rcfg_move_target` rows come from a run of that test by name, and the mixed MOVE
rows from `dv/tests/run.py --seed N` on seeds 1 to 4. Most runs shared the
machine with the layout and with each other, so their wall times are not those of an idle machine.

| figure | target | measured | make target (test) |
|---|---|---|---|
| unloaded read miss, REQ transfer to ARVALID | 5 cycles or fewer | 5 cycles | `make test` (`test_read_miss_latency`, `test_throughput`) |
| unloaded ReadShared or ReadUnique that hits the LLC slice, REQ transfer to the first RSP transfer | 12 cycles or fewer | 11 cycles | `make test` (`test_llc_hit_latency`) |
| random ReadShared/ReadUnique from 16 cores on a footprint that the slice holds, responses per cycle per bank served without an AR | 0.6 or more | 0.711 (bank 0), 0.714 (bank 1) | `make test` (`test_llc_hit_throughput`) |
| random ReadShared/ReadUnique from 16 cores, 80-cycle memory, AR lines per cycle per bank, slice allocation off | 0.45 or more | 0.471 (bank 0), 0.473 (bank 1) | `make test` (`test_throughput`) |
| the same traffic with the slice allocating, on 131,072 lines (8 times the slice) | 0.45 or more | 0.491 (bank 0), 0.490 (bank 1) | `make test` (`test_llc_memory_port_throughput`) |
| unloaded read that misses the slice, REQ transfer to ARVALID | 5 cycles or fewer | 5 cycles | `make test` (`test_llc_read_miss_latency`) |
| MOVE of one core with 1,024 tracked lines, half dirty, 15 cores on random traffic | 6,000 cycles or fewer | 4,410 cycles (drain 6, sweep 4,370, settle 29, swap 5) | `make test` (`test_rcfg_move_target`) |
| other cores' accepted-request rate during that MOVE, against the same traffic without it | 85% or more | 101.9% (1.168 against 1.146 requests per cycle) | `make test` (`test_rcfg_move_target`) |
| sweep passes of that MOVE (no target) | none | 2,048 first passes and 983 revisits | `make test` (`test_rcfg_move_target`) |
| W channel use during that MOVE (no target) | none | 0.002 and 0.000 lines per cycle (0.000 and 0.000 without the MOVE), since the dirty lines go into the slice | `make test` (`test_rcfg_move_target`) |
| MOVE of that core while the 15 cores offer ReadShared, ReadUnique and CleanUnique (4:3:2) with probability 0.5 per cycle, with stores, releases and 4 to 30-cycle memory | 6,000 cycles or fewer | 4,479 to 4,532 cycles over seeds 1 to 4 (4,479 on seed 1) | `dv/tests/run.py --seed N`, N = 1 to 4 (`test_rcfg_move_target_mixed`) |
| other cores' accepted-request rate during that MOVE, against the same traffic without it over the same cycles, and against the 4,000 cycles before the command | 85% or more | 94.1% to 96.5%, and 104.8% to 106.1%, over seeds 1 to 4 (seed 1: 1.227 against 1.288 requests per cycle, 95.3%) | `dv/tests/run.py --seed N`, N = 1 to 4 (`test_rcfg_move_target_mixed`) |
| the same MOVE with the moving core's lines in one sub-array of each bank (all 512 dirty lines of bank 0 in its even sub-array) | 6,000 cycles or fewer | 3,685 to 3,741 cycles over seeds 1 to 4 (3,741 on seed 1) | `dv/tests/run.py --seed N`, N = 1 to 4 (`test_rcfg_move_target_mixed_one_subarray`) |
| other cores' accepted-request rate during that MOVE, against the same traffic without it over the same cycles, and against the 4,000 cycles before the command | 85% or more | 96.3% to 99.5%, and 105.9% to 107.5%, over seeds 1 to 4 (seed 1: 1.266 against 1.306 requests per cycle, 97.0%) | `dv/tests/run.py --seed N`, N = 1 to 4 (`test_rcfg_move_target_mixed_one_subarray`) |
| MOVE with every core keeping its queues full (no target beyond 6,000) | 6,000 cycles or fewer | 2,252 cycles, drain 138 | `make test` (`test_dr10_move_drain`) |
| the throughput traffic with 30% CleanUnique and shared lines, AR lines per cycle (no target) | none | 0.009, 0.010, since the slice holds its 1,024-line pool | `make test` (`test_dr9_throughput_with_snoops`) |
| bypass bandwidth alone, and beside saturating core traffic (no target) | none | 38.5 and 3.8 bytes per cycle | `make test` (`test_bypass_bandwidth`, `test_bypass_no_starvation`) |
| MAINT sweep of both banks on an idle node, command write to CMD_DONE | one set every two cycles per bank (2,048 cycles) | 2,064 cycles | `make test` (`test_maint_scope_at_ports`) |
| the same sweep beside random traffic, and with the traffic held on the even or the odd sub-array of both banks | 2,112 cycles or fewer (the tests' limit) | 2,064 (even, odd) and 2,065 (random) cycles on seed 1, 2,067 on seed 5; 2,064 on seed 54 of each; 2,064 to 2,066 on seeds 1 to 30 of each (before the slice) | `make test` (`test_sweep_rate_random_traffic`, `test_sweep_rate_one_subarray`, `test_sweep_rate_odd_subarray`, `test_sweep_rate_random_traffic_seed5`), `make seeds` |
| accepted requests per cycle on a sub-array that holds all the traffic, during three back-to-back sweeps against the same traffic without them | at most one lookup slot in four lost (the specification's bound), the tests' floor 0.70 | 0.760 (bank 0) and 0.744 (bank 1) on seed 1; 0.720 to 0.804 over 100 bank figures of 50 runs, mean 0.752 (before the slice) | `make test` (`test_sweep_loss_one_subarray`, `test_sweep_loss_odd_subarray`), `make seeds` |
| top-level suite on Verilator with assertions and coverage, random start state | all pass | 237 of 237 passed | `make test` |
| top-level tests on the second simulator with assertions | all pass | 112 passed (the directed modules in `ALT_TESTS`, the slice's directed modules and latency tests, and `test_random_seed_1`) | `make test-alt` |
| line and branch coverage of the shipped RTL, merged over unit and top-level runs | 90% each | lines 2,179 of 2,179 (100.0%), branches 1,779 of 1,779 (100.0%), with the exclusions and reasons of `dv/coverage/exclusions.txt`; per unit in `$(BUILD)/coverage` | `make coverage` |
| cover points of the test plan | every one hit | 121 of 121 hit | `make coverage` |
| proofs on the formal build | all pass | all pass: S3 ownership (k-induction), LLC decision keeping one way per line and leaving pinned ways alone, never a victim nor changed by a maintenance pass (k-induction), LLC data unit per-way op order and queue and pool bounds (k-induction on one sub-array, 2 tracker entries and 3 pool places) and entry places (abc pdr), snoop engine send, count and done once (abc pdr), tracker ordering, bypass piece order, one ACTIVE request per line and one response per admission (k-induction on 8 tracker entries, and no counterexample to depth 14 on the formal build's 16), tracker progress invariants (k-induction, 6 entries); each proof with a cover task passes its cover; 11 of 11 tasks pass | `make formal` |
| quiesce progress of a closed core within a stated bound | proved | proved for a closed core's tracker entries: gone within 40 cycles when every unit answers in the next cycle (1,318 s), and within 64 when units take up to two (its induction step in the `make formal-quiesce` run, which then reached its 2,700 s limit in the base case, and the base case in a run of its own at depth 68, 2,037 s); k-induction, 6 tracker entries, 13-bit addresses; its requests still queued in ingress and the LLC slice are not covered (Known issues) | `make formal-quiesce` |
| mutants (40 rows of 42 drawn, deliberate test faults) | all killed, at most 2 waived | 36 killed, 4 waived with reasons in `dv/mutants/waived.tsv` (`trk-06` and `trk-07` over the limit, see Known issues) | `make mutants` |
| the four surviving mutants | shown equivalent | `trk-04` and `trk-07` equivalent by the equivalence check, `rcfg-03` and `trk-06` proved by SymbiYosys miters (abc pdr) | `make mutants-equiv` |
| Murphi message model, runs messages, window, window_queued, window_open, llc_hit, llc_miss | no error within five minutes each | 519,768, 424,725, 262,045, 359,174, 362,849 and 208,134 states, no error (128, 160, 111, 103, 66 and 92 s, two runs at a time with two threads each, load average 12 to 14) | `make model` |
| Murphi pipeline model, runs pipeline, pipeline_one_way, pipeline_sweep | no error within five minutes each | 324,169, 274,836 and 440,338 states, no error (50, 56 and 52 s in the same run) | `make model` |
| synthesis of the full build, slow corner | 2,777 ps (360 MHz) | 1,103,706 cells (179,628 registers), 639,090.8 um2; met by the layout estimate (+21 ps) at the high effort that `make synth` uses (missed by 9 ps at medium on an earlier revision); before repair the pipeline, data unit, memory master, tracker, ingress and reconfiguration engine have negative slack, the worst -823.4 ps in bank 0's pipeline (below, and Known issues) | `make synth` |
| layout of each bank at 256 sets with its slice, both corners, 2,777 ps | every net routed, no DRC violation, no negative slack | both banks: every net routed, no DRC violation, worst routed setup slack +297.5 ps (bank 0, WC) and hold slack +3.0 ps (bank 1, BC) | `make pnr` |
| routed netlist of each bank against its RTL | proved equal | both banks proved equal (247 and 158 s) | `make pnr` |
| hold buffers per bank, after the clock tree and global routing | none | 6,815 and 8,234 | `make pnr` |

Worst setup slack per unit from the synthesis report of `make synth` on this revision (ideal clocks,
wires by fan-out, before any repair). The layout estimate of the same run meets 2,777 ps with 21 ps
to spare, and its latest path runs in the pipeline's lane, from an S2 op register to the S3 ECC
register (`ecc_s3_q`).

| unit | cells (bank 0 / bank 1) | worst slack, ps |
|---|---|---|
| pipeline `u_sf_pipe` | 111,299 / 110,793 | -823.4 / -332.2 |
| LLC data unit `u_llc_data` | 105,820 / 105,820 | -205.7 / -174.1 |
| memory master `u_mem_master` | 72,212 / 72,121 | -781.6 / -218.3 |
| tracker `u_trk` | 88,904 / 88,904 | -45.8 / -45.8 |
| snoop engine `u_snp_eng` | 64,404 / 64,206 | +384.9 / +423.0 |
| ingress `u_ingress` | 97,597 | -54.7 |
| response router `u_rsp_router` | 21,455 | +920.0 |
| bypass unit `u_byp` | 28,640 | +75.4 |
| register block `u_regs` | 8,509 | +424.9 |
| reconfiguration engine `u_rcfg` | 1,895 | -108.7 |
| sweep walker `u_sweep` | 1,187 | +54.5 |
| decode `u_decode` | 2,994 | +1,442.9 |
| outputs | | +701.1 |

## Physical design

`make pnr` places and routes each bank (`rwz_bank`: pipeline, tracker, snoop engine, memory master
and the LLC slice's data unit) at 256 sets per bank, the layout build, from one config file
(`flow/config.mk`) and one SDC (`syn/rwz_bank.sdc`) under the stock OpenROAD-flow-scripts on ASAP7,
with the router taking OpenROAD's place. A bank holds 90 macros: 58 register files and the 32
one-port macros of its LLC data (16 `fakeram7_256x256`, 16 `fakeram7_256x32`). The shared units
(ingress, decode, response router, registers, reconfiguration engine, sweep walker and bypass) are
not laid out; `make synth` times them at full size. The flow set-up, the earlier attempts and the
equivalence runs are in `doc/physical_design.rst`.

The LLC data macros stand in two facing columns per lane, with nothing in front of their pins for
15 um or more (`flow/macro_columns.tcl`), and the flow's macro placer places the other macros around
them. `make -j2 pnr PNR_CORES=4 SYNTH_THREADS=4` passed on bank 0 beside the CI run, and bank 1,
whose router the kernel stopped for memory in that run, passed in `make pnr-bank1 PNR_CORES=8` on
its own: every net routed, no DRC violation, no negative setup or hold slack at WC and BC at 2,777 ps,
and both routed netlists proved equal to their RTL. Routed figures come from the flow's final reports through
`flow/check_reports.py`. The minimum port delays of `syn/rwz_bank.sdc` come from the full build as
synthesized (`make port-delays`, rerun on this revision), hold has its own 20 ps uncertainty, and
hold is repaired with a 10 ps margin. Of the three runs on this revision, the first, with no hold
margin, left bank 1 at -2.9 ps of hold slack at BC, and the layout runs of this revision are in the
Physical design notes.

| figure | bank 0 | bank 1 | make target |
|---|---|---|---|
| cells, registers, area of the bank's synthesis, macros included | 446,753, 65,115, 127,311.9 um2 | 446,296, 65,117, 127,299.7 um2 | `make pnr` |
| layout estimate of synthesis | met, +15 ps | met, +2 ps | `make pnr` |
| macros, die | 90, 510.7 um square | 90, 510.7 um square | `make pnr` |
| clock tree latency and skew | 590.2 to 610.5 ps, 20.3 ps | 475.9 to 514.0 ps, 38.2 ps | `make pnr` |
| hold buffers after the clock tree, after global routing | 2,086, 4,729 | 2,673, 5,561 | `make pnr` |
| routed cells, macros, core utilisation | 546,503, 90, 53.2% | 542,456, 90, 53.1% | `make pnr` |
| DRC violations after routing, unrouted nets | 0, 0 | 0, 0 | `make pnr` |
| routed setup slack, WC / BC | +297.5 / +676.4 ps | +392.0 / +734.8 ps | `make pnr` |
| routed hold slack, WC / BC | +32.1 / +10.4 ps | +24.5 / +3.0 ps | `make pnr` |
| routed netlist against its RTL | equivalent, 247 s | equivalent, 158 s | `make pnr` |
| directed test on the layout build's synthesized top (1,108,289 cells) | pass (`test_table_read_shared_owned`, 5.3 minutes) | | `make netlist-test` |
| control outputs known from X after reset | pass, from cycle 1 to 615 | | `make netlist-reset` |

## Known issues

Each line is a missed target, a failing test, a check not run or a known weakness, with its reason.
Every feature of release 1.0 and the last-level cache slice is built, and no known issue is a data
corruption or a hang.

- Release 1.1 added the LLC slice with every feature of it built. On this revision both banks with
  their slice route with no DRC violation, meet WC and BC at 2,777 ps and are proved equal to their
  RTL. The misses, each after two attempts: `make synth` has negative slack before repair (Timing),
  and four mutants are waived against a limit of two.
- Layout of bank 1: its macro placer tried one arrangement at the default effort on release 1.1, and
  its global routing left 14,867 tracks of overflow, so the effort is raised to 3 for bank 1 alone
  (`tools/`). With no hold repair margin its hold slack at BC ended at -2.9 ps on an earlier
  revision, so the flow repairs hold with a 10 ps margin (Physical design). On this revision bank 1
  ends at +3.0 ps of hold slack at BC, inside that margin though not negative, and its synthesis
  meets the layout estimate by 2 ps. In the `make pnr` run beside CI and the netlist simulation the
  kernel stopped bank 1's router for memory (8.8 GB at its peak, on a 23 GB machine), so bank 1 was
  laid out again on its own; the equivalence check of a bank takes 12 to 14 GB.
- Mutants: four survivors are waived, two over the limit of two waivers. `trk-06` and `trk-07`,
  drawn in the tracker's pin logic, survive their unit testbench, and `make mutants-equiv` proves both
  equivalent where the node reads the changed registers, as it does for `trk-04` and `rcfg-03`. No
  test can kill an equivalent mutant and the table keeps every row, so `dv/mutants/waived.tsv` lists
  all four and `make mutants` reports the missed limit without failing. `llc_decide-03` is
  killed only by a check at its unit's ports, and cannot be seen at the node's ports (the test plan
  gives the reason).
- Timing: `make synth` of the full build has negative slack before repair at 2,777 ps (Measured
  results), although its layout estimate meets the clock by 21 ps at the high effort. At the medium
  effort the estimate missed by 9 ps on an earlier revision, which is why `make synth` maps at the
  high one; the banks of `make pnr` are mapped at medium and close timing in the layout. The worst
  units before repair are bank 0's pipeline (-823.4 ps) and memory master (-781.6 ps). The pipeline's latest paths run in
  the traffic lane's S3, from the set state through the filter victim choice and the LLC way choice,
  to the S4 data ops, the written LLC ways, the allocated-way flags and the tracker update, and the
  same S3 decision feeds the memory master's slot reservation and write order and the data unit's
  entry places. Runs of synthesis move a unit's worst slack by up to about 300 ps with no change to
  it (the two banks of one run differ by up to 563 ps here), so a figure is one run, not a bound.
  Registering the writeback slot take and the data unit's joins and fills was tried on an earlier
  revision: it brought the data unit to +57.3 and -42.2 ps, but the memory master stayed late on its
  registers fed from S3 and the data unit's order proof (`llc_data:lane`) no longer closed, so it is
  not in the design.
- LLC data pool: stage A admits an op only when its sub-array's data pool has room for what its S4
  pushes, so the pool can hold a release, request, replay or LLC MAINT pass back. The pipeline's
  release bounds (a release waits at most three cycles, at most two releases in a row) count from the
  cycle the pool has room, and the pool's own wait is bounded by an assertion at 325 cycles
  (`a_pool_hold_bounded`), a bound derived from the design, not proved. The largest wait seen in the
  random tests was 18 cycles (`test_random_seed_2`). Writes from the writeback buffer issue at most
  two in three cycles per sub-array, from line buffers read ahead of the issue (0.64 a cycle on each
  sub-array and 0.97 on both, `test_write_rate` on the formal geometry).
- LLC MAINT rate: a due pass of an LLC MAINT also waits for pool room, so the walker's lag limit and
  its checks hold for filter sweeps only. The sweep time of an LLC MAINT beside traffic is not
  measured.
- Memory-port figure: `test_throughput` takes the release's figure with slice allocation off, because
  slice hits never reach the port. With allocation on, the same traffic on its 65,536 lines gave
  0.447 and 0.456 AR lines per cycle while the node served 0.60 requests per cycle per bank, and
  `test_llc_memory_port_throughput` gives the figure with the slice allocating on 131,072 lines.
- Tests changed for the slice: tests that read memory mid-test now run an LLC clean first, or turn
  allocation off where their point is the memory port (the memory error tests, the DR9, DR15 and
  bypass order tests, `test_writeback_buffer_full`). The writers use at most 62 of a bank's 64 write
  IDs, since two writeback slots are kept for the slice's victims and maintenance writes, so
  `test_writeback_buffer_full` now counts the buffer full at 62 open writes. In
  `test_dr18_release_on_held_subarray` a request can be looked up after the WriteBack it was meant to
  cross, and then gets DataE; the test counts the crossings and fails if none crossed (2 to 5 of 8 on
  seeds 1 to 4).
- A way that the op ahead in one set kept used to take that op's LLC range vector, which could come
  from the previous command's scope, so the first passes of an LLC MAINT could clean or keep ways by
  the old range. It now takes the op's own S2 compare. The fault was found by reading, and no test
  targets it.

- LLC data unit, as built alone: synthesized on its own (a scratch run of the synthesis script, full
  build, at the earlier 2,780 ps clock) it met the clock before repair by +229.4 and +275.3 ps per lane, because the RAM wrapper
  registers each macro row's inputs (read latency two). An unloaded hit read issues in its S4 cycle
  when its queue is empty and offers its line 3 cycles after S4; in the full build's synthesis that
  early issue leaves the array input registers +1,150.6 ps before repair. Its fill buffer keeps
  first beats per entry in a 64 x 256-bit array that the RAM table of the architecture notes does not
  list, because R may interleave IDs. Back-to-back hit reads peak at one in two cycles per sub-array,
  0.62 lines per cycle on the formal geometry and 0.94 on the full one (`test_hit_read_rate`, budget
  0.6; 0.63 and 0.93 before the early issue).

- Sweep walker: the specification's sweep time of two cycles a pass plus the lag limit is measured
  only on sweeps without revisits (2,064 to 2,066 cycles for 1,024 passes per bank); with revisits it
  is seen only in the MOVE figures (4,370 sweep cycles for 3,031 passes, where the sweep BIs bound
  the sweep), and no assertion bounds it. A filter revisit waits for the tracker's room flag, which
  counts every pass between S1 and S3 as taking a sweep BI, so a sweep bound by its sweep BIs runs
  longer than one whose revisits spin would (3,685 to 3,741 cycles for the one-sub-array MOVE,
  against 3,313 to 3,368 on a revision with the line buffers and without the hold). The flag is also
  low in the cycle after a sweep pass was in S1, which is the bank's next pass cycle, so while the
  other cursor takes a pass in every pass cycle, a cursor with only revisits left waits until that
  cursor pauses or finishes its rows. This was found by reading; no test measures how long such a
  wait lasts.
  While one cursor is blocked but not done, the other is still owed only one pass in four, and once
  one cursor is done, traffic held on the other sub-array loses one slot in two for the passes still
  owed. The even and odd sweep tests use the same draws apart from parity, so they add only a check of
  parity. Over 50 runs the lowest accepted-request ratio of the loss tests was 0.720, about 3.5
  standard deviations below the mean and 0.02 above the tests' floor.
- Sweep lag: the walker's lag bound is checked against a count that, as Sweep rate says, owes a
  cursor nothing while it has nothing to offer, and the lag checker keeps that count the same way as
  the cursor. The walker's failing input (back-to-back filter MAINTs over held lines with every
  request slot busy) is reproduced by `test_sweep_lag_revisits` in the reconfiguration unit
  testbench, where stage A is a Python model of the specification's pass rules, not at the top
  level. The long full-build random run in which the old walker broke the bound was not repeated.
- The seed sweep (`make seeds`) ran seeds 1 to 30 of every random top-level test over two sweeps, and
  a third sweep ran seeds 31 to 52 or 53, before the slice (the test plan lists the runs). Since the
  MAINT fix every failure was a start state that fired the quiesce checker or the snoop engine's
  property checker at time 0, before the first reset (seeds 10, 15, 24, 27, 37, 47 and 49). Those
  checkers are now armed at the first reset, and the fixed-seed cases of seeds 24, 27 and 37 pass;
  seeds 10, 15, 47 and 49 were not rerun. With the slice, the sweep ran seeds 54 to 59 of the slice's
  six random tests and seed 54 of 17 other random tests, 53 runs, all passing, on a machine loaded by
  the layout. `test_rcfg_random_move`, `test_rcfg_random_move_strict`, `test_rcfg_random_maint` and
  `test_bypass_reset_mid_traffic` were not swept with the slice.
- Formal: the tracker's unbounded proofs run on cut-down configuration packages (8 entries for
  ordering, exclusivity and once-only, 6 entries and 13-bit addresses for quiesce). On the formal
  build's 16 entries the same properties are bounded to depth 14 (`trk:safety_bmc`). The quiesce proof
  covers the closed core's tracker entries, not its requests still queued in ingress (checked in
  simulation only, by the quiesce checker's `a_closed_drained` within 66 taken offers of the bank),
  and leaves out sweep BIs, the second lane, the LLC slice (its inputs are tied to no hit and no pin,
  and the data unit never answers) and units slower than two cycles. `make formal-quiesce` runs
  outside CI.
  On this revision its 40-cycle bound passed in 1,318 s under a load average near 30, and the 64-cycle
  bound with units answering in two cycles passed its induction step but reached the task's 2,700 s
  limit in the base case at step 54 of 68, so `make formal-quiesce` failed. That base case passed in a
  run of its own (2,037 s, depth 68, no limit), so the bound holds across the two runs. The tracker's
  safety proofs now let a replay offer wait for a stalled stage A, as stage A can, and the quiesce
  tasks still take it at once; `make formal-quiesce` ran before that harness change, which does not
  touch the quiesce tasks' assumptions. No proof covers S2 forwarding, the S4 write or the writeback
  buffer's memory order.
- Formal, LLC data unit: the order and bound proofs cover one sub-array with 2 tracker entries and 3
  pool places (a queue of 5), and the place proof the whole unit with every op on the even sub-array.
  The arrays' read data and the line decoder are cut, so data values and the SECDED code are not
  proved. The unit keeps push order on each way. That a later op also runs in lookup order rests on
  the pin of its way, which is proved on the decision only for victims and maintenance passes, and
  in simulation for the rest. On the formal build's sizes abc pdr did not finish in 15 minutes.
- Layout: at 256 sets the pLRU arrays are flops, so the pLRU macros of the full build are not in the
  layout. The platform has one library for each macro, read for both WC and BC. Before the slice,
  routed hold at BC was met by +8.8 and +9.7 ps with no repair margin, and with the slice by +10.0 and
  +10.1 ps. The bank outputs whose logic exceeds a
  third of the period (927 ps), before and after this revision's changes, are listed in
  `doc/physical_design.rst` (Logic depth at the outputs); with the project's constraints each meets its
  output budget, and with the budget set to exactly 927 ps each meets it by 304 ps or more.
- The quiesce checks did not catch the reconfiguration engine's idle count cut to two on a copy (a
  deliberate test bug); a cut to one was caught by `test_move_request_at_close`. By reading, no status
  path between ingress, tracker and engine has a two-cycle gap, so two may be enough, and the shipped
  six leaves four cycles of margin. This was not proved.
- Coverage: Verilator gives continuous assignments no line point, so the line figure counts procedural
  code only. Besides the checkers and the macro model, the exclusions are three functions that run only
  at elaboration, three default arms that only keep a case full, and two unreachable branch arms.
  The unreachable arms and the default arm of the traffic lane's LLC op class each have an assertion
  that they are never taken. One LLC point, the scrub skipped for a younger write, is reached by
  `test_cover_llc_scrub_skipped_for_writeback` alone, and `cover_llc_comp_miss` only by a random test
  on its fixed seed.
- CI time: `make ci` took 34.1 minutes in this revision's clean-clone run on a machine that also ran
  the layout of both banks, against the requirement's aim of half an hour and within its limit of an
  hour. The second simulator's list (1,900 s) is the longest part, and no run on an idle machine was
  timed.
- The random, target and reconfiguration modules (`test_random` but for `test_random_seed_1`,
  `test_metrics`, `test_rcfg`, `test_rcfg_random`, `test_rcfg_target`), the cover-point and close
  tests, the specification tests but `test_spec_narrow_read_lanes`, the MAINT scope, MOVE swap,
  release path and codeword tests, the bypass module's random and bandwidth tests, and the LLC
  modules `test_llc_bypass`, `test_llc_maint`, `test_llc_registers`, `test_llc_plan`,
  `test_llc_random` and `test_llc_metrics` (but for its two latency tests) run on Verilator only, for
  run time (the test plan gives the figures). Every directed LLC module passed on the second simulator
  when run once by name (test plan).
- The epoch wrap is checked only by long tests outside `make test`: `test_epoch_wrap` (655,920 cycles,
  339 to 660 s), run by name or with `dv/tests/run.py --long`, and the reconfiguration unit
  testbench's `--long` option.
- The strict MOVE test checks the domain violation counter between the model's two counts. Up to 29
  requests per run can't be decided at the ports, because a BI ahead of the lookup looks like the
  request's own snoop.
- The DataE for a ReadShared seen once in `test_rcfg_reset_mid_move` during an earlier integration did
  not recur in the 24 seeds of the sweeps that reached it, and its cause is unknown.
- In the non-strict MOVE tests the moving core's lines of its own domain pool are all checked after the
  swap. Its lines of the shared pool are checked only until they lose coherence.
- The error latencies of the specification are checked on an idle node only (`test_spec_error_latency`).
  The waits behind queued events, and tag errors found by a release lookup or a sweep pass, are not
  timed by a test.
- The fewest-sharers bias of replacement is checked by the pipeline's unit testbench only. At the top
  level `test_dr11_replacement_bias` checks that the line just filled is not the next victim, since the
  specification leaves the victim choice free.
- REQ ready is conservative: a full queue of one bank holds the core's requests to both banks, and a
  full queue lets REQ ready rise only two cycles after its head is granted.
- The timing fixes add cycles away from the read-miss path: snoop answers take one more cycle, WriteBack
  lookups two more, line-data writes one more, a snoop starts and reports done one cycle later, a read
  that cannot go straight to AR enters the read queue a cycle later, and a replay moves its entry to
  WAITING a cycle later. This revision adds two more: a parked entry is offered for replay from a
  register, one cycle after it becomes ready, and a writeback-buffer slot's AW leaves one cycle after
  the slot becomes ready, because the next slot is picked a cycle ahead. A snoop answer beat that is
  dirty but goes to no sink (unexpected, or not data) now waits for room in the writeback queue, where
  it used to pass, so that SRSP ready comes from that queue's registered room and the beat's own dirty
  bit alone.
- The lookup derives a new entry's sharer count from the hit way's stored count rather than counting
  the new presence vector, which is exact only while every way's count matches its presence bits. That
  holds by construction, and no checker asserts it.
- While a sweep runs, one general tracker entry per bank is kept out of the credits for the next sweep
  BI, from the sweep's start until the walker reports it done. A pass that finds no sweep BI entry
  ready comes back as a revisit, 983 of the 3,031 passes in `test_rcfg_move_target`. A second kept
  entry, tried on a working copy and not kept, left the MOVE at 4,299 cycles, so the sweep is bound by
  its 8 sweep BIs and how long each lives (the architecture notes give the run). The settle step waits
  for whole snoop target vectors, and the tracker's range status stays busy for 65 cycles after each
  range change.
- The MOVE budget of the architecture notes (about 2,500 cycles) is below the measured figure, which
  the notes break down by step: the sweep takes nearly all of it.
- The mixed MOVE tests run their traffic twice from reset, first without the command and then with
  it, and check that the two runs accept the same requests up to the command. Their rate is still
  rising when the command is written (on seed 1 of the one-sub-array test the 500-cycle bins of the
  4,000 cycles before the command run 1.10 to 1.29 requests per cycle, and those after the MOVE 1.36
  to 1.41). The cause was not traced; the traffic's footprint is the slice's capacity. The ratio
  against the 4,000 cycles before the command is therefore above 100%, and the one against the same
  cycles without the MOVE is the lower figure. Both are checked against 85%.
- Checker arming: the bound checkers arm at the first falling edge of their reset. The unit
  testbenches of the bypass unit, ingress, response router, snoop engine, memory master, register
  block, tracker and LLC data unit drive reset low from time zero, so their first test, or a test run
  alone, runs with those checkers off (the pipeline's testbench now starts reset high for 1 ns, and
  the reconfiguration unit's already did). At the top level 42 of the 43 reset-gated checkers watch
  the synchronized reset, which falls only if the synchronizer's flop starts at 1. Of 16 seeds run
  with a probe that printed each checker's arming, seeds 4, 6, 9, 13, 19 and 29 left those checkers
  off for the whole test, and `test_random_seed_1_seed4` and `test_rcfg_random_maint_seed9` passed
  that way. The same holds for `test_rcfg_random_maint_seed4`, `_seed13`, `_seed19` and `_seed29` by
  the same start state, which were not run with the probe. The arming was not changed here.
- LLC clean-invalidate beside crowded traffic: with every core requesting in every cycle on 16 lines
  in each of 8 sets, an LLC clean-invalidate took up to about 19,000 cycles, because after the walk
  it revisits a set about once in 10 cycles until the set's pinned ways clear. The specification
  gives no time bound for it, and its revisits end only as the traffic lets the pins end.
  `test_llc_maint_crowded_window` therefore runs cleans only, and `test_llc_maint_held_subarray_pool`
  mixes both on 12 lines a set.
- Bypass unit: a write piece goes to its bank only after the burst's last W beat, the read cut and the
  R side move one beat per cycle, each burst costs a one-cycle bubble, and write data leaves through
  one RAM port for both banks. Beside saturating core traffic the bypass gets about a tenth of its
  bandwidth alone, as the 17-way round robin gives it.
- An injected flip is overwritten when a same-set op rewrites that way within three cycles. A lookup
  with several erring ways cannot be produced through the injection registers, so counting per way is
  checked by the pipeline's unit testbench only.
- The message model never depends on the bypass hazard order, so a fault there is not caught by it.
  The pipeline model lets a victim BI and a sweep BI of one line both be active, so the rule that one
  entry of a line snoops at a time is checked by directed tests only. Both Murphi models are cut down
  to stay under five minutes; their notes say what each leaves out. The message model's slice runs
  leave out LLC MAINT, the slice's errors and the data unit's queues.
- Both Murphi models are cut to stay within `make model`'s five-minute limit. In the message model
  core 0 never stores to its side line except in the `window` run, so WriteBacks, dirty snoop data
  and dirty victims are checked on line 0 only. In the `pipeline` and `pipeline_sweep` runs a core has
  either a request or a release outstanding, never both, so a core's own release never crosses its
  own request there; `pipeline_one_way` keeps that overlap. A few counterexamples recorded in the test
  plan were not rerun on the cut models (the test plan says which). The model runs were timed at a
  load average of 12 to 14, not on an idle machine.
- RAM use: the line-data buffer's 8 macros per bank are half filled, the bypass RAMs about a quarter.

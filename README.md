# Ruwenzori-SF

Ruwenzori-SF is the coherence home node of a 16-core baseband DSP cluster. It keeps an inclusive snoop
filter of 32,768 entries in two address-interleaved banks, orders every access to a line through a
64-entry transaction tracker per bank, snoops the cores that hold a line, forwards dirty data from an
owner straight to the requester, and reads and writes memory through one 256-bit AXI4 master per bank.
The node runs on one clock (360 MHz in the ASAP7 reference flow) with one active-low reset.

```
 16 cores: REQ REL SRSP in, SNP RSP out      bypass AXI4 slave (held)     APB4 (held)
        |                                            |                        |
   ingress: per-core per-bank queues, bank arbiters  |                   registers (later)
   decode: requester domain                          |
   init walk                                         |
        |                                            |
   +------------------ bank 0 (bank 1 the same) ---------------+
   | snoop-filter pipeline A S1 S2 S3 S4                        |
   |   2 sub-arrays x 512 sets x 16 ways, SECDED, pLRU          |
   | transaction tracker: 60 general + 4 BI entries, hazard CAM |
   | snoop engine: per-target sends, release-seen bits          |
   | memory master: read queue, line-data and writeback buffers +--> AXI4 master mem0_* / mem1_*
   +------------------------------------------------------------+
        |
   response router --> RSP and SNP to the 16 cores
```

## Features

- 16 core ports on our own channel protocol (REQ, REL, SRSP in; SNP, RSP out), 256-bit data in two beats.
- Inclusive filter, 2 banks x 1,024 sets x 16 ways, each entry under a (48,41) SECDED code with
  correction and scrub. Replacement takes an invalid way, else the fewest-sharers way inside the pLRU
  root's older half.
- Fixed four-stage lookup at one op per cycle with forwarding between same-set ops, and eager update.
- 64 tracker entries per bank with an address-hazard CAM, park and replay with wake notes, and 4 entries
  reserved for back-invalidations, handed out in age order.
- Snoop multicast to presence AND domain mask (strict mode snoops out-of-domain holders too), dirty data
  forwarded to the requester and written back, WriteBack crossing a snoop resolved with release-seen bits.
- One AXI4 master per bank, 64 reads outstanding, a 64-line writeback buffer, per-line memory ordering.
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
| `dv/` | cocotb testbench (`env/`, `tests/`), unit testbenches (`unit/`), mutant draw script |
| `doc/` | specification and engineering notes |
| `model/` | Murphi models of the protocol |
| `syn/` | clock and port constraints |
| `sw/` | register header |
| `tools/` | commands of the synthesis, second-simulator, routing and equivalence tools, with their versions |

## Running

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`. `.ci/run` installs
the Python packages into a virtual environment and calls it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds with checkers; waivers with reasons in `rtl/lint/waivers.vlt` and next to the code |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | model self-tests, unit testbenches, and the top-level suite on Verilator with assertions on |
| `make test-alt` | the top-level suite on the second simulator |
| `make model` | the Murphi models (outside CI, about 3 minutes) |
| `make synth` | synthesis of the full build (outside CI) |

`tools/README.rst` lists which tool runs each step.

## Measured results

Figures from the runs of this revision on the development machine (8 cores). Targets are the
requirements'.

| figure | target | measured | make target (test) |
|---|---|---|---|
| unloaded read miss, REQ transfer to ARVALID | 5 cycles or fewer | 5 cycles | `make test` (`test_read_miss_latency`) |
| random ReadShared/ReadUnique from 16 cores, 80-cycle memory, AR lines per cycle per bank | 0.45 or more | 0.406 (bank 0), 0.427 (bank 1): **missed** | `make test` (`test_throughput`) |
| the same with 30% CleanUnique and shared lines (no target) | none | 0.355, 0.325 | `make test` (`test_dr9_throughput_with_snoops`) |
| top-level suite on Verilator with assertions, random start state | all pass | 47 passed, 3 known issues below | `make test` |
| directed modules on the second simulator with assertions | all pass | 38 passed | `make test-alt` |
| mutants (21 drawn so far, deliberate test faults) | all killed, at most 2 waived | 19 killed, 2 waived with reasons in `dv/mutants/waived.tsv` | `make mutants` |
| Murphi message model | no error | 1,795,425 states, no error | `make model` |
| Murphi pipeline model (2 ways, and 1 way) | no error | 3,880,430 and 293,776 states, no error | `make model` |
| synthesis of the full build, slow corner | 2.78 ns | 491,687 cells, 129,305 um2, met by the layout estimate (+33 ps) | `make synth` |

The AR-lines figure misses its target after two attempts. It was 0.39 and 0.38 per bank before the
response path was widened, and the table gives the best figure. The lookup lane is the limit: stage A is busy 99.5% of cycles in that test, because
each fill also brings a release and about a fifth of requests take their data from an owner and issue
no read (`doc/architecture.rst`, Budgets).

## Known issues

Each line is a missed target, a failing test or a feature not yet built, with its reason.

- `test_throughput`: 0.406 and 0.427 AR lines per cycle per bank against 0.45. One lookup per cycle
  cannot carry the requests and releases this traffic needs (about 1.02 per cycle). A second lane for
  releases on the idle sub-array, shared with the sweep, is the planned fix.
- `test_registers_after_reset`: the register block is not built, so every APB transfer answers PSLVERR.
- `test_dr8_set_full_during_move`: the reconfiguration engine and the register block are not built, so
  MOVE cannot be issued.
- Not built yet: the register block and interrupt (APB answers PSLVERR, `node_irq` is low), the error
  log and counters (units raise error events that nothing records yet), ECC error injection, the
  reconfiguration engine (MOVE, WINDOW, MAINT), the sweep lane of the pipeline, and the non-coherent
  bypass (the bypass slave never raises ready). Their ports are final and held inactive.
- Not run yet: line and branch coverage, SymbiYosys proofs, `make pnr` and the equivalence check of
  routed netlists, and the reconfiguration target (MOVE within 6,000 cycles).
- Timing: synthesis meets 2.78 ns by its layout estimate, but its netlist timing (ideal clocks, before
  repair) has the memory master about 490 ps short and the snoop engine about 190 ps short. The worst
  path runs from the snoop-response staging in ingress through the snoop engine into the writeback
  buffer's per-line dependency registers. It needs a register stage on that path before layout.
- `node_core_req_ready` depends on the address bit of the offered request (the bank queue it maps to),
  a combinational path from a core input to a core output. A core must not change its offer while it
  waits.
- One ECC event is logged per lookup. Other erring ways of the same lookup are scrubbed but not
  logged, so the error counters will undercount.
- The RelComp queues hold four RelComps per core and bank, which relies on the four-release limit. A
  core that breaks that limit can lose a RelComp.
- Mutant `rsp-03` (the router's RelComp turn) survives every test and is waived without a proof of
  equivalence, because today's trackers never offer one core a response on every free cycle.
- The line-data buffer uses 8 macros per bank, each half filled, to read a whole line per cycle.
- The Murphi models are cut down to stay under five minutes. `doc/model_messages.rst` and
  `doc/model_pipeline.rst` say what each leaves out.

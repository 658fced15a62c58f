Physical design
===============

Each bank (``rwz_bank``: pipeline, tracker, snoop engine, memory master and
the LLC slice's data unit) is
placed and routed at 256 sets per bank, which is the layout build of
``rtl/rwz_layout.f`` with ``rtl/pkg/rwz_cfg_layout_pkg.sv``. ``make pnr``
synthesizes the bank against ``syn/rwz_bank.sdc`` and then runs the stock
OpenROAD-flow-scripts on the ASAP7 platform from ``$(FLOW_HOME)`` with
``flow/config.mk``. The synthesized netlist enters the flow as
``SYNTH_NETLIST_FILES``, and the router takes OpenROAD's place
(``tools/README.rst`` names the tools). The shared units (ingress, decode,
response router, registers, reconfiguration engine, sweep walker and bypass)
are not laid out. They are timed at full size by ``make synth`` only.

The two banks are one module with parameter ``BANK``, which sets the bank bit
of line addresses, snoop tags and error records. Both are synthesized, laid
out, checked and proved, one after the other (``PNR_BANKS = 0 1``,
``PNR_CORES = 4``). ``make -j2 pnr PNR_CORES=3`` runs them side by side.

Flow set-up
-----------

- Corners WC and BC (``CORNER = WC``, ``CORNERS = WC BC``), each with its RVT
  cell libraries and the macro library. The platform gives the macro one
  library only, so the same file serves both corners.
- Every two-port array over 4,096 bits goes through ``rtl/lib/rwz_ram_1r1w.sv``
  to the platform's ``fakeregfile_128x64`` (one read and one write port, bit
  write mask), and the LLC data sub-arrays go through ``rtl/lib/rwz_ram_1p.sv``
  to the one-port ``fakeram7_256x256`` and ``fakeram7_256x32``. All three are
  listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, with
  ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``. The pLRU arrays
  of the filter and the LLC stay in flops at 256 sets. The macros' simulation
  models are our own (``rtl/models/``).
- A bank holds 90 macros, as synthesis counts them:

  .. list-table::
     :header-rows: 1

     * - Array
       - Macro
       - Count
     * - filter tag, two sub-arrays
       - ``fakeregfile_128x64``
       - 26
     * - LLC tag, two sub-arrays
       - ``fakeregfile_128x64``
       - 10
     * - line-data buffer
       - ``fakeregfile_128x64``
       - 8
     * - writeback buffer, data and strobes
       - ``fakeregfile_128x64``
       - 10
     * - LLC fill buffer
       - ``fakeregfile_128x64``
       - 4
     * - LLC data, two sub-arrays
       - ``fakeram7_256x256``
       - 16
     * - LLC check bits, two sub-arrays
       - ``fakeram7_256x32``
       - 16

- The core is sized by ``CORE_UTILIZATION = 50`` with an aspect ratio of 1,
  which gives a die of 508 um by 508 um. The data macros are about half of the
  bank's area, and at 50% the cells keep roughly the density of the banks
  before the slice in the space that the macros and halos leave.
- ``flow/macro_columns.tcl`` (``MACRO_PLACEMENT_TCL``) places the 16 LLC data
  macros before the macro placer runs. Each lane's sub-array takes two
  columns of four, lane 0 at the left edge of the core and the left half of a
  back-to-back pair at its centre, lane 1 at the right half of that pair and
  the right edge, so the two columns of a lane face each other across the
  lane's cells with their pin edges. A hard placement blockage 15 um wide in
  front of each column's pin edge keeps the macro placer from putting another
  macro there. ``flow/macro_align.tcl`` removes the blockages after macro
  placement, because taps and end caps go there.
- The flow's macro placer places the other 74 macros around the data
  columns. It tries more arrangements at a higher effort, which the layout
  settings in ``tools/`` give per bank (1 for bank 0, 3 for bank 1, see Run
  with the LLC slice).
- One clock of 2,777 ps (360 MHz), with 50 ps of uncertainty for setup and 20 ps for
  hold. Every input and output port has a maximum delay of 30% of the period
  and a minimum delay of its own group (see Port constraints), counted from
  the clock at a register of the bank, because the units across the ports
  hang on the same tree.
- The clock tree is built to a skew limit of 60 ps.
- After macro placement, ``flow/macro_align.tcl`` moves each macro along x by
  less than 0.1 um, so that an M5 track lies 16 nm outside its pin edge and no
  M3 track lies 2 to 16 nm inside it (see below). The one-port macros have the
  register file's pin geometry (24 nm M4 pins along one side edge, M4 rails
  ending 48 nm inside it), so the hook treats them alike. The halo stays at
  2 um, and the power grid is the platform's.
- Hold is repaired after the clock tree and after global routing with a
  10 ps margin (``HOLD_SLACK_MARGIN = 10``), because detailed routing moves
  hold at BC by a few picoseconds after the last repair (see Run at 2,777 ps).
- After detailed routing, ``flow/route_check.tcl`` runs the router's own
  mending pass (``ROUTE_MEND_TCL``, set in ``tools/``) on what the router left
  when its count of violations stopped falling, and then writes the DRC report
  again from a check of the whole routed design.
- Each bank's flow runs serially inside ``make`` (``-j1``), because the flow
  scripts' floorplan rules race under ``make -j``.
- The reset leaves synthesis as one unbuffered net to every register. From the
  floorplan through placement a hook (``flow/reset_untimed.tcl``) takes it out
  of timing, so that the floorplan repair and the timing-driven placement see
  data paths only. From clock tree synthesis on, after the placer's repair has
  buffered it, ``flow/reset_timed.tcl`` times it again like any other input.

A bank passes when every net is routed, the router reports no DRC violation,
and setup and hold slack are zero or more at WC and at BC.
``flow/check_reports.py`` reads the report that ``flow/signoff_report.tcl``
writes at the end of the flow and the router's DRC report, and fails on a
missing report or figure, a line it cannot read, a negative slack, a violation
or an unrouted net. The equivalence checker then proves the routed netlist of
the bank equal to its RTL, and only a proof passes. An undecided answer after
``EQUIV_BUDGET_S`` (2,700 s) fails.

Port constraints
----------------

The bank's ports face the shared units of the node, and the AXI master faces
the AXI peer. The minimum port delays come from the full build as
synthesized. ``make port-delays`` reads the netlist of ``make synth`` with
OpenSTA at BC, with ideal clocks and no wires, and writes for every port of
each bank:

- at an input, the earliest arrival from a register of the shared units or
  from a port of the node at the node's own minimum input delay. The
  registers and macros of the banks launch nothing in this run.
- at an output, the latest hold requirement that a register of the shared
  units or a port of the node puts on it, with the clock at zero. A path that
  enters a bank again is false in this run.

Synthesis of the full build optimises across the border of the bank, so its
netlist names the bank's ports ``_port0_`` and on, and moves some logic across
them. The script therefore traces each port through the top's own cells to the
unit on the far side, and the SDC groups ports by the name that our naming
convention gives that unit. Each group takes the lowest figure of the runs
below, rounded toward the stricter side. The figures are from ``make
port-delays`` on the netlist of ``make synth`` of release 1.1, of the 360 MHz
revision at the medium and at the high effort, and of this revision at the
high effort, both banks together. A bit
traced to several units counts in each, and the bit counts are those of
release 1.1.

.. list-table::
   :header-rows: 1

   * - Ports
     - Far side
     - Bits
     - Earliest arrival, release 1.1 / 360 MHz medium / high / this revision, ps
     - Minimum input delay, ps
   * - ``ing_*``
     - ingress
     - 5,055
     - 31.2 / 31.1 / 30.8 / 30.8
     - 30
   * - ``dec_*``
     - decode
     - 515
     - 36.0 / 39.0 / 35.9 / 35.9
     - 35
   * - ``swp_*``
     - sweep walker
     - 329
     - 31.6 / 31.6 / 31.6 / 31.6
     - 31
   * - ``rcfg_*``
     - reconfiguration engine
     - 228
     - 50.6 / 61.4 / 60.2 / 66.7
     - 50
   * - ``reg_*``
     - registers
     - 98
     - 44.8 / 37.7 / 39.9 / 41.2
     - 37
   * - ``byp_*``
     - bypass
     - 1,686
     - 31.6 / 32.1 / 32.9 / 31.6
     - 31
   * - ``rtr_*``
     - response router
     - 353
     - 33.2 / 31.2 / 25.6 / 24.7
     - 24
   * - ``rtr_snp_snp_ready``
     - core SNP ready port, one gate of the router
     - 58
     - 20.0 / 20.0 / 20.0 / 20.0
     - 20
   * - ``rst_n``
     - reset synchronizer
     - 2
     - 40,025.2 / 44,769.1 / 44,769.1 / 44,809.8
     - 24
   * - ``m_axi_*``
     - AXI peer
     - 556
     - 20.0 / 20.0 / 20.0 / 20.0
     - 20

.. list-table::
   :header-rows: 1

   * - Ports
     - Far side
     - Bits
     - Latest hold requirement, release 1.1 / 360 MHz medium / high / this revision, ps
     - Minimum output delay, ps
   * - ``*_byp_*``
     - bypass (write port of its RAM macro)
     - 580
     - +32.7 / +32.3 / +32.6 / +32.6
     - -33
   * - ``*_ing_*``
     - ingress
     - 23
     - -13.8 / -15.3 / -13.6 / -12.9
     - 5
   * - ``*_swp_*``
     - sweep walker
     - 41
     - -13.8 / -7.7 / -7.3 / -7.7
     - 5
   * - ``*_rcfg_*``
     - reconfiguration engine
     - 67
     - -13.8 / -15.7 / -13.6 / -12.9
     - 5
   * - ``*_reg_*``, ``bank_err*``
     - registers
     - 653
     - -9.6 / +1.6 / +1.6 / +1.6
     - -2
   * - ``*_rtr_*``
     - response router, and the core SNP ports through it
     - 1,127 and 1,376
     - -7.1 and -25.8 / -6.1 and -20.6 / -6.7 and -12.7 / -6.7 and -15.8
     - 5
   * - not traced to a unit
     - logic of the top more than 8 cells deep
     - 2,071
     - -9.4 / -6.1 / -7.1 / -12.9
     - 5
   * - ``m_axi_*``
     - AXI peer
     - 750
     - -20.0 (-41.5, -41.6 and -41.3 on ``m_axi_rready``)
     - 20

Notes on the figures:

- The AXI ports pass straight to the node's ports, so they keep the node's own
  port delays (``syn/rwz_top.sdc``), 20 ps minimum each way.
- The output bits that the trace did not follow to a unit have a requirement
  close to the router's, so every output group but the bypass and the
  registers takes the router's 5 ps. Some outputs into the register block
  reach its registers through a short path on this revision, so that group
  takes -2 ps. The input bits that it did not follow (300 bits, earliest
  50.0 ps, on the 360 MHz revision, and 186 bits at 51.2 ps on this one, from
  ingress registers) are later than every group but the
  reconfiguration engine's, which takes 50 ps.
- 1,639 input bits have no path from a shared register at all. They are the
  top's buffer trees on nets of the banks' own registers, and router inputs
  that follow the bank's own outputs (``rtr_mem_ldb_rd_entry`` is
  ``trk_rtr_rsp`` passed through). The router group and the reset take 24 ps,
  below the earliest register output of any group (24.7 ps, the router's), to
  cover them.
- The reset net is one unbuffered net in the full build, hence its arrival of
  about 40 ns there.
- Outputs into the bypass unit reach the write port of its RAM macro, whose
  hold time is 50 ps, so their minimum output delay is negative and the bank
  must hold them.

Hold has an uncertainty of its own. A hold check launches and captures on one
clock edge, so jitter drops out of it, and from clock tree synthesis on the
bank's own skew is timed. The 20 ps left cover the offset between the
reference register and the registers across the ports, which the bank's tree
does not see.

Macro pin access
----------------

The register file macro has its 210 signal pins on M4 along one side edge,
each 24 nm wide, and its own M4 supply rails end 48 nm inside that edge. In
the second attempt, bank 1's detailed routing stopped with 3,052 violations in
its report, and 2,991 of them lay within 0.25 um of the pin edges of 8 of its
39 macros, spread along the whole of each edge whatever the macro's
orientation or neighbours, while no other macro had more than 8. What set the 8 edges
apart was where the routing tracks fell. On each of them an M5 track lay 3 to
15 nm inside the pin edge, while on the clean edges the nearest M5 track lay
between 11 nm outside and 1 nm inside, or 15 to 32 nm inside. The standard
cell grid's M5 straps lay near none of the 8 edges and over the pins of two
clean ones.

We then took three steps:

- Bank 1's clock tree result of the second attempt, rerouted with every macro
  moved so that an M5 track lies 16 nm outside its pin edge, stopped with 88
  violations, 79 of them at one macro.
- The third attempt ran both banks through the whole flow with that move
  (bank 0 also had a power grid of its own that kept every M5 strap 2 um from
  the pin edges, which made no difference). Detailed routing stopped with 303
  violations in bank 0 and 247 in bank 1. Of these, 297 lay at the pin edges
  of 4 macros in bank 0 and 228 at 2 macros in bank 1. Each of the 6 had an
  M3 track 11 nm inside its pin edge, as had the one macro left in the
  reroute. With the M5 track in place, the M3 tracks fall 1, 7 or 13 nm
  outside, or 5, 11 or 17 nm inside a pin edge, and no edge at a position
  other than 11 nm had more than 7 violations.
- Bank 1's clock tree result of the third attempt, rerouted with the macros
  also moved off those M3 positions (8 macros moved by a further 48 nm), left
  no violation at any pin edge. The 44 left were all on the supply rails of one
  macro, whose power grid vias had been placed before the move. In the flow
  the move comes before the power grid.
- The fourth run took both banks through the whole flow with both moves.
  Detailed routing ended with no violation in either bank (see Results).

Results
-------

At 2,777 ps (360 MHz), with the LLC slices, a 10 ps hold repair margin and
this revision's minimum port delays, both banks routed with no DRC violation
and no unrouted net, met setup and hold at WC and at BC, and were proved equal
to their RTL (Runs of this revision). On the 360 MHz revision before it, a
run with no hold margin left bank 1 at -2.9 ps of hold slack at BC. The runs with
the slice at 2,780 ps met both corners, but the equivalence checker gave no
answer there, and an earlier attempt with the slice, on the RTL before the
pipeline's timing changes, was stopped in global routing.
Without the slice, both banks routed cleanly, met both corners and were proved
equal to their RTL. That run was made with the port delays and hold
uncertainty of ``syn/rwz_bank.sdc`` and no hold repair margin. The release run
was made on the released RTL with the earlier constraints. The two runs after
it were made on the RTL before the last read-through and the tracker's
free-pick change, and show what the hold margin changed.

Runs of this revision
~~~~~~~~~~~~~~~~~~~~~

This revision adds the LLC data lane's line buffers, the walker's revisit
hold with its tracker output ``trk_swp_bi_free`` (in the ``*_swp_*`` output
group of ``syn/rwz_bank.sdc``), and 24 ps minimum input delays for the router
group and the reset. We ran ``make -j2 pnr PNR_CORES=4 SYNTH_THREADS=4`` three
times at 2,777 ps with the 10 ps hold margin, beside CI runs and other builds.

- On the RTL with the line buffers alone, both banks passed: setup +347.9 /
  +694.3 ps (bank 0, WC / BC) and +435.0 / +725.8 ps (bank 1), hold +19.8 /
  +11.1 and +19.2 / +10.2 ps, no DRC violation, both equivalent.
- With the revisit hold as well and the earlier minimum port delays, both
  passed: setup +265.3 / +672.8 and +277.7 / +679.8 ps, hold +40.4 / +10.4
  and +23.2 / +10.3 ps, no DRC violation, both equivalent (220 and 207 s).
- ``make port-delays`` on the synthesis of this RTL then gave the router
  group's earliest arrival at 24.7 ps (see Port constraints), so the third
  run took the new constraints. Bank 0 passed. The kernel stopped bank 1's
  router for memory in detailed routing, when the CI run, the netlist
  simulation and bank 0 ran beside it, so ``make pnr-bank1 PNR_CORES=8
  SYNTH_THREADS=8`` ran it again on its own in 12 minutes, and it passed. The
  figures of the third run are those of the README.

.. list-table::
   :header-rows: 1

   * - Figure, third run
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis, macros included
     - 446,753, 65,115, 127,311.9 um2
     - 446,296, 65,117, 127,299.7 um2
   * - Layout estimate of synthesis
     - met, +15 ps
     - met, +2 ps
   * - Clock tree latency and skew
     - 590.2 to 610.5 ps, 20.3 ps
     - 475.9 to 514.0 ps, 38.2 ps
   * - Hold buffers after the clock tree, after global routing
     - 2,086, 4,729
     - 2,673, 5,561
   * - Routed cells, macros, core utilisation
     - 546,503, 90, 53.2%
     - 542,456, 90, 53.1%
   * - Cell and macro area, die area
     - 69,860.1 um2, 66,597.9 um2, 260,849.2 um2
     - 69,700.0 um2, 66,597.9 um2, 260,824.7 um2
   * - DRC violations after routing, unrouted nets
     - 0, 0
     - 0, 0
   * - Routed setup slack, WC / BC
     - +297.5 / +676.4 ps
     - +392.0 / +734.8 ps
   * - Routed hold slack, WC / BC
     - +32.1 / +10.4 ps
     - +24.5 / +3.0 ps
   * - Routed netlist against its RTL
     - equivalent in 247 s, at most 12.1 GB
     - equivalent in 158 s, at most 13.8 GB

Run at 2,777 ps
~~~~~~~~~~~~~~~

The clock of ``syn/rwz_bank.sdc`` is 2,777 ps, within 360 MHz. The runs with
the slice below this one were timed at 2,780 ps. We ran ``make -j2 pnr
PNR_CORES=4 SYNTH_THREADS=4`` three times on the RTL of that revision, both banks
side by side, at normal priority beside the CI run and other builds.

- The first run had no hold repair margin. Its bank 1 ended at -2.9 ps of
  hold slack at BC, so ``make pnr`` failed there.
- The second run set ``HOLD_SLACK_MARGIN = 10`` in ``flow/config.mk`` and
  passed on both banks.
- ``make port-delays`` on that revision's synthesis of the full build then
  gave earlier arrivals and a later hold requirement at some port groups than
  the constraints held (see Port constraints), so the third run took the new
  minimum port delays. It passed on both banks: every net routed, no DRC
  violation, no negative slack at WC or BC, and both routed netlists proved
  equal to their RTL.

Synthesis gave the same netlists in all three runs. Each flow took 16 to 23
minutes from the synthesized netlist to the final report, and the figures
below are those that ``flow/check_reports.py`` and the equivalence report
give.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis, macros included
     - 443,680, 63,837, 126,730.3 um2
     - 442,716, 63,839, 126,621.6 um2
   * - Layout estimate of synthesis
     - met, +10 ps
     - missed by 14 ps
   * - Clock tree latency and skew (third run)
     - 591.6 to 621.4 ps, 29.7 ps
     - 567.6 to 588.3 ps, 20.7 ps
   * - Hold buffers after the clock tree, after global routing (third run)
     - 2,439, 2,459
     - 3,039, 6,730
   * - Routed cells, macros, core utilisation (third run)
     - 523,398, 90, 52.5%
     - 530,947, 90, 52.8%
   * - Cell and macro area, die area (third run)
     - 67,497.8 um2, 66,597.9 um2, 259,676.9 um2
     - 68,196.9 um2, 66,597.9 um2, 259,457.8 um2
   * - DRC violations after routing, unrouted nets (every run)
     - 0, 0
     - 0, 0
   * - Routed setup slack, WC / BC: first, second, third run
     - +386.8 / +707.7, +386.0 / +707.3, +414.4 / +719.9 ps
     - +123.6 / +695.3, +231.6 / +698.3, +252.2 / +685.2 ps
   * - Routed hold slack, WC / BC: first, second, third run
     - +6.6 / +4.8, +3.4 / +10.9, +10.0 / +8.2 ps
     - +6.7 / -2.9, +17.1 / +8.0, +12.5 / +5.1 ps
   * - Routed netlist against its RTL: first, second, third run
     - equivalent in 254, 243 and 244 s, at most 11.7 GB
     - equivalent in 345, 235 and 235 s, at most 11.7 GB

The margin is the one that passed on an earlier revision (see Hold margin).

Run with the LLC slice
~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` ran on the RTL of release 1.1, at 2,780 ps and with no hold
repair margin, with the data macro columns of
``flow/macro_columns.tcl``. Bank 0 ran in ``make -j2 pnr PNR_CORES=4
SYNTH_THREADS=4``, and bank 1 again in ``make pnr-bank1`` with the same
settings after the macro placer's effort for it was raised (below). Both ran
at normal priority beside other builds and tests at nice 15, at a load
average of 15 to 30 on the 8 cores. Each bank took 35 to 40 minutes from
synthesis to the final report.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis, macros included
     - 444,654, 64,503, 126,817.4 um2
     - 445,840, 64,505, 127,053.1 um2
   * - Layout estimate of synthesis
     - met, +6 ps
     - met, +8 ps
   * - Worst setup slack before repair by unit, ideal clocks: pipeline,
       LLC data unit, memory master, tracker, snoop engine
     - -625.4, +42.2, -142.2, +204.3, +216.0 ps
     - -625.1, -95.0, -92.5, -27.3, +258.6 ps
   * - Macro placer: arrangements tried, wires too many between macros by
       its own count
     - 4, 39
     - 5, 855
   * - Closest other macro in front of a data macro's pin edge
     - 15.1 um
     - 184.5 um
   * - Rows left by the macros, cell area to place
     - 152,068 um2, 61,897 um2
     - 147,181 um2, 62,133 um2
   * - Repair after placement: buffers inserted, cells resized
     - 2,040, 1,176
     - 4,108, 2,245
   * - Clock tree: latency and skew
     - 505.1 to 530.5 ps, 25.5 ps
     - 638.2 to 656.2 ps, 18.0 ps
   * - Hold buffers after the clock tree, after global routing
     - 1,446, 8,109
     - 3,171, 7,497
   * - Global routing: overflow left after its congestion passes
     - 981
     - 13,054
   * - Detailed routing: violations after the first pass, passes to none
     - 71,547, 7
     - 79,084, 13
   * - Routed cells, macros, core utilisation
     - 524,756, 90, 52.7%
     - 538,285, 90, 53.0%
   * - Cell and macro area, die area
     - 68,057.8 um2, 66,597.9 um2, 259,852.2 um2
     - 69,229.5 um2, 66,597.9 um2, 260,327.5 um2
   * - DRC violations after routing, unrouted nets
     - 0, 0
     - 0, 0
   * - Routed setup slack, WC / BC
     - +452.5 / +742.1 ps
     - +92.9 / +554.3 ps
   * - Routed hold slack, WC / BC
     - +23.3 / +10.0 ps
     - +27.6 / +10.1 ps
   * - Routed netlist against its RTL
     - no answer within 2,700 s
     - no answer within 2,700 s

The routed figures are those that ``flow/check_reports.py`` read from the
final reports, and both banks passed that check. The equivalence checker then
ended undecided at its budget of 2,700 s on each bank (exit 2, with 404,911
and 404,919 compare points open), so ``make pnr`` failed on both banks at that step.
The banks with the slice hold about 525,000 cells against 315,000 before it,
whose proofs took up to 1,033 s. A second proof of bank 0 with a budget of
5,400 s, run by hand with the same job (``tools/``) at nice 10 beside the CI
run, also ended undecided with the same 404,911 compare points open. Both
reports say that no relation between the registers was found. The cause and
the check that decides are given under Equivalence.

The data macros stand in their columns with nothing in front of their pins
for 15 um or more. The macro placer put the other 74 macros around them. At
the default effort it tried four arrangements for bank 0 and only one for
bank 1, which it counted at 5,967 wires too many between macros. That bank's
global routing then left 14,867 tracks of overflow, so we stopped it and ran
it again at effort 3, where the placer chose the best of five arrangements.
Global routing of bank 1 still ended with 13,054 tracks of overflow against
981 in bank 0, but detailed routing cleared every violation in 13 passes.
Bank 1 also had twice the buffers of bank 0 after placement, a later clock
tree by about 125 ps, and the smaller routed setup slack at WC. A seed for
the macro placer (3 instead of 1) gave bank 1 the same single arrangement as
the default and was not kept.

A first try of the columns kept the blockages through the whole flow.
Detailed placement then refused the taps and end caps that lay under them, so
``flow/macro_align.tcl`` now removes them once the macros are placed. Before
the run we compared five ways of placing the one-port macros by the macro
placer's own count, each from bank 0's floorplan of the first attempt and
without timing. Columns of data and check bit macros at both die edges with
20 um channels gave 528 wires too many, with another macro within 5 um of five
data macros' pins. The same with 40 um channels gave 1,103, and with blockages
in the channels 125. The data columns of this run, with the check bit macros
left to the placer, gave 116 without blockages (three data macros with a
macro in front) and 73 with them.

First attempt with the LLC slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make -j2 pnr PNR_CORES=2 SYNTH_THREADS=2`` on the RTL as the slice
landed, both banks side by side. Timing work on the slice's RTL went on after
it. The machine was shared with
other builds and tests throughout, at a load average of 19 to 32 on its 8
cores, and every stage ran at nice 10. After 116 minutes both banks were in
global routing, and the notes give the figures up to that point. Both global
routes ended their congestion passes with overflow left, so the gaps beside
the one-port macros may not route cleanly. The times below are wall times of
the finished steps.

.. list-table::
   :header-rows: 1

   * - Step
     - Bank 0, minutes
     - Bank 1, minutes
   * - Synthesis
     - 21
     - 21
   * - Floorplan
     - 4.5
     - 4.4
   * - Macro placement and alignment
     - 10.0
     - 9.8
   * - Tap cells and power grid
     - 0.5
     - 0.3
   * - Global placement, both passes, and pin placement
     - 26.9
     - 30.0
   * - Repair after placement
     - 6.6
     - 6.6
   * - Detailed placement
     - 8.0
     - 7.3
   * - Clock tree and its repair
     - 23.2
     - 23.5

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis, macros included
     - 438,516, 64,150, 125,924.6 um2
     - 437,280, 64,152, 125,875.0 um2
   * - Layout estimate of synthesis
     - met, +5 ps
     - met, +11 ps
   * - Worst setup slack before repair by unit, ideal clocks: pipeline,
       LLC data unit, memory master, tracker, snoop engine
     - -174.9, -109.9, -130.6, -7.7, +367.6 ps
     - -346.0, -135.0, -171.6, -74.9, +208.3 ps
   * - Macros, of which one-port
     - 90, 32
     - 90, 32
   * - Die, core area
     - 508.0 um square, 253,916 um2
     - 507.9 um square, 253,726 um2
   * - Rows left by the macros, cell area to place
     - 163,494 um2, 61,022 um2
     - 166,507 um2, 60,972 um2
   * - Global placement: final overflow, hottest 1% of routing against its
       target
     - 0.099, 1.03
     - 0.099, 1.00
   * - Worst setup slack by the placer's last timing estimate
     - -227.8 ps
     - -118.8 ps
   * - Repair after placement: buffers inserted, cells resized
     - 1,188, 959
     - 1,166, 888
   * - Design area after that repair, utilisation of the core
     - 132,755 um2, 52%
     - 132,610 um2, 52%
   * - Largest move of a cell in legalisation
     - 57.6 um
     - 62.4 um
   * - Clock tree: buffers, latency and skew
     - 2,831, 559.3 to 593.5 ps, 34.2 ps
     - 2,050, 580.5 to 611.4 ps, 30.9 ps
   * - Worst setup slack after the clock tree, before and after its setup
       repair (placement wires)
     - -223.1 ps (37 ends), +185.4 ps
     - -241.9 ps (117 ends), +260.9 ps
   * - Hold buffers after the clock tree, for ends with hold violations
     - 3,706, 1,089
     - 2,290, 743
   * - Design area after the clock tree and its repair, utilisation
     - 134,106 um2, 53%
     - 133,326 um2, 53%
   * - Setup slack at WC and hold slack at BC after the clock tree and its
       repair (placement wires)
     - +235.7 / +3.2 ps
     - +320.2 / +9.7 ps
   * - Global routing: overflow left after its congestion passes, usage of
       the routing resources
     - 1,196, 34.3%
     - 629, 33.5%
   * - Hold buffers after global routing
     - 5,580
     - not reached

The worst end of bank 0 before that repair was a reset pin in the tracker
(``u_trk/u_status/range_q[81]``), because the reset is timed again from the
clock tree on, and that of bank 1 was in the snoop engine's send pick.
Sizing and pin swaps alone met bank 0's ends, while bank 1's repair also
removed and inserted buffers. Bank 0's worst hold end after the repair is the
write data of a ``fakeram7_256x256`` in lane 0, from the wrapper's own
register.

The routed slacks at WC and BC, the DRC count, the unrouted nets and the
equivalence proof were not reached, so the pass criteria of ``make pnr`` are
unmet on this revision for want of a result, not by a failed check.

The flow's macro placer took 10 minutes per bank. It put the 32 one-port
macros and the line-data, writeback and fill buffer macros in the left half of
the die, with the sub-array of lane 0 above that of lane 1, and the filter and
LLC tag macros in the right half, along its lower and right edges. The large
macros form no rows or columns. In both banks every ``fakeram7_256x256`` has
its pin edge (523 signal pins on 84 um) within 2.3 to 15.4 um of another
macro, and 22 of the 32 within 3.5 um, just over the halo, so their pins leave
only on M5 in that gap and then over the neighbouring macro. The run with the
slice places the data macros in columns instead (see above).

The alignment hook moved each of the 90 macros by 48 nm or less and left no
M3 track 2 to 16 nm inside a pin edge. It reads the pin edge of every block,
so it needed no change for the one-port macros.

Run before the slice
~~~~~~~~~~~~~~~~~~~~

``make -j2 pnr PNR_CORES=3`` passed on both banks, side by side, in 56
minutes in all while the machine also ran the top-level suite and other
builds. Every port group now has the minimum delay that the full build gives
it, hold has its own 20 ps uncertainty, and ``HOLD_SLACK_MARGIN`` is no
longer set.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis
     - 271,432, 38,228, 48,093.9 um2
     - 271,089, 38,230, 48,096.2 um2
   * - Layout estimate of synthesis
     - met, +6 ps
     - met, +2 ps
   * - Hold buffers after the clock tree, and after global routing
     - 1,723 and 1,958 (3,681 in all)
     - 2,212 and 2,460 (4,672 in all)
   * - Hold buffers of the release run's constraints with the 10 ps margin
       (see Hold margin below)
     - 37,341 and 4,475 (41,816 in all)
     - 37,467 and 4,408 (41,875 in all)
   * - Routed cells (taps and fillers excluded), cell area, macro area
     - 315,254, 41,096.8 um2, 10,954.9 um2
     - 313,292, 40,899.6 um2, 10,954.9 um2
   * - Die area, utilisation of the core
     - 110,003.0 um2, 48.6%
     - 110,008.3 um2, 48.3%
   * - DRC violations after routing, unrouted nets
     - 0, 0
     - 0, 0
   * - Routed setup slack, WC / BC
     - +440.1 / +750.6 ps
     - +552.4 / +798.1 ps
   * - Routed hold slack, WC / BC
     - +10.8 / +8.8 ps
     - +32.3 / +9.7 ps
   * - Routed netlist against its RTL
     - equivalent
     - equivalent

Hold repair adds about a tenth of the buffers it did, because the minimum
input delays now start from the shared units' registers rather than from a
flat 20 ps, and the 50 ps setup uncertainty no longer applies to hold.

Release run
~~~~~~~~~~~

``make -j2 pnr PNR_CORES=3`` with the 10 ps hold margin passed on both banks,
side by side, in 32 minutes in all (synthesis 4, the flow 23 and the two
equivalence proofs 5), while the machine also ran ``make ci``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis
     - 272,629, 38,253, 48,174.8 um2
     - 272,208, 38,255, 48,197.3 um2
   * - Layout estimate of synthesis
     - met, +14 ps
     - met, +0 ps
   * - Routed cells (taps and fillers excluded), cell area, macro area
     - 350,158, 43,681.1 um2, 10,954.9 um2
     - 353,419, 44,074.8 um2, 10,954.9 um2
   * - Die area, utilisation of the core
     - 110,185.5 um2, 50.8%
     - 110,235.3 um2, 51.2%
   * - DRC violations after routing, unrouted nets
     - 0, 0
     - 0, 0
   * - Routed setup slack, WC / BC
     - +267.1 / +660.4 ps
     - +199.3 / +611.6 ps
   * - Routed hold slack, WC / BC
     - +30.7 / +3.0 ps
     - +41.7 / +4.7 ps
   * - Routed netlist against its RTL
     - equivalent
     - equivalent

``make netlist-test`` and ``make netlist-reset`` passed on the released RTL
too, with control outputs known from cycle 1 to 615.

Logic depth at the outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every output of the bank feeds a register of a shared unit, so we keep the
logic behind each one within a third of the period (927 ps). The pipeline's
readies used to start at a tracker entry's state and pass through the pick of
the oldest ready replay, the gather of its line and stage A's lane choice. The
tracker now offers the replay from a register, loads its credit from counts of
the next cycle's free entries, and holds whether an entry is KEPT in a flop of
its own. The readies then start at a pipeline register, the sweep birth in
the second lane's S4, and pass the kept-entry want, the credit and the lane
choice.

We measured the depth with the bank synthesis of ``make pnr``
(``BANK_SYNTH_CMD`` in ``tools/tools.mk``, bank 0 of the layout build), with
the synthesis tool's report of the worst path from registers and from inputs
to every output added after the synthesis script. The depth is the arrival at
the port by ideal clocks, from the launching clock edge for a path from a
register and from the end of the 834 ps input delay for a path from an input.
Levels count the cells between the launching register or port and the output.
The table lists every output over 927 ps in either run.

.. list-table::
   :header-rows: 1

   * - Output
     - Start of the worst path
     - Before, ps (levels)
     - After, ps (levels)
   * - ``pipe_ing_rel_ready``
     - register
     - 1,523.4 (24)
     - 1,421.4 (11)
   * - ``pipe_ing_req_ready``
     - register
     - 1,523.6 (23)
     - 1,385.1 (10)
   * - ``pipe_swp_pass_ready[1]``
     - register
     - 1,492.9 (23)
     - 1,276.5 (11)
   * - ``pipe_swp_pass_ready[0]``
     - register
     - 1,416.6 (20)
     - 1,321.3 (12)
   * - ``snp_ing_srsp_ready``
     - input ``ing_snp_srsp``
     - 967.6 (14)
     - 973.8 (14)

After the change most of the time on the readies' paths is in nets of high
fan-out, which synthesis leaves weak because the ports still have 475 ps or
more of slack. To see what the logic can reach, we ran both designs once more
with the maximum output delay raised to leave exactly 927 ps, and with paths
from inputs to outputs left out of timing. These constraints served the
measurement only.

.. list-table::
   :header-rows: 1

   * - Output, 927 ps budget
     - Before, ps (levels)
     - After, ps (levels)
   * - ``pipe_ing_rel_ready``
     - 967.2 (20)
     - 598.7 (10)
   * - ``pipe_ing_req_ready``
     - 906.5 (19)
     - 558.4 (9)
   * - ``pipe_swp_pass_ready``, worse bit
     - 937.9 (21)
     - 622.2 (11)
   * - ``snp_ing_srsp_ready``, from a register
     - 569.4 (13)
     - 613.8 (12)
   * - Layout estimate of synthesis
     - missed by 225 ps
     - met, +3 ps

Before the change the release ready could not be brought within the budget.
After it every output meets it by 304 ps or more. With the project's own
constraints the layout estimate of the bank came out met by 14 ps before and
by 1 ps after, and its worst path was the snoop answer's ready from its input
in both runs.

``snp_ing_srsp_ready`` is deep for another reason. Its worst path runs from
the payload of a snoop answer (``ing_snp_srsp``) through the snoop engine to
its ready, and so does not start at a register of the bank. It meets the port
budget (1,801.6 ps against 1,896 ps before, 1,807.8 ps after), and it is left
as it is.

First run on the earlier RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from the first ``make -j2 pnr PNR_CORES=3`` on the
earlier RTL, both banks side by side on a loaded machine, which repaired hold
with no margin. Its one miss was bank 0's hold slack at BC, so ``make pnr``
failed on bank 0 and passed on bank 1.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis
     - 272,640, 38,253, 48,167.0 um2
     - 271,953, 38,255, 48,198.9 um2
   * - Layout estimate of synthesis
     - met, +15 ps
     - met, +8 ps
   * - Clock tree latency and skew at WC
     - 399.7 to 457.4 ps, 57.7 ps
     - 351.1 to 414.3 ps, 63.2 ps
   * - Hold buffers after the clock tree, and after global routing
     - 34,584 and 2,662
     - 34,309 and 4,839
   * - Design area after global routing, utilisation
     - 54,856 um2, 51%
     - 55,129 um2, 51%
   * - Worst setup slack after global routing and its repair (WC)
     - +204.5 ps
     - +238.8 ps
   * - Worst hold slack after global routing and its repair (BC)
     - +3.9 ps
     - +6.8 ps
   * - Detailed routing, violations after the first pass
     - 44,492
     - 42,647
   * - Violations left by the router, and after the mending pass
     - 0 and 0
     - 0 and 0
   * - Unrouted nets
     - 0
     - 0
   * - Routed cells (taps and fillers excluded), cell area, macro area
     - 348,295, 43,635.1 um2, 10,954.9 um2
     - 352,852, 43,813.3 um2, 10,954.9 um2
   * - Die area, utilisation of the core
     - 110,167.6 um2, 50.8%
     - 110,239.3 um2, 51.0%
   * - Routed setup slack, WC / BC
     - +239.3 / +659.1 ps
     - +273.3 / +646.1 ps
   * - Routed hold slack, WC / BC
     - +23.2 / **-1.2** ps
     - +37.1 / +5.8 ps
   * - Routed netlist against its RTL
     - equivalent, 772 s
     - equivalent, 756 s
   * - Global placement, clock tree, global and detailed routing, minutes
     - 7.5, 8.1, 3.8, 11.3
     - 7.5, 8.2, 3.6, 10.4
   * - Whole flow after synthesis, minutes
     - 42.5
     - 41.8

The routed figures come from ``flow/signoff_report.tcl`` through
``flow/check_reports.py``, and the figures after global routing from the flow's
global routing report, which gives the worst corner of each check. Synthesis
took about 4 minutes per bank, and both equivalence proofs ran side by side
with two threads each, the reference included in their times. The tree of
bank 1 came out 3.2 ps over its 60 ps skew limit, which the clock tree step
accepted. No DRC violation was left for the mending pass in either bank, and
the full check after it found none.

The failing path of bank 0 runs from input ``byp_mem_wb[323]`` to the
writeback buffer's staging register (``u_mem_master/u_wb_buf/stage_q[323]``).
It has the 20 ps minimum input delay and 49 ps of cells and wire, against 7 ps
of clock skew, 50 ps of uncertainty and 14 ps of hold time. The next end,
``byp_mem_wb[325]``, met by 0.6 ps. By the global routing estimate no end of
bank 0 was under +3.9 ps, so extraction after detailed routing took at least
one end down by 5 ps.

Hold margin
~~~~~~~~~~~

We then set ``HOLD_SLACK_MARGIN = 10`` and ran ``make -j2 pnr PNR_CORES=3``
again, both banks side by side. Synthesis gave the same netlists, and the clock
trees came out as before. ``make pnr`` passed on both banks, with every check
of the report met and both routed netlists proved equal to their RTL.

.. list-table::
   :header-rows: 1

   * - Figure, with the 10 ps hold margin
     - Bank 0
     - Bank 1
   * - Hold buffers after the clock tree, and after global routing
     - 37,341 and 4,475
     - 37,467 and 4,408
   * - Design area after global routing, utilisation
     - 55,256 um2, 51%
     - 55,336 um2, 51%
   * - Worst setup / hold slack after global routing and its repair
     - +240.1 / +10.0 ps
     - +230.8 / +10.0 ps
   * - Detailed routing, violations after the first pass
     - 44,289
     - 42,629
   * - Violations left by the router, after the mending pass, unrouted nets
     - 0, 0, 0
     - 0, 0, 0
   * - Routed cells (taps and fillers excluded), cell area
     - 352,872, 44,035.1 um2
     - 355,585, 44,019.6 um2
   * - Utilisation of the core
     - 51.2%
     - 51.1%
   * - Routed setup slack, WC / BC
     - +273.7 / +673.7 ps
     - +270.6 / +644.1 ps
   * - Routed hold slack, WC / BC
     - +46.2 / +7.3 ps
     - +40.6 / +7.8 ps
   * - Routed netlist against its RTL
     - equivalent, 376 s
     - equivalent, 434 s
   * - Whole flow after synthesis, minutes
     - 38.3
     - 36.7

The margin added 4,577 cells to bank 0 and 2,733 to bank 1 after routing,
and 400.0 and 206.3 um2 of cell area (0.9% and 0.5%). Routed hold slack at BC
came out 2.7 and 2.2 ps under the margin.

Earlier attempts
~~~~~~~~~~~~~~~~

The first two attempts ran on the RTL before the last timing changes of the
pipeline, tracker, memory master and snoop engine. The first built the clock
tree without a skew limit and counted the port delays from the clock port. The
tree came out with 395 ps of skew (latency 295 to 690 ps), outputs lost the
whole latency, and hold repair stalled at -744 ps after inserting 62,000
buffers. The second set the skew limit and counted the port delays from a
register of the bank. Its bank netlists came from the synthesis step of
``make pnr`` (slow corner, ideal clocks, wires by fan-out, before any repair).

.. list-table::
   :header-rows: 1

   * - Bank
     - Cells
     - Registers
     - Macros
     - Area, um2
     - Worst setup slack before repair
     - Layout estimate of synthesis
   * - 0
     - 270,467
     - 37,988
     - 39
     - 47,886.9
     - -26.2 ps (``u_mem_master``)
     - met, +60 ps
   * - 1
     - 273,457
     - 37,995
     - 39
     - 47,967.6
     - +38.6 ps (``u_mem_master``)
     - met, +10 ps

The second attempt gave the figures below, read from the flow's logs and
reports while it ran. Bank 0's per-corner figures come from
``flow/signoff_report.tcl`` run on the clock tree result.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Design area after clock tree synthesis, utilisation of a 106,768 um2 core
     - 54,409 um2, 51%
     - 54,224 um2, 51%
   * - Clock tree latency and skew at WC
     - 420 to 462 ps, 42 ps
     - 381 to 426 ps, 45 ps
   * - Hold buffers after the clock tree, and after global routing
     - 36,078 and 3,850
     - 35,418 and 3,360
   * - Setup slack after the clock tree, WC / BC (placement wires)
     - +243.9 / +650.3 ps
     - +236.5 ps, worst corner
   * - Hold slack after the clock tree, WC / BC (placement wires)
     - +23.7 / +4.5 ps
     - +5.5 ps, worst corner
   * - Setup / hold slack after global routing and its repair, worst corner
     - +228.0 / +6.4 ps
     - +223.9 / +8.2 ps
   * - Detailed routing, violations after the first pass
     - 51,864
     - 47,974
   * - Detailed routing, violations left
     - about 1,800, still routing when the run was read
     - 3,053 after 4 passes, stopped with unrouted nets

Detailed routing did not close. Bank 1's violations were mostly metal spacing
and end-of-line rules on M4 at the pin edges of the tag-array and buffer
macros, 2,112 of them against the macros' own VDD and VSS rails (see Macro pin
access above). The routed figures and the equivalence proof of the routed
netlists were therefore not measured. Bank 1's flow ran 81 minutes to its
stop, both banks side by side with 2 cores each on a loaded machine. Global
placement took 27 minutes, clock tree synthesis with its repair 14, global
routing 8 and detailed routing 12.

The third attempt ran on the RTL before the last tracker, ingress and snoop
engine changes, with each macro's M5 track aligned but not yet its M3 tracks,
and with the mending pass after detailed routing. Its figures come from the
flow's logs. Bank 0 also had a power grid of its own for the macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bank 0
     - Bank 1
   * - Cells, registers and area of the bank's synthesis
     - 272,470, 38,181, 48,117.5 um2
     - 273,707, 38,183, 48,256.2 um2
   * - Clock tree latency and skew at WC
     - 454.5 to 495.7 ps, 41.2 ps
     - 334.9 to 388.9 ps, 53.9 ps
   * - Hold buffers after the clock tree, and after global routing
     - 35,928 and 3,230
     - 35,720 and 3,854
   * - Design area after global routing, utilisation
     - 54,854 um2, 51%
     - 55,261 um2, 51%
   * - Setup slack after global routing and its repair
     - +216.5 ps
     - +205.1 ps
   * - Detailed routing, violations left by the router
     - 303
     - 247
   * - Violations left after the mending pass
     - 294
     - 238
   * - Global placement, clock tree, global and detailed routing, minutes
     - 9, 8, 6, 15
     - 8, 9, 7, 15

The final report stopped at extraction, which refuses a layout with shorts, so
there are no routed slacks for this attempt.

Equivalence
-----------

The reference is written from the layout build's RTL with the bank's
``BANK`` value, and the routed netlist is proved against it with the stages of
the bank's synthesis as hints. An x in the reference may take any value, as it
may in synthesis. The RTL assigns no x and every ``case`` has a ``default``,
but the reference holds x in two places, where an index can pass the end of
its range in states that no reset reaches:

- The LLC data queue (``rtl/llc/rwz_llc_data_queue.sv``) reads its ring of 79
  places at a seven-bit read pointer, which wraps at 79.
- The writeback buffer's writer pick (``rtl/mem/rwz_mem_wb_buf.sv``) reads a
  four-entry vector with a two-bit writer index. The reference drops the
  constant top entry, so that index 3 reads x, but the index comes from a
  ``case`` of constants that never gives 3.

On the RTL of the third attempt the tracker's entry state
(``rtl/trk/rwz_trk.sv``) also held x in the reference, as the hold value of an
``if`` chain with no final ``else``, which the register's enable masks.

Before the LLC slice the check made the netlist match every value of such an
x. With the slice that check no longer decides. The proof from the reference
to the first synthesis stage fails at the queue's read, because only the reset
keeps the pointer below 79, and without the stages the checker finds no
relation between the registers. On a copy of the RTL whose queue picks its
ring entry with in-range compares, the same check proved the synthesized bank
in 331 s, which confirms the read as the cause. A proof unit by unit was not
tried, because the bank's synthesis optimises across the units' borders and
writes each unit with numbered ports, so no unit of the netlist has an RTL of
its own to be proved against.

Within ``make pnr`` on the earlier RTL and again on the released RTL, both routed banks were proved
equivalent in under 13 minutes each (see Results). The runs below used the job
that ``make pnr`` then ran (x matches every value) by hand, with two threads, on the RTL of the third attempt. The earlier check, which let an x of the reference
take any value, ran with one thread and ended undecided after 1,800 s (39,041
compare points open).

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Bank 0, synthesized
     - equivalent
     - 857 s
   * - Bank 1, after placement and its repair
     - equivalent
     - 725 s
   * - Bank 1, routed (third attempt, with its DRC violations)
     - equivalent
     - 1,033 s

The runs below were made by hand on this revision's synthesis of bank 0
(444,654 cells, by the bank synthesis of ``make pnr`` with its stages), and
the last on that of bank 1, with two threads unless given and a budget of
2,700 s, on a machine shared with other builds. The checks that made the netlist match every value of an x were
stopped once the checker's log showed the failed step at the queue's read. The
checker peaked at 11.8 GB, so the two banks of ``make pnr`` now take turns.

.. list-table::
   :header-rows: 1

   * - Check of the synthesized bank with the slice (bank 0 unless given)
     - Result
     - Wall time
   * - x matches every value (the earlier job), one thread
     - stopped: step at the queue's read failed, proof by the stages ended
       with 404,913 points open
     - 6 min
   * - x matches every value, reset named for one cycle
     - stopped: the same step failed
     - 4 min
   * - x takes any value (the job of ``make pnr``)
     - equivalent
     - 468 s
   * - x takes any value, run by ``make pnr``'s command with three threads
     - equivalent
     - 252 s
   * - x matches every value, queue read by in-range compares (RTL copy)
     - equivalent
     - 331 s
   * - x takes any value, queue read by in-range compares (RTL copy),
       ``make pnr``'s command with three threads
     - equivalent
     - 285 s
   * - Bank 1 (445,840 cells), x takes any value, ``make pnr``'s command
       with three threads
     - equivalent
     - 308 s

Netlist simulation
------------------

``make netlist-sim`` synthesizes the top of the layout build (256 sets per
bank, ``syn/rwz_top.sdc``) and runs the netlist in the second simulator with
the platform's RVT cell models, timing checks off, and our models of the
register file and the two one-port RAM macros. The
layout build's init walk takes 128 cycles instead of 512
(``RWZ_INIT_WALK_CYCLES`` tells the testbench), which keeps the run short.

- ``make netlist-test`` runs ``test_table_read_shared_owned`` (a read miss, a
  dirty line snooped from its owner with data forwarded and written back, and
  a clean one) against the netlist.
- ``make netlist-reset`` runs ``dv/netlist/rwz_netlist_reset_tb.sv``. Every
  register starts unknown, inputs are quiet with valids low, sinks ready and
  payloads unknown, and reset is held for 16 cycles. Every valid and ready of
  the core ports, the AXI masters and the bypass slave, PREADY, PSLVERR and the
  interrupt must be known from the second reset cycle to 600 cycles after
  release, which covers the init walk.

On this revision both checks passed. Synthesis of the layout build's top gave
1,108,289 cells (176,934 registers) and 288,808.6 um2. The directed test ran
to its end in 5.3 minutes, and the reset check in under a minute, beside the
layout of both banks and the CI run. On release 1.1 the directed test was stopped unfinished
after 42 minutes behind a layout run, where the simulator held 7.5 GB.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Time
   * - ``make netlist-test`` on this revision (1,108,289 cells)
     - pass
     - 5.3 min simulation
   * - ``make netlist-reset`` on this revision: control outputs known from X,
       reset 16 cycles, 600 cycles after release
     - pass, outputs known from cycle 1 to 615
     - under 1 min
   * - ``make netlist-test`` on release 1.1 (1,102,708 cells)
     - not finished, stopped
     - 25 min synthesis, 42 min simulation
   * - ``make netlist-test`` before the slice: ``test_table_read_shared_owned``
       on the layout build's top netlist (729,931 cells, 511 cycles)
     - pass
     - 15 min synthesis, 7 min simulation
   * - ``make netlist-reset`` before the slice
     - pass, outputs known from cycle 1 to 615
     - 58 s

Before the slice both checks ran on the released RTL, and before that on the
RTL of the two earlier layout runs and on the RTL before the last timing
changes, and passed each time.

To show that the netlist does start from X, the reset check was also run on a
copy of its testbench that never asserts reset. On the earlier RTL it failed
on every control output from the first cycle. On this revision it failed on
21 of the 23 control outputs from the first cycle, 19 of them to the last
(PREADY and PSLVERR stayed known, and the two BREADY outputs became known
after two cycles).

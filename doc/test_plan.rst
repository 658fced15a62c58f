Test plan
=========

The node is verified at the top level with cocotb and pyuvm. A
transaction-level model of the node, written from the interface specification,
predicts the responses, snoops and memory writes. The 16 cores are Python MESI
L1 models that keep the core rules and check each message they receive. Each
bank's memory is built on cocotbext-axi's AxiRam with an 80-cycle latency.
Bypass traffic will come from its AxiMaster once the bypass port is built. Registers are driven through the
firmware driver over cocotbext-apb once the register block lands. Expected
values come from the model and the L1 models, never from the design.

Each test runs with assertions on, on a fixed seed, and ends with the same
checks:

- inclusion, so each line valid in an L1 model has its presence bit set in
  the model's filter,
- at most one core holds a line in E or M,
- no snoop reaches a core outside the requester's active domain unless a
  domain violation was logged,
- no request, release or snoop is lost or duplicated, and each outstanding
  message has completed,
- memory matches the model.

Backpressure is applied on the core RSP and SNP ready, AXI ready and valid
delays, and release timing, with profiles chosen per test.

Runs
----

``make test`` runs the whole suite on Verilator with assertions. The last run
passed 47 tests, failed none, and failed the 3 known issues as listed.
``make test-alt`` runs the directed modules (outcome table, crossings, sets,
errors, reset, model traces and fairness) on the second simulator, and its
last run passed all 38 of their tests.

A status below names the runs in which the test passed. A known issue fails
as expected in ``make test`` and is listed with its reason in
``dv/tests/known_issues.txt``.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Stimulus and check
     - Status
   * - ``test_table_read_shared_miss``, ``test_table_read_shared_shared``,
       ``test_table_read_shared_owned``, ``test_table_read_unique_miss``,
       ``test_table_read_unique_shared``, ``test_table_read_unique_owned``,
       ``test_table_clean_unique_held``, ``test_table_clean_unique_lost``
     - One row of the transaction outcome table each, one line at a time on an
       idle node
     - passes (make test, make test-alt)
   * - ``test_table_releases``
     - WriteBack and Evict of owned, shared and untracked lines, RelComp ids
     - passes (make test, make test-alt)
   * - ``test_release_and_answers_sunk``
     - WriteBacks and snoop answers from a core whose RSP ready is held low
       must still be taken
     - passes (make test, make test-alt)
   * - ``test_protocol_errors``
     - Reserved REQ opcode, ReadShared and ReadUnique with the requester's bit
       set, snoop answers that no entry expects
     - passes (make test, make test-alt)
   * - ``test_memory_errors``
     - SLVERR on R sets ``err`` on both response beats and clears once memory
       recovers, SLVERR on B is only logged
     - passes (make test, make test-alt)
   * - ``test_back_invalidation``
     - A full set with clean and dirty lines, each with a ReadShared held at
       its owner's SNP port, then a miss into the set. Exactly one line is
       back-invalidated, and only after its reader's response.
     - passes (make test, make test-alt)
   * - ``test_back_invalidation_entries_exhausted``
     - Sixteen misses into twelve full sets at once with SNP ready at 20%,
       more victims than the four reserved BI entries
     - passes (make test, make test-alt)
   * - ``test_wb_crossing_snoop_relcomp_first``,
       ``test_wb_crossing_snoop_snoop_first``
     - WriteBack of a dirty line crossing a requester's snoop, with RelComp
       reaching the owner before the snoop in one test and after it in the
       other
     - passes (make test, make test-alt)
   * - ``test_wb_crossing_back_invalidation``
     - WriteBacks of all 16 lines of a full set crossing the BI of a new miss,
       at five delays
     - passes (make test, make test-alt)
   * - ``test_clean_unique_losing_copy``
     - Two sharers send CleanUnique together. The loser must get DataE with
       the winner's data.
     - passes (make test, make test-alt)
   * - ``test_same_line_many_cores``
     - ReadShared of one line from all 16 cores, then CleanUnique from eight
       of them and ReadUnique of one line in the other bank from all 16
     - passes (make test, make test-alt)
   * - ``test_same_line_admission_order``
     - Requests for one line from all 16 cores, three cycles apart on an idle
       node, must complete in the order they were accepted
     - passes (make test, make test-alt)
   * - ``test_release_flush_fairness``
     - Four cores flush 60 owned lines each with four releases outstanding,
       and a miss in the same bank must complete within 120 cycles (95
       measured)
     - passes (make test, make test-alt)
   * - ``test_relcomp_not_starved``
     - Evict sent while 16 data responses stream to the same core, at six
       offsets. At most four responses may reach the core between the REL
       transfer and RelComp.
     - passes (make test)
   * - ``test_dr1_same_set_back_to_back``
     - Misses to one set one cycle apart with one free way
     - passes (make test, make test-alt)
   * - ``test_dr1_request_then_release``
     - A release right behind a request for its line
     - passes (make test, make test-alt)
   * - ``test_dr1_traffic_and_release_same_set``
     - Releases of old lines and misses of new lines in one set, one cycle
       apart
     - passes (make test, make test-alt)
   * - ``test_dr2_same_line_burst``
     - Random requests from all cores to three lines, with SNP and RSP
       backpressure
     - passes (make test, make test-alt)
   * - ``test_dr2_same_line_burst_timed``
     - A second request for a line timed from 8 cycles before to 4 cycles
       after the first one's entry frees. Three requests may cause at most
       three reads.
     - passes (make test, make test-alt)
   * - ``test_dr3_clean_unique_snp_backpressure``
     - CleanUnique with sharers whose SNP ready is held low for long periods
     - passes (make test, make test-alt)
   * - ``test_dr4_writeback_crossing_snoop``
     - WriteBack crossing a ReadShared and a ReadUnique snoop, with the
       owner's SNP port opened 0 to 7 cycles after the WriteBack and RelComp
       held 0, 3 or 40 cycles
     - passes (make test, make test-alt)
   * - ``test_dr5_two_bank_snoop``
     - Random sharing of lines in both banks by the same cores, random SNP
       backpressure
     - passes (make test, make test-alt)
   * - ``test_dr7_reset_mid_traffic``
     - Reset of node, L1 models and memories three times under random traffic,
       with requests presented in the first cycle after each reset
     - passes (make test, make test-alt)
   * - ``test_reset_first_access``
     - REQ valid raised in the first cycle after reset and held until ready.
       It must be accepted once the 512-cycle init walk ends.
     - passes (make test, make test-alt)
   * - ``test_dr8_set_full_tracker_near_full``
     - A set whose 16 ways all have sharers while the tracker is nearly full,
       checking BI entries go out in age order
     - passes (make test, make test-alt)
   * - ``test_dr8_set_full_during_move``
     - The same case while the missing core is moved to another domain
     - known issue: register block and reconfiguration engine not built yet,
       so MOVE cannot be issued
   * - ``test_dr9_read_queue_collision``
     - A read left by an owner's crossing release meets a miss whose read
       leaves at its lookup, and each read must issue once
     - passes (make test, make test-alt)
   * - ``test_dr11_replacement_bias``
     - Six single-sharer fills into a full set of four-sharer lines. No fill
       may evict the line filled just before it.
     - passes (make test, make test-alt)
   * - ``test_registers_after_reset``
     - Reset values of ``RWZ_ID``, ``RWZ_IRQ_ENABLE``, ``RWZ_DMASK`` and
       ``RWZ_STATUS`` after the init walk
     - known issue: register block not built yet, every APB transfer answers
       PSLVERR

Random tests
------------

Random tests run on fixed seeds kept with the tests.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Mix
     - Status
   * - ``test_random_private``
     - Each core on its own lines, so only capacity evictions and BIs meet
     - passes (make test)
   * - ``test_random_seed_1``, ``test_random_seed_2``,
       ``test_random_seed_3``
     - All request types on a shared pool of lines, random backpressure
       everywhere, with seed 3 on slower SNP, RSP and memory
     - passes (make test)
   * - ``test_random_hot_set``
     - Two sets per bank with 40 lines each, so most misses evict and most
       evictions cross releases
     - passes (make test)
   * - ``test_random_long_stalls``
     - SNP and RSP ready dropped for up to 200 cycles at a time, memory
       stalled half the time
     - passes (make test)

Target measurements
-------------------

``make test`` runs these with the other tests and prints each figure as a
METRIC line. The targets are the requirement's, and a miss fails the test.

.. list-table::
   :header-rows: 1
   :widths: 24 36 14 12 14

   * - Test
     - Measurement
     - Target
     - Measured
     - Status
   * - ``test_throughput``
     - Random ReadShared and ReadUnique from 16 cores on both banks, 80-cycle
       memory. AR lines per cycle per bank over the steady part.
     - at least 0.45
     - 0.406 (bank 0), 0.427 (bank 1)
     - known issue: target missed
   * - ``test_read_miss_latency``
     - Single ReadShared and ReadUnique misses on an idle node. Cycles from
       the REQ transfer to ARVALID.
     - at most 5
     - 5
     - passes (make test)
   * - ``test_dr9_throughput_with_snoops``
     - As for throughput, with lines from a pool of 1,024 so that requests
       snoop other holders
     - none, reported only
     - 0.355 (bank 0), 0.325 (bank 1)
     - passes (make test)

The throughput shortfall comes from the lookup lane and is described in the
design review. The MOVE drain time and the other cores' request rate during a
MOVE are not measured yet, because the reconfiguration engine is not built.

Coverage
--------

Line and branch coverage have not been measured yet, and neither have the
cover points below.

- each row of the outcome table, in both banks
- each SRSP kind from owner and from sharer, with and without dirty data
- all three orders of a release crossing a snoop, for a request and for a BI
- forwarding at distances 1, 2 and 3, for miss, hit and release ops
- a free landing between an op's search and its S4, with and without a park
- park for BI entry, and a freed BI entry kept for the oldest waiter
- all 4 BI entries busy, general entries exhausted (credit low)
- a BI waiting for an active request of its line
- both banks offering SNP to one core in the same cycle
- S3 read and tracker read in the same cycle, read queue non-empty on an S3
  read
- a read waiting for the B of an earlier write to its line
- RSP beat 1 held by core backpressure
- memory error on R and on B
- reset with AW taken and W outstanding, with reads outstanding
- each register access error (later work)
- each command refused for each reason (later work)

Mutants
-------

``make mutants`` applies one-line faults from ``dv/mutants/mutants.tsv`` to a
copy of the RTL and runs the test that should catch each one. The last run
killed 19 of 21. The survivor ``trk-04`` changes the reset value of a BI
entry's start flag, which is never read before it is written, so it is
equivalent and is waived with that reason. The survivor ``rsp-03`` stops the RSP
port from giving a pending RelComp the next turn after a data response. The
random test it was first run against did not notice, and neither did
``test_relcomp_not_starved``, written to catch it. Each tracker offers a core
at most one response every few cycles, so a waiting RelComp always finds a free
cycle of the port. It is waived with that reason, without a proof of
equivalence, in ``dv/mutants/waived.tsv``.

Murphi counterexamples
----------------------

``make model`` ran the message model (1,795,425 states) and the pipeline model
(3,880,430 states with two ways, 293,776 with one way) with no error, once the
rules below were fixed. Each counterexample became a directed test.

.. list-table::
   :header-rows: 1
   :widths: 25 15 42 18

   * - Test
     - Model
     - Trace
     - Status
   * - ``test_model_release_crossing_no_error``
     - message
     - Core 1's ReadUnique clears core 0's bit before core 0's Evict op runs,
       and the Evict is logged as a protocol error.
     - passes (make test, make test-alt)
   * - ``test_model_bi_waiter_wake``
     - pipeline, one way
     - A request parked for a BI entry is on another line than the freed BI,
       so nothing wakes it.
     - passes (make test, make test-alt)
   * - ``test_model_bi_age_order``
     - pipeline, one way
     - While the woken waiter replays, a younger op reaches S3 first and takes
       the freed BI entry.
     - passes (make test, make test-alt)
   * - ``test_model_bi_claim_passes``
     - pipeline, one way
     - The older waiter replays into a way emptied by a release and takes no
       BI entry, so the younger waiter is never woken.
     - passes (make test, make test-alt)

The protocol error log and its counter cannot be read before the register
block is built, so ``test_model_release_crossing_no_error`` checks the answers,
data and snoops of both orders but not yet the log.

Later work
----------

These features are not built, and their tests are not written yet.

.. list-table::
   :header-rows: 1
   :widths: 30 54 16

   * - Feature
     - Planned stimulus and check
     - Status
   * - WINDOW (DR6)
     - WINDOW with core requests queued into the range and a DMA write in
       flight
     - later work
   * - MOVE drain (DR10)
     - MOVE under full queues from all cores, reporting the drain time
     - later work
   * - MOVE targets
     - MOVE of a core with 1,024 tracked lines, half dirty, while 15 cores
       run random traffic. At most 6,000 cycles to CMD_DONE, and the other
       cores keep at least 85% of their accepted request rate.
     - later work
   * - strict domain mode
     - Out-of-domain holders with strict mode set and clear
     - later work
   * - SECDED
     - Single and double flips through the injection registers, found by a
       lookup and by the sweep walker
     - later work
   * - bypass port
     - INCR, WRAP, FIXED, narrow and unaligned bursts, strobes, DECERR
       outside windows, in-order responses, DECERR on memory R and B
     - later work
   * - maintenance
     - Clean and clean-invalidate by range, core and domain under traffic
     - later work
   * - registers
     - Access types, PSLVERR cases, W1C and counter clear
     - later work
   * - reconfiguration under random traffic
     - Shared random mix with MOVE, WINDOW and MAINT commands and DMA traffic
     - later work

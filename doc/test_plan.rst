Test plan
=========

The node is verified at the top level with cocotb and pyuvm. A
transaction-level model of the node, written from the interface specification,
predicts the responses, snoops and memory writes. The 16 cores are Python MESI
L1 models that keep the core rules and check each message they receive. Each
bank's memory is built on cocotbext-axi's AxiRam with an 80-cycle latency, and
bypass traffic comes from its AxiMaster. Registers are driven through the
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
       ``test_table_clean_unique_held``, ``test_table_clean_unique_lost``,
       ``test_table_releases``
     - One row of the transaction outcome table each, one line at a time on an
       idle node
     - not yet run
   * - ``test_protocol_errors``
     - Reserved REQ opcode, ReadShared and ReadUnique with the requester's bit
       set, snoop answers that no entry expects
     - not yet run
   * - ``test_release_paths``
     - WriteBack and Evict of owned, shared and untracked lines, RelComp ids
     - not yet run
   * - ``test_back_invalidation``
     - Fill one set past 16 ways with clean and dirty victims, BI of a line
       with a request in flight
     - not yet run
   * - ``test_dr1_same_set_back_to_back``
     - Misses to one set one cycle apart with one free way, a release right
       behind a request for its line
     - not yet run
   * - ``test_dr2_same_line_burst``
     - Bursts of requests for one line from many cores, timed against
       completions so that frees land between search and S4
     - not yet run
   * - ``test_dr3_clean_unique_snp_backpressure``
     - CleanUnique with sharers whose SNP ready is held low for long periods
     - not yet run
   * - ``test_dr4_writeback_crossing_snoop``
     - WriteBack crossing a ReadShared and a ReadUnique snoop, once with RSP
       to the owner delayed and once with SNP delayed, and against a BI
     - not yet run
   * - ``test_dr5_two_bank_snoop``
     - Random sharing of lines in both banks by the same cores, random SNP
       backpressure
     - not yet run
   * - ``test_dr6_window_queued``
     - WINDOW with core requests queued into the range and a DMA write in
       flight
     - later work
   * - ``test_dr7_reset_mid_traffic``
     - Reset of node, L1 models, memories and DMA master under traffic, then
       an access in the first cycle after reset on each port
     - not yet run
   * - ``test_dr8_set_full_tracker_near_full``
     - A set whose 16 ways all have sharers while the tracker is nearly full,
       checking BI entries go out in age order (with a MOVE once it lands)
     - not yet run
   * - ``test_dr9_read_queue_collision``
     - An S3 read in the same cycle as a tracker read after a snoop without
       data, checking that each read issues once
     - not yet run
   * - ``test_dr10_move_drain``
     - MOVE under full queues from all cores, reporting the drain time
     - later work
   * - ``test_dr11_replacement_bias``
     - A set with many multi-sharer lines and repeated single-sharer fills,
       checking the just-filled line survives the next miss
     - not yet run
   * - ``test_memory_errors``
     - SLVERR and DECERR on R and B, ``err`` on the response
     - not yet run
   * - ``test_reset_first_access``
     - APB, REQ and bypass valid raised in the first cycle after reset, held
       until ready
     - not yet run
   * - ``test_domain_strict``
     - Out-of-domain holders with strict mode set and clear
     - later work
   * - ``test_ecc_inject``
     - Single and double flips through the injection registers, found by a
       lookup and by the sweep walker
     - later work
   * - ``test_bypass_bursts``
     - INCR, WRAP, FIXED, narrow and unaligned bursts, strobes, DECERR outside
       windows, in-order responses
     - later work
   * - ``test_maint``
     - Clean and clean-invalidate by range, core and domain under traffic
     - later work
   * - ``test_registers``
     - Reset values, access types, PSLVERR cases, W1C and counter clear
     - later work

Random tests
------------

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Mix
     - Status
   * - ``test_random_private``
     - Each core on its own lines, reads and writes with evictions
     - not yet run
   * - ``test_random_shared``
     - All cores on a few hundred lines, all request types, random
       backpressure everywhere
     - not yet run
   * - ``test_random_hot_set``
     - Addresses confined to a few sets per bank, forcing victims and BIs
     - not yet run
   * - ``test_random_reset``
     - Shared mix with resets at random cycles
     - not yet run
   * - ``test_random_reconfig``
     - Shared mix with MOVE, WINDOW and MAINT commands and DMA traffic
     - later work

Random tests run on fixed seeds kept with the tests.

Target measurements
-------------------

``make test`` runs these with the other tests and prints the measured values.
The targets are the requirement's and a miss fails the test.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - Measurement
     - Pass
   * - ``test_target_throughput``
     - Random ReadShared and ReadUnique from 16 cores on both banks, 80-cycle
       memory. AR lines per cycle per bank over the steady part.
     - at least 0.45
   * - ``test_target_latency``
     - Single ReadShared and ReadUnique misses on an idle node. Cycles from
       the REQ transfer to ARVALID.
     - at most 5
   * - ``test_target_move``
     - MOVE of a core with 1,024 tracked lines, half dirty, while 15 cores run
       random traffic. Cycles to CMD_DONE, and the other cores' accepted
       request rate against a run without the MOVE.
     - at most 6,000 cycles, and at least 85% (later work)

Cover points
------------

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

Murphi counterexamples
----------------------

Each counterexample found by ``make model`` becomes a directed test. The
model runs fill this table.

.. list-table::
   :header-rows: 1
   :widths: 25 20 40 15

   * - Test
     - Model
     - Trace
     - Status
   * - (none yet)
     -
     -
     -

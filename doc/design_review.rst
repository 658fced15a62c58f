Design review
=============

The architecture plan was reviewed before any design work by reviewers who
had no part in writing it and were given only the requirements and the plan.
They worked concrete cases through the plan (operations meeting on one line or
resource, full queues, errors and resets in mid-operation) and recomputed its
budgets.
Each fault below was shown with a failing case, and the plan was fixed before
the RTL was started. The fixes are part of the interface specification and the
architecture notes.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 28 20 8

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
     - Status
   * - DR1
     - high
     - Two misses to one set one cycle apart, with one invalid way. The second
       op reads the set before the first one writes it, so both take the same
       way and the first line is no longer tracked. A release directly behind
       a request for the same line undoes the request's bit in the same way.
     - S2 forwards the ops two and three ahead, and S3 merges the op directly
       ahead from its S4 register. This covers both lanes. A parked op's write
       is never forwarded.
     - ``test_dr1_same_set_back_to_back``, ``test_dr1_request_then_release``,
       ``test_dr1_traffic_and_release_same_set``, pipeline Murphi model.
       Traffic against the sweep lane is not tested yet.
     - passes (make test, make test-alt, make model)
   * - DR2
     - high
     - An ACTIVE entry frees while a request for its line is between its CAM
       search and S4. The request is either replayed twice, giving two reads
       and two responses, or parks with nothing left to wake it.
     - PARKED is registered at S4 and only PARKED entries replay. An op in
       flight records frees of its line and BI frees, and is queued for replay
       at once if it parks.
     - ``test_dr2_same_line_burst``, ``test_dr2_same_line_burst_timed``,
       pipeline Murphi model
     - passes (make test, make test-alt, make model)
   * - DR3
     - high
     - CleanUnique while a sharer's SNP port is stalled. CompE leaves and the
       entry frees before the sharer has answered, so the requester writes
       while the sharer still reads, and the late answer lands on the entry's
       next user.
     - DataE, DataS and CompE wait for all snoop answers and awaited releases.
       The entry frees only when the requester takes the last beat.
     - ``test_dr3_clean_unique_snp_backpressure``, message Murphi model
     - passes (make test, make test-alt, make model)
   * - DR4
     - high
     - The owner's WriteBack reaches the pipeline after the request's lookup
       and is recorded, but RelComp reaches the core after the snoop. The core
       answers RELEASE_PENDING and the entry waits for a release that has
       already been seen.
     - A release-seen bit per target. With it set, any answer without data
       goes straight to the memory read. Only RELEASE_PENDING with the bit
       clear waits.
     - ``test_dr4_writeback_crossing_snoop``,
       ``test_wb_crossing_snoop_relcomp_first``,
       ``test_wb_crossing_snoop_snoop_first``, message Murphi model in both
       orders
     - passes (make test, make test-alt, make model)
   * - DR5
     - high
     - Both banks multicast to the same two cores, and each core's SNP port
       grants a different bank. A multicast that waits for all its ports at
       once never sends.
     - Each target's snoop goes when its own port takes it, with a per-entry
       mask of targets still to send.
     - ``test_dr5_two_bank_snoop`` (random, snoop-heavy sharing on both banks,
       random SNP backpressure)
     - passes (make test, make test-alt)
   * - DR6
     - high
     - A core request into a window's new range is decoded before the hold and
       waits in its ingress queue. It is admitted after the sweep has passed
       its set and caches the line dirty, so the window goes live with a
       tracked dirty line.
     - Core requests are held at the arbiters as a grant mask, which covers
       queued requests. Admitted entries in range drain before the sweep.
     - A test with queued core requests into the range and a DMA write in
       flight, not written yet
     - later work
   * - DR7
     - high
     - Reset in mid-traffic with an AW taken and its W not sent, or with reads
       outstanding. After reset the memory pairs new W data with the old AW
       and returns old R data on reused IDs.
     - The node, the cores and the AXI peers share one reset asserted
       together. No port drives valid or ready during reset.
     - ``test_dr7_reset_mid_traffic`` (memories and L1 models reset with the
       node, then an access in the first cycle after reset),
       ``test_reset_first_access``. The testbench has no DMA master yet,
       because the bypass port is later work.
     - passes (make test, make test-alt)
   * - DR8
     - medium
     - A moving core's request parked for a BI entry loses each freed entry
       to younger lookups of other domains, so MOVE never leaves its drain
       step.
     - BI entries go out in age order, and a freed one is kept for the oldest
       waiter.
     - ``test_dr8_set_full_tracker_near_full``, pipeline Murphi model (BI
       age order and progress), ``test_dr8_set_full_during_move``
     - passes (make test, make test-alt, make model), except
       ``test_dr8_set_full_during_move``, a known issue until MOVE is built
   * - DR9
     - medium
     - The AR register is loaded from S3 and also by reads issued after
       snoop answers or a crossing release. S3 cannot wait, so a collision
       drops a read.
     - One read queue in the memory master. S3 loads AR directly only when
       that queue is empty.
     - ``test_dr9_read_queue_collision``, assertion ``no_read_dropped`` in
       the memory master's checker, ``test_dr9_throughput_with_snoops``
     - passes (make test, and make test-alt for the collision test)
   * - DR10
     - low
     - With 16 cores keeping their queues full, a moving core's queued
       requests win about once every 34 cycles, so the drain takes about 700
       cycles instead of the 200 budgeted.
     - Moving cores' queued requests get arbiter priority during the drain.
       The budget was updated.
     - A test of MOVE under full queues that reports the drain time, not
       written yet
     - later work
   * - DR11
     - low
     - Fewest-sharers replacement keeps evicting the line just filled (one
       sharer) in a set whose other lines have more sharers, and the reserved
       BI entries fill up.
     - The fewest-sharers choice is made only within the half of the set that
       the pLRU root marks as older.
     - ``test_dr11_replacement_bias``, ``test_random_hot_set``
     - passes (make test, and make test-alt for the directed test)

Found after the review
----------------------

Two more faults showed up once the RTL ran. Neither was in the plan that was
reviewed.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 28 20 8

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
     - Status
   * - F1
     - high
     - The lookup-lane budget counted 0.45 requests and 0.45 releases per
       cycle. About a fifth of requests take their data from an owner and
       issue no read, so 0.45 reads per cycle needs about 1.02 lookups per
       cycle on a lane that takes one. ``make test`` measured 0.406 and 0.427
       AR lines per cycle against the 0.45 target.
     - Planned: a release lane on the idle sub-array, shared with the sweep.
     - ``test_throughput``
     - known issue
   * - F2
     - medium
     - Stage A gave releases strict priority, so a stream of releases held
       back every request and replay of a bank.
     - After two releases in a row, a waiting replay or request takes the
       next slot.
     - ``test_release_flush_fairness``
     - passes (make test, make test-alt)

Model runs
----------

``make model`` runs the two Murphi models with rumur, outside CI. The last
run found no error in either model. What each model leaves out and its
counterexamples are in the model notes, and each counterexample has a
directed test in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Model
     - Checks
     - Covers
     - Status
   * - message model
     - Ownership, data value, no lost or duplicated message, deadlock, with
       unexpected messages as errors. Both orders of RelComp against a snoop.
     - DR3, DR4
     - no error in 1,795,425 states (make model)
   * - pipeline model
     - Cycle by cycle stages A to S4, tracker states, CAM, forwarding and
       replay, with only the stalls and bypasses of the architecture.
     - DR1, DR2, DR8
     - no error in 3,880,430 states with two ways and 293,776 with one way
       (make model)

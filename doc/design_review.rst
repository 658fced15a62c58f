Design review
=============

The architecture plan was reviewed before any design work by reviewers who
had no part in writing it and were given only the requirements and the plan.
They worked concrete cases through the plan (operations meeting on one line or
resource, full queues, errors and resets in mid-operation) and recomputed its
budgets. DR1 to DR11 come from that review, and the plan was fixed before the
RTL was started.

A second reading of the requirements and the plan, against the plan as it then
stood, found DR12 to DR15. DR16 comes from the measured throughput, and DR17
and DR18 from a review of the second lane that DR16 adds. Each fault was shown
with a failing case, and the plan was fixed. The fixes are part of the
interface specification and the architecture notes.

Findings
--------

Status names the runs in which the covering tests last passed. The
``make test`` and ``make test-alt`` entries are from one ``make ci`` run of
the complete node.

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
       Traffic against the sweep and release lane on one set is covered by
       the unit test ``test_back_to_back_lanes_one_set`` (``dv/unit/sf_pipe``)
       and the ``pipeline_sweep`` model run.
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
       pipeline Murphi model, ``p_woken`` and ``p_rsp_once`` (tracker
       harness, k-induction on 6 and 8 tracker entries)
     - passes (make test, make test-alt, make model, make formal)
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
       ``test_wb_crossing_snoop_snoop_first``,
       ``test_model_release_crossing_no_error``, message Murphi model in both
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
     - ``test_dr6_window_queued_requests``, the ``window_queued`` model run
     - passes (make test, make model)
   * - DR7
     - high
     - Reset in mid-traffic with an AW taken and its W not sent, or with reads
       outstanding. After reset the memory pairs new W data with the old AW
       and returns old R data on reused IDs.
     - The node, the cores and the AXI peers share one reset asserted
       together. No port drives valid or ready during reset.
     - ``test_dr7_reset_mid_traffic`` (memories and L1 models reset with the
       node, then an access in the first cycle after reset),
       ``test_reset_first_access``, ``test_bypass_reset_mid_traffic`` (DMA
       master reset with the node)
     - passes (make test, and make test-alt for the first two)
   * - DR8
     - medium
     - A moving core's request parked for a BI entry loses each freed entry
       to younger lookups of other domains, so MOVE never leaves its drain
       step.
     - BI entries go out in age order, and a freed one is kept for the oldest
       waiter.
     - ``test_dr8_set_full_tracker_near_full``, pipeline Murphi model (BI
       age order and progress), ``test_dr8_set_full_during_move`` (MOVE done
       in 2,234 cycles), ``p_quiesce`` (tracker harness with 2 general
       entries: a closed core's entries are gone 40 cycles after the close
       with one-cycle answers and 64 with two-cycle answers, k-induction)
     - passes (make test, make test-alt for the first test, make model,
       make formal-quiesce before the slice). On this revision the 40-cycle
       bound passed again. The 64-cycle run reached its time limit with its
       induction step passed, and its base case passed in a run of its own
       (test plan, Quiesce bound).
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
     - ``test_dr10_move_drain`` (MOVE under full queues, reports the drain
       time, 148 cycles)
     - passes (make test)
   * - DR11
     - low
     - Fewest-sharers replacement keeps evicting the line just filled (one
       sharer) in a set whose other lines have more sharers, and the reserved
       BI entries fill up.
     - The fewest-sharers choice is made only within the half of the set that
       the pLRU root marks as older.
     - ``test_dr11_replacement_bias``, ``test_random_hot_set``
     - passes (make test, and make test-alt for the directed test)
   * - DR12
     - high
     - A ReadShared passes S1 just before a BI of the same line puts its dirty
       beats into the writeback buffer. The BI frees before the read reaches
       S3, so S3 issues a plain miss that the S1-time buffer check never saw,
       and memory returns the stale line.
     - The memory master orders a read where it arrives (the read queue, or
       S3's cycle on the direct AR path) against every buffer slot held then.
     - ``test_dr12_bi_dirty_beats_meet_read``, unit test
       ``dirty_beats_before_direct_read`` (``dv/unit/mem``)
     - passes (make test, and make test-alt for the top-level test)
   * - DR13
     - high
     - With every BI entry busy, P parks for one and Q parks behind P. An
       entry frees and P is queued, but an Evict has meanwhile emptied a way
       of P's set, so P proceeds without a victim. No BI free is left to wake
       Q, and every later lookup that needs a victim parks behind Q, so the
       bank hangs.
     - Level wake-up. While a BI entry is free and an entry is parked for one,
       the oldest such entry is queued for replay.
     - ``test_dr13_bi_waiter_passes_wakeup``, tracker unit tests
       ``bi_wake_after_waiter_needs_none``,
       ``bi_wake_when_both_parked_before_free`` and
       ``bi_wake_after_waiter_parks_on_line``, the ``pipeline_one_way``
       model run
     - passes (make test, make test-alt, make model)
   * - DR14
     - high
     - A WINDOW that copies all eight shadow windows restores a window that
       firmware changed earlier, or makes live a staged window that was never
       swept, so DMA reads stale memory.
     - WINDOW names one window, and only that window is copied from shadow to
       active.
     - ``test_dr14_one_window_of_two_staged``
     - passes (make test)
   * - DR15
     - high
     - A read gets SLVERR after the filter has already recorded the requester
       as owner. A core that drops the bad data and asks again finds itself
       as owner, snoops nobody and waits for owner data that never comes, so
       the line and any MOVE of that core hang.
     - The core installs the line from an errored response, with undefined
       data. A request from a core whose presence bit is set is logged and
       served as if the bit were clear, from memory.
     - ``test_dr15_retry_after_read_error``, unit test
       ``test_request_with_bit_set`` (``dv/unit/sf_pipe``)
     - passes (make test, and make test-alt for the top-level test)
   * - DR16
     - high
     - Budget. When a fifth of random requests are served by an owner, 0.45
       reads per cycle needs about 0.57 requests and 0.45 releases per cycle,
       more than one lookup lane takes. The bank measured 0.41 and 0.43 lines
       per cycle.
     - Releases also use the second lane, on the sub-array that the traffic
       lane leaves free, beside the sweep passes.
     - ``test_throughput`` (0.475 and 0.473), ``test_rcfg_move_target``
       (other cores at 0.970 of their rate)
     - passes (make test)
   * - DR17
     - high
     - Budget. At 0.57 responses per cycle the line-data buffer must read and
       write more than one beat per cycle. A single 256-bit 1R1W array keeps
       entries alive longer, and the bank stays near 0.40.
     - One RAM per beat, so a whole line is read per cycle and an R beat and
       a snoop beat are written in parallel unless they carry the same beat.
     - ``test_throughput``
     - passes (make test)
   * - DR18
     - high
     - Releases take the second lane only when the traffic lane holds a
       request. Snoop-served requests to even sets keep the traffic lane on
       the even sub-array, so an even-set WriteBack never gets a slot. A
       request waiting for that release never completes, the BIs behind it
       hold the reserved entries, and MOVE never leaves its settle step.
     - A release with no place in the second lane takes the traffic lane
       ahead of replays and requests, at most two in a row, so each release
       is looked up within a bound.
     - ``test_dr18_release_on_held_subarray``, and the pipeline checker's
       release bound (``a_release_run_bounded``, ``a_release_wait_bounded``:
       a release offered is taken within 3 cycles). No proof covers it: the
       tracker harness keeps the second lane idle, so its quiesce bound
       (``make formal-quiesce``) has every release in the traffic lane.
     - passes (make test, make test-alt)

Review of the LLC slice and the sweep rate
------------------------------------------

One reviewer read the requirements and the plan with the LLC slice added and
recomputed its budgets. The lookup slots, the data sub-arrays, the line-data
buffer's write ports and the 12-cycle hit came out within budget, and DR19 to
DR24 were found. DR25 comes from the measured sweep rate of the built node,
and DR26 from its measured MOVE rate with the moving lines in one sub-array.
The plan was fixed for each of them. The table names the top-level tests
that exercise each row, followed by the unit tests that do. We ran every
named test by name on this revision, the top-level ones on Verilator through
``dv/tests/run.py`` and the unit ones through their make targets, and Status
gives the result.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 28 20 8

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
     - Status
   * - DR19
     - high
     - A WriteBack of X misses and evicts dirty Z from way W. The victim
       read corrects a bit of Z and queues a scrub behind the write of X into
       W, so the scrub puts Z's bytes over X and later hits on X return Z.
     - A victim read never scrubs. A hit read that corrects writes the line
       back as the next op of its queue, and skips it when a younger queued
       op writes that way.
     - ``test_llc_victim_error_under_writeback`` (a corrected error in a
       dirty victim whose way a WriteBack takes),
       ``test_llc_scrub_skipped_by_write`` (a correcting hit read followed
       at once by a WriteBack into its way),
       ``test_llc_clean_keeps_stored_error`` (an LLC clean's read of a
       corrected line writes no scrub, so the next hit corrects it again); in
       the data unit's testbench (``dv/unit/llc_data``)
       ``test_dr19_victim_error_then_writeback`` and
       ``test_dr19_scrub_then_younger_write``
     - passes (make test, make unit-llc-data)
   * - DR20
     - high
     - Sixteen ReadShared requests hit pinned ways of even sets and each
       reserves a data-queue place for its later op, filling the even queue.
       Their owners' WriteBacks are answered "release pending", and each
       release needs a place at stage A that never frees, so the bank hangs.
     - Each tracker entry has a queue place of its own for its one later op,
       held from S3. Stage A counts only the ops that S4 pushes, from a pool
       that never waits on requests or releases.
     - ``test_llc_owner_snoops_cross_writebacks`` (sixteen owner snoops on
       even sets answered RELEASE_PENDING, under a cycle watchdog); in the
       data unit's testbench ``test_entry_places_with_full_pool`` (every
       entry's join taken while stage A is refused for a full pool), and the
       pipeline's LLC checker (``a_pool_hold_bounded``: a pool stays without
       room for at most 325 cycles while an op waits for it)
     - passes (make test, make unit-llc-data)
   * - DR21
     - high
     - Z is dirty in the LLC and core A holds a newer Z in M. A's WriteBack
       data waits in a slot, then a miss evicts Z into a later slot ordered
       behind it. B's read of Z misses the LLC, so memory gets A's data and
       then the old Z, and B reads the old line.
     - A slot joins its line's memory write order at the S3 that sends it to
       memory, not when its data arrives. The filter lists the releaser until
       then, so coherent reads snoop it and wait.
     - ``test_llc_writeback_behind_victim``,
       ``test_random_llc_small_footprint_writebacks``, message Murphi model
       run ``llc_miss``; in the memory master's
       testbench ``llc_slot_joins_at_s3`` (a kept WriteBack joins behind a
       victim of its line taken earlier)
     - passes (make test, make unit-mem)
   * - DR22
     - medium
     - A fill from an R with SLVERR writes undefined data under good check
       bits. After the requester evicts it, another core hits the way and
       gets the bad line with no error flag.
     - A fill from an errored R writes check bits that are uncorrectable in
       every word, so every later hit flags the error.
     - ``test_llc_errored_fill_then_hit``; in the data unit's testbench
       ``test_dr22_errored_fill``
     - passes (make test, make unit-llc-data)
   * - DR23
     - medium
     - An LLC clean runs over a range while a BI of a line in it pins its
       dirty way. The pass skips the pinned way, the BI frees, and the line
       is still dirty after CMD_DONE.
     - A pass that finds a pinned way in range revisits the set until the
       pin ends.
     - ``test_llc_clean_with_pinned_dirty_way`` (the dirty way is pinned
       by an owner snoop rather than a BI),
       ``test_llc_maint_clean_random_traffic`` and
       ``test_llc_maint_clean_inv_random_traffic`` (memory checked at
       CMD_DONE beside random traffic), ``test_llc_clean_inv_waits_for_pinned_fill``
       (a clean-invalidate revisits a way pinned by a fill),
       ``test_llc_clean_waits_for_writes`` (revisits with the writeback buffer
       full, CMD_DONE after every B); in the LLC decision unit's testbench
       ``test_maintenance_pass`` (passes over dirty, clean and pinned ways).
       No test pins the way by a BI, as the failing case has it. A sweep BI
       cannot meet an LLC MAINT, since one command runs at a time, and no test
       arranges a victim BI of a dirty range line during an LLC clean.
     - passes (make test, make unit-llc-decide)
   * - DR24
     - medium
     - With WriteBacks moving from the writeback buffer into the LLC and
       dirty victims moving out through it, its one 256-bit write and read
       port run at 0.86 to 0.9 beats per cycle at 0.45 lines per cycle.
     - The writeback buffer gets one RAM per beat, so a whole line moves
       between it and the data arrays in one cycle.
     - ``test_llc_memory_port_throughput``; in the memory
       master's testbench ``kept_lines_whole_line_ports`` (whole-line reads
       and writes of the beat RAMs)
     - passes (make test, 0.491 and 0.490 AR lines per cycle in banks 0
       and 1, and make unit-mem)
   * - DR25
     - high
     - Random traffic held on the even sub-array. The odd cursor finishes in
       about 1,024 cycles and the even cursor then gets one pass in 8 cycles,
       so a sweep of 1,024 sets per bank took 5,096 cycles against 2,048.
     - Each cursor is owed one pass in every four cycles with a lag limit of
       three passes, and a cursor at its limit takes its sub-array from the
       traffic lane for one cycle.
     - ``test_sweep_rate_one_subarray``, ``test_sweep_rate_odd_subarray``,
       ``test_sweep_rate_random_traffic`` and its seed 5 case, the loss
       measurements ``test_sweep_loss_one_subarray`` and
       ``test_sweep_loss_odd_subarray``, the seed sweep of ``make seeds``,
       ``test_rcfg_move_target``, and the walker checker's
       ``a_lag_within_limit``
     - the six sweep-rate and loss tests pass (make test, 2,064 to 2,065
       cycles a sweep). With the slice, ``make seeds`` ran the three
       sweep-rate tests on seed 54 only (2,064 cycles each, passing).
       ``test_rcfg_move_target`` was not run again for this table.
   * - DR26
     - high
     - The moving core's 1,024 lines lie in the even sets of bank 0 and the
       odd sets of bank 1, and all 512 dirty ones are in bank 0, under mixed
       traffic. Every dirty sweep BI of bank 0 writes one data sub-array,
       where a write from the writeback buffer took about three lane cycles,
       and the cursor that holds the lines spins revisits that find no sweep
       BI, all urgent once the other cursor is done. The other cores kept
       73.6% to 81.2% of their rate.
     - The data lane reads the line of the op behind the head into a second
       line buffer, so writes issue two in three cycles, and a filter
       sweep's revisit waits for room for a sweep BI.
     - ``test_rcfg_move_target_mixed_one_subarray``,
       ``test_rcfg_move_target_mixed``, ``test_rcfg_move_target``, the data
       unit's ``test_write_rate`` and the reconfiguration unit's
       ``test_sweep_revisits_wait_for_room``
     - the three MOVE target tests pass (seeds 1 to 4 of the mixed ones,
       96.3% to 99.5% and 94.1% to 96.5% of the run without the MOVE), and
       both unit tests pass (make test)

Cases of the second review
--------------------------

The second review worked four cases through the plan. Each was then checked
against the design as it stood.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Case
     - Id
     - Found on the design
   * - A read passes the dirty data of a BI that finishes while the read is
       in the pipeline.
     - DR12
     - The landed memory master already made the order check where the read
       arrives. The timing rework (C1) kept it and added the compare with the
       beat in the new beat stage. ``dirty_beats_before_direct_read``
       (``dv/unit/mem``) and ``test_dr12_bi_dirty_beats_meet_read`` pass.
   * - A BI waiter is never woken when the older waiter no longer needs a BI.
     - DR13
     - The level wake-up was already in the tracker. We tightened it so that
       an entry that parks on a line hazard leaves the BI queue.
       ``bi_wake_after_waiter_needs_none`` (``dv/unit/trk``) and
       ``test_dr13_bi_waiter_passes_wakeup`` pass.
   * - WINDOW swaps all eight windows.
     - DR14
     - The built WINDOW copies only the named window.
       ``test_dr14_one_window_of_two_staged`` passes.
   * - A retry after a memory read error matches no row of the outcome table.
     - DR15
     - The pipeline already served it as if the presence bit were clear. The
       specification now says that the case of the recorded owner is the
       "owner skipped" row, with DataS for ReadShared.
       ``test_request_with_bit_set`` (``dv/unit/sf_pipe``) and
       ``test_dr15_retry_after_read_error`` pass.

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
     - The second lane for releases and sweep passes (DR16)
     - ``test_throughput``, now 0.475 and 0.473 AR lines per cycle
     - passes (make test)
   * - F2
     - medium
     - Stage A gave releases strict priority, so a stream of releases held
       back every request and replay of a bank.
     - After two releases in a row, a waiting replay or request takes the
       next slot.
     - ``test_release_flush_fairness``
     - passes (make test, make test-alt)

Code review of the landed RTL
-----------------------------

A review of the RTL that had landed before the register block, bypass unit,
reconfiguration engine, sweep walker and second lane found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 27 28 25 15

   * - Id
     - Case
     - Fix
     - Test or run
     - Status
   * - C1
     - Timing. Synthesis of the full build left the memory master about
       490 ps and the snoop engine about 190 ps short (ideal clocks, before
       repair). The path ran from the snoop-answer staging in ingress through
       the snoop engine into the writeback buffer's per-line dependency
       registers.
     - Flops on that path. Snoop answers and WriteBack beats leave ingress
       from 2-entry output queues. The snoop engine's writeback beats leave
       from a 2-entry queue and its line-data writes are registered. The
       memory master registers every writer beat and works out dependencies
       from registered state.
     - ``make synth``, and a standalone synthesis of each unit run by hand
       when the fix was made. The memory master's worst path was
       then the AW issue arbiter at -9 ps before repair and +88 ps by the
       layout estimate, and the ``snp_mem_wb`` path went from 475 to 904 ps of
       slack. Ingress +455 ps, snoop engine +202 ps and router +548 ps before
       repair. Full-build figures are in the README (make synth).
     - met by the layout estimate (+274 ps) and in the routed banks. Before
       repair the memory masters are 64.6 ps short in the latest
       ``make synth`` (README)
   * - C2
     - ``node_core_req_ready`` depended on the address bit of the offered
       request, a combinational path from a core input to a core output.
     - REQ ready is a flop, high when both of the core's bank queues will
       have room.
     - ``test_c2_req_ready_ignores_payload``, and ``a_req_ready_registered``
       in the ingress checker
     - passes (make test, make test-alt)
   * - C3
     - The RelComp queues hold four RelComps per core and bank and relied on
       the four-release limit, so a core that broke the limit could lose a
       RelComp.
     - REL ready waits for RelComp space for every release taken and one
       more. A release beyond the limit is logged (class 3) and served.
     - ``test_c3_fifth_release_held_off``
     - passes (make test, make test-alt)
   * - C4
     - Mutant ``rsp-03`` (the router's RelComp turn) survived every test and
       was waived without a proof of equivalence.
     - A unit test whose tracker offers a core a response in every cycle its
       buffer is free, while RelComps of both banks and lanes wait. Each
       RelComp must leave after at most two responses.
     - ``relcomp_turn_against_fast_tracker`` (``dv/unit/ingress``)
     - killed, waiver removed
   * - C5
     - The mutant runner copied untracked files into each mutant tree,
       including build folders and the trees of earlier mutants.
     - It copies tracked files only, as they are in the work tree.
     - ``dv/mutants/run.py --self-check`` on a scratch repository
     - passes

Code review of the complete node
--------------------------------

A review of the node with every unit at the top level found the cases below.
N9 and N10 came from a reading of the interface specification against the
tests.

.. list-table::
   :header-rows: 1
   :widths: 5 27 28 25 15

   * - Id
     - Case
     - Fix
     - Test or run
     - Status
   * - N1
     - The strict MOVE test counted 564 domain violations against the
       model's 316 to 321 and checked only the lower bound.
     - The specification now says which lookups log a violation. The node
       already followed it. The model missed request snoops sent while a
       sweep ran and judged a ReadShared's owner at the response, and now
       counts per request between two bounds.
     - ``test_rcfg_random_move_strict``, model cases in ``dv/env/tests``
     - passes (make test)
   * - N2
     - DataE for a ReadShared while a core of the same domain held the line,
       seen once and not reproduced.
     - A seed sweep of every random test (``make seeds``). It did not recur.
       Its three failures were two start states, where the testbench drove
       reset after the first clock edge, and one model error.
     - ``test_random_seed_1_seed4``, ``test_random_seed_1_seed7``,
       ``test_rcfg_random_maint_seed4``, ``test_outputs_drop_with_rst_n``
     - passes (make test), and the DataE case is open
   * - N3
     - The non-strict MOVE tests shared one line pool across domains, so the
       model stopped checking the moving core's lines after the swap.
     - One pool per domain and a small shared pool whose lost lines are
       counted.
     - ``test_rcfg_reset_mid_move``, ``test_dr10_move_drain``
     - passes (make test)
   * - N4
     - The reconfiguration engine trusts the ingress and tracker statuses
       after six idle cycles, and nothing checked it.
     - Top-level assertions at sweep start, in every cycle of the sweep and
       settle steps, at swap and window copy, and a drain bound.
     - ``rwz_quiesce_chk`` in every top-level test, ``test_move_request_at_close``;
       the deliberate test bug of the test plan
     - passes (make test, make test-alt); a count cut to two was not caught,
       also not by ``a_sweep_no_request``
   * - N5
     - The tracker inferred a running sweep from the passes it saw, with a
       64-cycle timer, so the first pass of each sweep found no BI entry.
     - The walker's sweep-active flag keeps the entry from the sweep's start
       until it is done.
     - ``test_rcfg_move_target``, tracker and reconfiguration unit testbenches
     - passes (make test)
   * - N6
     - The snoop engine's writeback queue repeated the ingress queue, the
       bypass sides repeated the window-busy loop, and a pipeline signal was
       read only by a checker.
     - One shared queue module, one window-busy module, and the signal
       dropped.
     - ``dv/unit/ingress``, ``dv/unit/byp``, ``dv/unit/sf_pipe``
     - passes (make test)
   * - N7
     - The top-level tests did not run through a pyuvm environment.
     - Per-channel agents, the L1 and reference models and a scoreboard on
       analysis ports, with every test a ``uvm_test``.
     - every top-level test
     - passes (make test, make test-alt)
   * - N8
     - Timing. Synthesis before repair left the pipeline about 1.5 ns short
       and four more units short.
     - Pipeline S2 and S3 paths, tracker admission and replay take, ingress
       queue slots, memory master arrival stage and snoop engine input
       register.
     - ``make synth``
     - met by the layout estimate (+274 ps) and in the routed banks. Before
       repair the memory masters are 64.6 ps short in the latest
       ``make synth`` (README)
   * - N9
     - A clean, or a clean-invalidate by core or domain, leaves its line in
       the filter. A miss into the set evicts it while the sweep BI still
       snoops, and the victim's BI snoops at once, so the owner holds a
       SnpShared and a SnpInvalid of one line.
     - Each BI counts the request and sweep BI of its line at birth and
       snoops once they have freed. The specification allows one
       unanswered snoop per line per core.
     - ``test_clean_bi_then_victim_bi``, ``one_bi_snoop_per_line`` in the
       tracker checker, tracker unit testbench
     - passes (top-level run on Verilator, tracker unit testbench), and
       covers M1
   * - N10
     - A clean's BI that waits for a request of its line snoops after the
       MAINT's CMD_DONE (64 cycles later in ``test_rcfg_random_maint_seed4``).
     - MAINT settles until no sweep BI is live before CMD_DONE.
     - ``test_maint_done_after_waiting_bi``
     - passes (top-level run on Verilator)

Faults found by the meeting tests
---------------------------------

The directed tests of requests meeting on one line or on the error counters,
and the seed sweep of the random tests, found the faults below. Each failing
test was written down as a known issue when it was found, and taken off the
list once it passed.

.. list-table::
   :header-rows: 1
   :widths: 5 8 30 27 15 15

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - M1
     - high
     - A victim BI of a line snoops a holder while a sweep BI of that line
       (a clean, a clean-invalidate by core or a MOVE) still waits for that
       holder's answer. Two entries of the line are then active, and a core
       can hold two unanswered snoops of one line.
     - The N9 fix. Each BI snoops only once the request and sweep BI of its
       line that it counted at birth have freed.
     - ``test_spec_clean_sweep_meets_victim_bi``,
       ``test_spec_invalidating_sweep_meets_victim_bi``,
       ``test_rcfg_random_maint_seed9``, ``test_rcfg_random_maint_seed13``,
       ``test_rcfg_random_maint_seed19``, ``test_rcfg_random_maint_seed29``
     - passes (make test)
   * - M2
     - medium
     - Snoop answers of reserved kinds from eight cores close together were
       counted short (RWZ_CNT_PROTOCOL 40 after 64 answers).
     - Every protocol error found in ingress enters a backlog count, and
       each report carries up to 31 errors.
     - ``test_spec_reserved_answer_burst``,
       ``protocol_error_bursts_counted_exactly`` (ingress unit)
     - passes (make test)
   * - M3
     - low
     - From the random start states of seeds 24 and 27, a bound checker
       fires at time 0, before the testbench drives ``rst_n``.
     - The bound checkers, ``a_swap_no_snoop`` of ``rwz_quiesce_chk`` and
       ``a_done_after_all`` of ``rwz_snp_prop_chk`` included, are armed at
       the first reset.
     - ``test_random_seed_1_seed24``, ``test_random_seed_1_seed27``
     - passes (make test)

Model runs
----------

``make model`` runs the two Murphi models with rumur, outside CI, in nine
runs. The last run of each found no error. What each run leaves out and the
counterexamples are in the model notes, and each counterexample has a
directed test in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 18 47 15 20

   * - Run
     - Checks
     - Covers
     - Status
   * - ``messages``
     - Message model. Ownership, data value, no lost or duplicated message,
       deadlock, with unexpected messages as errors. Both orders of RelComp
       against a snoop. MOVE, no window.
     - DR3, DR4
     - no error in 519,768 states (make model)
   * - ``window``
     - Message model with a WINDOW that moves the window, before or after
       the MOVE, and bypass reads and writes into the new range
     - WINDOW holds and sweep. The copy of one window of eight (DR14) is
       left to the directed test, since the model has one window.
     - no error in 424,725 states (make model)
   * - ``window_queued``
     - The same WINDOW with core requests into the new range queued or
       admitted when it starts
     - DR6
     - no error in 262,045 states (make model)
   * - ``window_open``
     - A window opened where none was active, with traffic BIs in the range
       while the holds are on
     - WINDOW holds against traffic BIs
     - no error in 359,174 states (make model)
   * - ``llc_hit``
     - Message model with the slice holding both lines, so every lookup
       hits, and traffic BIs of held lines
     - The WriteBack crossing a snoop and a BI on a held, pinned way
     - no error in 362,849 states (make model)
   * - ``llc_miss``
     - Message model with two filter ways and one slice way, allocation
       optional, and the MOVE's sweep BIs
     - DR21, and the crossing on a line that the slice does not hold
     - no error in 208,134 states (make model)
   * - ``pipeline``
     - Pipeline model, two ways. Stages A to S4 cycle by cycle, tracker
       states, CAM, forwarding and replay, with only the stalls and bypasses
       of the architecture.
     - DR1, DR2
     - no error in 324,169 states (make model)
   * - ``pipeline_one_way``
     - Pipeline model, one way, so lookups park for BI entries
     - DR8, DR13
     - no error in 274,836 states (make model)
   * - ``pipeline_sweep``
     - Pipeline model, one way, with one sweep pass at any cycle
     - DR1 (sweep against traffic on one set)
     - no error in 440,338 states (make model)

The message model found that a request queued into the new range is served
after the window goes live. The specification now says so. No run exercises
the order of bypass and coherent accesses of one line, so a run in which a
bypass piece skips the hazard rule still passes. That order is left to
directed tests.

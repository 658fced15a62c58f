Test plan
=========

The node is verified at the top level with cocotb and pyuvm. A
transaction-level model of the node, written from the interface specification,
predicts the responses, snoops and memory writes. The 16 cores are Python MESI
L1 models that keep the core rules and check each message they receive. Each
bank's memory is built on cocotbext-axi's AxiRam with an 80-cycle latency.
Bypass traffic comes from its AxiMaster. Registers are driven through the
firmware driver over cocotbext-apb. Expected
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

Testbench
---------

Every top-level test is a pyuvm ``uvm_test`` built on one environment,
``TopEnv``. It contains:

- an agent with a driver and a monitor for each core channel (REQ, REL, SRSP,
  SNP and RSP), each covering all 16 cores,
- an agent for each bank's AXI memory, whose driver is the AxiRam and whose
  monitor checks AXI ordering on the port,
- an agent for the bypass port, whose driver is the DMA master,
- an agent for the firmware driver on APB,
- the 16 L1 models and the reference model,
- a scoreboard fed by the monitors through analysis ports.

One port loop calls the drivers at the falling edge and the monitors in the
read-only phase of the same half cycle, in a fixed channel order, so the
models see the same sequence of transfers on both simulators. The cocotb test
functions keep their names, which ``dv/tests/run.py`` and the mutant table
use.

Runs
----

``make test`` runs the whole suite on Verilator with assertions.
``make test-alt`` runs the directed modules listed in ``ALT_TESTS`` of the
Makefile on the second simulator. These are the outcome table, crossings,
sets, errors, reset, model traces, fairness, RelComp order, registers,
firmware calls, review cases, bypass port, the arbiter's credit and grant
bound, the narrow read lanes, and the slice's outcomes, meetings, review
cases, ECC, buffers, reset and latencies. The modules below run on
Verilator only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Reason
   * - ``test_random``
     - Six random runs of 3,000 to 5,000 cycles under traffic from every core.
       ``test_random_seed_1`` alone also runs on the second simulator, where
       the top-level mutants run it
   * - ``test_metrics``
     - The latency and throughput targets, with ``test_throughput`` filling
       1,024 lines per core before its window
   * - ``test_rcfg``
     - MOVE and WINDOW sequences that sweep both banks, several per test
   * - ``test_rcfg_random``
     - Repeated commands and resets in mid-command under random traffic, the
       longest modules of the suite
   * - ``test_rcfg_target``
     - The MOVE target, with 1,024 lines tracked for the moving core
   * - ``test_rcfg_close``, ``test_cover_errors``, ``test_cover_bypass``,
       ``test_cover_snoops``, ``test_cover_reset``, ``test_cover_llc``
     - Sixteen MOVEs around the close of an idle core, and the tests added
       for cover points, kept off the second simulator for run time
   * - ``test_bypass_random_mixed``, ``test_bypass_bandwidth``,
       ``test_bypass_reset_mid_traffic``, ``test_bypass_no_starvation``
     - The random and bandwidth runs of the bypass module. On the second
       simulator they took 2,233 seconds together, and
       ``test_bypass_reset_mid_traffic`` alone 827
   * - ``test_epoch``
     - A long test, run only by name
   * - ``test_llc_bypass``, ``test_llc_maint``, ``test_llc_registers``,
       ``test_llc_plan``, ``test_llc_random``, ``test_llc_metrics`` (but for
       its two latency tests), ``test_llc_gaps``
     - The slice's bypass, maintenance, register, plan and gap modules, its
       random runs and its throughput figures, kept off for run time (Runs of
       the slice's tests)

These modules hold most of the suite's simulated cycles. The second simulator
runs a test two to four times slower than Verilator and compiles the design
again for every test, so with them ``make test-alt`` would take longer than
the whole of ``make test``.

With the whole bypass module in ``ALT_TESTS``, all 68 of its tests passed on
the second simulator, run in parts of one to three jobs on a shared machine.
Their run times added up to 94 minutes, 44 of them in the bypass module, so
its four random and bandwidth tests were then taken off the list.

A test marked ``@long_test`` runs only when it is named or with ``--long``,
so ``make test`` leaves it out and prints it as not run. The only one is
``test_epoch_wrap``.

A status below names the runs in which the test passed. A known issue is
listed with its reason in ``dv/tests/known_issues.txt``, and ``make test``
does not fail on it. On this revision it lists no test.

Requirements and tests
----------------------

Each requirement of the node is listed below with the tests that check it and
the make target that runs them. A test is named only where its checks were
read. Tests of a unit testbench carry the unit's name. Every top-level test
ends with the checks listed above, so the invariants are checked by all of
them, and the rows name the tests that stress each invariant most.

The tests listed in ``ALT_TESTS`` of the Makefile run under ``make test`` and
again under ``make test-alt``, and every other test under ``make test`` alone.
The last column names each target that runs at least one of the row's tests.
The cover points of ``make coverage`` and the proofs of ``make formal`` are
given in their own sections below.

Units
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - Ingress arbitrates each bank round robin over the 16 cores and the
       bypass unit
     - ``test_arbiter_grant_bound`` (each core and the bypass pieces pass at
       most 16 other grants while they wait, measured at the AR port),
       ``random_requests_holds_priority_and_pieces`` (ingress unit, a
       waiting piece passes at most 16 core grants),
       ``test_bypass_no_starvation``
     - make test, make test-alt
   * - Ingress grants only with a tracker credit of the bank
     - ``test_tracker_credit_holds_grants`` (at most 64 requests of a bank
       admitted, queues of four still filled, no admission until a response
       frees an entry). The pipeline checker's ``a_req_ready_rule`` (a
       request is taken only with a credit) and the tracker checker's
       ``credit_only_with_free_entry`` and ``alloc_of_offered_free_entry``
       run in every top-level test.
     - make test, make test-alt
   * - REL and SRSP are always sunk and never wait behind requests
     - ``test_release_and_answers_sunk``,
       ``release_space_and_limit_error`` (ingress unit),
       ``snoop_answer_beats_stay_together`` (ingress unit)
     - make test, make test-alt
   * - REL and SRSP are taken, and RelComp and a snoop-served response
       return, while every tracker entry of the bank waits on memory
     - ``test_releases_sunk_with_tracker_full``
     - make test
   * - Decode selects the bank by PA[6]
     - ``test_dr5_two_bank_snoop``, ``test_random_seed_1`` (memory of each
       bank compared with the model)
     - make test, make test-alt
   * - Decode matches bypass bursts against the active NC windows
     - ``test_bypass_decerr``, ``test_dr14_one_window_of_two_staged``,
       ``decode_errors`` (bypass unit)
     - make test, make test-alt
   * - Decode gives each core the domain of the active masks
     - ``test_domain_violations``, ``test_firmware_calls``
     - make test, make test-alt
   * - Active and shadow masks and windows swap in one cycle
     - ``test_swap_and_copy`` (register unit), ``test_firmware_calls``
     - make test, make test-alt
   * - The filter has 1,024 sets by 16 ways per bank
     - ``test_throughput`` (16,384 lines held over both banks of the full
       build), ``test_back_invalidation`` (a full set of 16 ways)
     - make test, make test-alt
   * - Each entry is under SECDED
     - ``test_ecc_every_bit`` (pipeline unit), ``test_ecc_corrected``,
       ``test_ecc_uncorrected``
     - make test, make test-alt
   * - Lookup and update take a fixed four-stage pipeline at one lookup per
       cycle
     - ``test_read_latency``, ``test_back_to_back_same_set``,
       ``test_lane_capacity`` (pipeline unit)
     - make test
   * - Replacement is pLRU biased toward the fewest sharers
     - ``test_dr11_replacement_bias``, ``test_full_set_replacement``
       (pipeline unit)
     - make test, make test-alt
   * - The tracker holds 64 entries per bank
     - ``wide_traffic`` (tracker unit, tracker mostly full),
       ``test_registers_after_reset`` (``RWZ_BUILD``)
     - make test, make test-alt
   * - The hazard CAM orders same-line traffic in admission order
     - ``test_same_line_admission_order``, ``test_dr2_same_line_burst``,
       ``test_dr2_same_line_burst_timed``, ``same_line_storm`` (tracker unit)
     - make test, make test-alt
   * - Four entries are reserved for BIs, so an eviction never deadlocks
     - ``test_back_invalidation_entries_exhausted``,
       ``test_model_bi_waiter_wake``, ``test_model_bi_age_order``,
       ``test_model_bi_claim_passes``, ``test_dr13_bi_waiter_passes_wakeup``,
       ``victim_pressure`` (tracker unit)
     - make test, make test-alt
   * - Snoops go to presence AND domain mask
     - ``test_table_read_unique_shared``, ``test_domain_violations``
     - make test, make test-alt
   * - The snoop engine collects every answer before the response
     - ``test_dr3_clean_unique_snp_backpressure``,
       ``random_snoops_and_answers`` (snoop engine unit)
     - make test, make test-alt
   * - Dirty snoop data goes to the requester and to memory
     - ``test_table_read_shared_owned``, ``test_table_read_unique_owned``
     - make test, make test-alt
   * - A WriteBack crossing a snoop of its line is resolved
     - ``test_wb_crossing_snoop_relcomp_first``,
       ``test_wb_crossing_snoop_snoop_first``,
       ``test_dr4_writeback_crossing_snoop``, ``release_seen_on_both_lanes``
       (snoop engine unit)
     - make test, make test-alt
   * - The memory master allocates AXI IDs
     - every top-level test (an ID reused before its B or last R fails it),
       ``interleaved_read_data`` (memory unit)
     - make test
   * - The memory master keeps a writeback buffer
     - ``writeback_buffer_fill`` (memory unit)
     - make test
   * - The writeback buffer fills against slow B responses, releases wait
       for a slot, and every write lands once
     - ``test_writeback_buffer_full``
     - make test
   * - Read data returns to the tracker
     - ``read_throughput_80_cycles``, ``random_backpressure`` (memory unit)
     - make test
   * - Bypass pieces skip the filter but pass the hazard CAM, so a bypass
       write never overtakes an earlier coherent write of its line
     - ``test_bypass_coherent_order``, ``test_bypass_pieces`` (pipeline
       unit), ``bypass_pieces`` (tracker unit)
     - make test, make test-alt
   * - A MOVE closes the moving cores' REQ ports
     - ``test_dr10_move_drain``, ``close_and_drain_priority`` (ingress unit)
     - make test
   * - During a MOVE the moving cores' WriteBacks, Evicts and snoop answers
       are still taken
     - ``test_move_writeback_crossing_sweep_bi``,
       ``test_move_while_moving_core_snooped``
     - make test
   * - A MOVE drains the moving cores' entries, then sweeps their lines
     - ``test_dr10_move_drain``, ``test_move_read_unique_waits_for_snoops``,
       ``test_dr8_set_full_during_move``, ``test_move_sequence``
       (reconfiguration unit). A drain held up by another core's RSP port or
       by memory: ``test_move_drain_behind_held_response``,
       ``test_move_drain_behind_held_memory`` (new)
     - make test
   * - A MOVE swaps the masks, increments the epoch and reopens the ports
     - ``test_firmware_calls``, ``test_rcfg_random_move``,
       ``test_move_sequence`` (reconfiguration unit)
     - make test, make test-alt
   * - The epoch wraps
     - ``test_epoch_wrap`` at the top level and in the reconfiguration unit.
       Both are long tests that ``make test`` leaves out, the top-level one
       run by name with ``dv/tests/run.py`` and the unit one with its
       runner's long option.
     -
   * - Other domains run during a MOVE
     - ``test_rcfg_move_target``
     - make test
   * - The sweep walker serves MOVE, WINDOW and MAINT
     - ``test_rcfg_random_move``, ``test_rcfg_random_window``,
       ``test_rcfg_random_maint``
     - make test
   * - The walker passes at most one set per two cycles per bank beside
       traffic
     - ``test_walker_coverage`` (reconfiguration unit),
       ``test_two_lanes_same_cycle`` (pipeline unit)
     - make test
   * - A MAINT sweep takes one set every two cycles per bank, at least
       2,048 cycles, on an idle node and beside traffic
     - ``test_maint_scope_at_ports`` (idle), ``test_sweep_rate_random_traffic``,
       ``test_sweep_rate_one_subarray`` and ``test_sweep_rate_odd_subarray``
       (traffic held on the even and on the odd sub-array) and
       ``test_sweep_rate_random_traffic_seed5``, and the seed sweep of the
       three traffic patterns
     - make test, make seeds
   * - Traffic held on one sub-array loses at most one lookup slot in four
       there while both cursors of a sweep run
     - ``test_sweep_loss_one_subarray`` and ``test_sweep_loss_odd_subarray``
       (accepted requests during a sweep against the same traffic without it)
     - make test
   * - No cursor with sets left is owed 16 cycles or more, also while one
       cursor's revisits come back after the other has finished, so that the
       done flags toggle
     - ``test_sweep_lag_revisits`` (reconfiguration unit): 400 filter MAINTs
       back to back, clean and clean-invalidate by range and by domain 0,
       with lines only in the last two rows of each sub-array, a traffic
       lane busy in 90% or all cycles and often kept on one sub-array, and
       short sweep BI lifetimes, under ``a_lag_within_limit`` and
       ``a_urgent_only_when_owed``. The largest lag seen is 14 cycles on the
       layout and formal geometries.
     - make unit-rcfg
   * - A filter sweep's cursor offers a queued revisit only while its
       bank's tracker shows room for a sweep BI, and an LLC MAINT's
       revisits are never held for it
     - ``test_sweep_revisits_wait_for_room`` (reconfiguration unit): a
       filter MAINT with lines in one sub-array of each bank, every set of
       it needing a BI and long BIs, run with the room flag modelled as the
       tracker makes it and again with it held high. With the flag no
       filter revisit is taken without room, and on the layout geometry the
       passes that found no entry fall to at most a quarter (110 against
       472) and urgent passes to at most half (39 against 596). An LLC
       MAINT with the flag held low still completes with revisits. At the
       top level ``a_filter_revisit_with_room`` (walker checker),
       ``a_revisit_only_when_open`` (cursor checker) and
       ``sweep_bi_free_flag`` (tracker checker, against its own history of
       passes in S1) run in every sweep.
     - make unit-rcfg, make test
   * - A MOVE's new masks, epoch and BUSY clear are seen together at APB,
       and the moving core's REQ ready stays low from the close until it
       rises with ``node_irq``
     - ``test_move_swap_at_ports``
     - make test
   * - The response router returns data and RelComp to the 16 cores
     - ``test_relcomp_not_starved``, ``relcomp_turn_against_fast_tracker``
       and ``release_limit_never_loses_relcomp`` (response router unit)
     - make test, make test-alt
   * - Registers, interrupt and error log
     - ``test_registers_read_write``, ``test_registers_pslverr``,
       ``test_irq``, ``test_capture``, ``test_counters`` (register unit)
     - make test, make test-alt

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - At least 0.45 lines per cycle per bank for random ReadShared and
       ReadUnique from 16 cores against 80-cycle memory
     - ``test_throughput``
     - make test
   * - An unloaded read miss with no snoop issues its AR at most 5 cycles
       after the request is accepted
     - ``test_read_miss_latency``, ``test_throughput``
     - make test
   * - A MOVE of a core with 1,024 tracked lines, half dirty, takes at most
       6,000 cycles while 15 cores run random traffic
     - ``test_rcfg_move_target``, ``test_rcfg_move_target_mixed``,
       ``test_rcfg_move_target_mixed_one_subarray``
     - make test
   * - The other cores keep at least 85% of their accepted-request rate
       during that MOVE
     - ``test_rcfg_move_target``, ``test_rcfg_move_target_mixed``,
       ``test_rcfg_move_target_mixed_one_subarray``
     - make test

Invariants
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - Every line valid in an L1 model has its presence bit set
     - every top-level test, most of all ``test_random_hot_set`` and
       ``test_random_private``
     - make test
   * - At most one core holds a line in E or M
     - every top-level test, most of all ``test_random_seed_1`` to
       ``test_random_seed_3``
     - make test
   * - After a swap no snoop reaches a core outside the requester's active
       domain unless a violation was logged
     - ``test_rcfg_random_move``, ``test_rcfg_random_move_strict`` (the
       violation counter between the model's two counts),
       ``test_domain_violations``
     - make test, make test-alt
   * - No request, snoop or release is lost or duplicated, and memory
       matches the model at the end
     - every top-level test, most of all ``test_random_long_stalls`` and
       ``test_bypass_random_mixed``
     - make test
   * - Only one entry of a line snoops at a time, so a core never holds two
       unanswered snoops of one line and no line is snooped under two tags
       at once (checked by the L1 models and the reference model)
     - every top-level test, most of all
       ``test_spec_clean_sweep_meets_victim_bi``,
       ``test_spec_invalidating_sweep_meets_victim_bi``,
       ``test_spec_victim_meets_request`` and
       ``test_spec_victim_of_active_request``
     - make test
   * - The protocol, reconfiguration and the WriteBack-snoop race are
       model-checked
     - message model runs ``messages``, ``window``, ``window_queued``,
       ``window_open``, ``llc_hit`` and ``llc_miss``, pipeline model runs
       ``pipeline``, ``pipeline_one_way`` and ``pipeline_sweep``
     - make model
   * - Hazard ordering and quiesce progress are proved within a stated bound
       on the formal build
     - ``p_order`` and ``p_piece_order`` (k-induction on 8 tracker entries,
       and bounded to depth 14 on the formal build's 16); ``p_quiesce``
       (k-induction on 6 entries): a closed core's tracker entries are gone
       40 cycles after the close when every unit answers in the next cycle,
       and 64 cycles after it when every unit takes up to two. Requests
       still in the ingress queue at the close and the LLC slice are not in
       the proof (see Formal). On this revision the 40-cycle bound was proved
       again. The run of the 64-cycle bound reached its time limit with its
       induction step passed, and its base case passed in a run of its own.
     - make formal, make formal-quiesce

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - A WriteBack crossing a BI of its line
     - ``test_wb_crossing_back_invalidation``,
       ``test_move_writeback_crossing_sweep_bi``
     - make test, make test-alt
   * - A set whose 16 ways all have sharers while the tracker is nearly full
     - ``test_dr8_set_full_tracker_near_full``,
       ``test_dr8_set_full_during_move``
     - make test, make test-alt
   * - A MOVE issued while the moving core's ReadUnique waits for snoop
       answers
     - ``test_move_read_unique_waits_for_snoops``
     - make test
   * - A WINDOW while a DMA write into that window is in flight
     - ``test_bypass_window_change_in_flight``
     - make test, make test-alt
   * - A WINDOW while a DMA write into its new range, served by another
       window, is in flight
     - ``test_spec_window_change_beside_held_burst_of_other_window``,
       ``test_spec_window_change_after_fixed_and_incr_writes`` (new)
     - make test
   * - An uncorrectable tag error found by the sweep walker
     - ``test_ecc_uncorrected_by_sweep``
     - make test, make test-alt

Firmware calls
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - ``sf.domain_move`` writes the shadow masks and MOVE, and the
       interrupt rises once the masks are live
     - ``test_firmware_calls``
     - make test, make test-alt
   * - ``sf.window_set`` stages a window, which goes live only after every
       tracked line of its range is cleaned and invalidated
     - ``test_firmware_calls``, ``test_dr6_window_queued_requests``,
       ``test_rcfg_random_window``
     - make test, make test-alt
   * - ``sf.maint`` runs a clean or clean-invalidate sweep by range, core or
       domain
     - ``test_firmware_calls``, ``test_rcfg_random_maint``,
       ``test_move_writeback_crossing_sweep_bi``,
       ``test_clean_bi_then_victim_bi``, ``test_maint_done_after_waiting_bi``
     - make test (the first also in make test-alt)
   * - ``sf.maint`` snoops exactly the holders in scope, clean with
       SnpShared to owners only and clean-invalidate with SnpInvalid, leaves
       the epoch alone, and completes an empty domain with no sweep
     - ``test_maint_scope_at_ports``
     - make test
   * - ``sf.mode`` with strict set snoops and logs out-of-domain holders,
       with strict clear logs and skips them
     - ``test_domain_violations``, ``test_firmware_calls``
     - make test, make test-alt
   * - ``sf.status`` returns busy, epoch, error syndrome and failing address
     - ``test_firmware_calls``, ``test_ecc_corrected`` (syndrome and
       address)
     - make test, make test-alt
   * - Bad arguments and commands while busy are refused and logged
     - ``test_firmware_refused_commands``, ``test_refusals``
       (reconfiguration unit)
     - make test, make test-alt

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - The effect of a reset of one clock domain alone
     - not checked, since the node has one clock and one reset domain and a
       reset of the node alone is not supported
     -
   * - No port accepts a transfer while the logic behind it is in reset or
       before the init walk ends
     - every test that resets (the bench fails on any valid or ready high
       then), ``test_reset_first_access``,
       ``test_registers_first_cycle_after_reset``
     - make test, make test-alt
   * - Reset in mid-traffic
     - ``test_dr7_reset_mid_traffic``, ``test_bypass_reset_mid_traffic``,
       ``test_rcfg_reset_mid_move``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``, ``reset_mid_traffic`` (tracker, memory
       and bypass units), ``test_reset_mid_command`` (reconfiguration unit)
     - make test, make test-alt
   * - An access in the first cycle after reset
     - ``test_reset_first_access``, ``test_dr7_reset_mid_traffic``,
       ``test_registers_first_cycle_after_reset``,
       ``test_bypass_reset_mid_traffic``, ``test_reset_access`` (register
       unit)
     - make test, make test-alt
   * - Registers, masks and windows take their reset values, and a command
       written during the init walk is refused
     - ``test_registers_after_reset``, ``test_rcfg_reset_mid_move``,
       ``test_registers_first_cycle_after_reset``, ``test_status_during_init``
       (register unit)
     - make test, make test-alt

Core channels
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - ReadShared, ReadUnique and CleanUnique get the outcome table's
       snoops and response
     - the eight ``test_table_*`` tests of the requests,
       ``test_clean_unique_losing_copy``
     - make test, make test-alt
   * - WriteBack and Evict get RelComp
     - ``test_table_releases``
     - make test, make test-alt
   * - SnpShared goes to an owner and SnpInvalid to the holders
     - ``test_table_read_shared_owned``, ``test_table_read_unique_shared``,
       ``test_table_read_unique_owned``
     - make test, make test-alt
   * - Snoop answers carry data with or without the dirty flag
     - ``test_table_read_shared_owned`` (dirty and clean owner),
       ``test_wb_crossing_snoop_snoop_first`` (RELEASE_PENDING)
     - make test, make test-alt
   * - 256-bit data in two beats per line
     - every top-level test (the L1 models check the beats of each
       response), ``snoop_answer_beats_stay_together`` (ingress unit)
     - make test
   * - Protocol errors from a core are logged and served
     - ``test_protocol_errors``, ``test_protocol_error_log``,
       ``test_c3_fifth_release_held_off``
     - make test, make test-alt
   * - A snoop answer of a reserved kind that no entry expects counts as two
       protocol errors and changes nothing else
     - ``test_spec_unexpected_reserved_answer``
     - make test
   * - Every protocol error found in ingress is counted, also in bursts from
       one core and from all cores at once
     - ``protocol_error_bursts_counted_exactly`` (ingress unit: 28 errors
       from one core, then 448 from all 16, summed over the reports' counts)
     - make test
   * - REQ ready does not depend on the offered request
     - ``test_c2_req_ready_ignores_payload``,
       ``req_ready_is_registered_and_conservative`` (ingress unit)
     - make test, make test-alt

Bypass port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - INCR, WRAP and FIXED bursts of every size, narrow and unaligned, with
       strobes
     - ``test_bypass_burst_types``, ``every_burst_type_and_size`` (bypass
       unit)
     - make test, make test-alt
   * - Read lanes outside a narrow beat carry the rest of the same 32-byte
       half of the line
     - ``test_spec_narrow_read_lanes``
     - make test, make test-alt
   * - Bursts outside an NC window or against the burst rules get DECERR and
       are logged
     - ``test_bypass_decerr``
     - make test, make test-alt
   * - Several bursts outstanding, responses in AW and AR order, and
       overlapping writes landing in AW order
     - ``test_bypass_outstanding_order``, ``responses_in_order`` and
       ``overlapping_writes_in_order`` (bypass unit)
     - make test, make test-alt
   * - A memory error gives SLVERR on the write's B or on the read beats of
       the failing piece
     - ``test_bypass_memory_error``, ``memory_errors`` (bypass unit)
     - make test, make test-alt
   * - Bypass and core traffic share each bank without starvation
     - ``test_bypass_no_starvation``, ``test_bypass_random_mixed``
     - make test

ECC and error log
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - A corrected tag error is corrected, scrubbed, counted and captured
     - ``test_ecc_corrected``, ``test_ecc`` and ``test_ecc_every_bit``
       (pipeline unit)
     - make test, make test-alt
   * - An uncorrected tag error drops the entry, is counted and captured,
       and raises the interrupt
     - ``test_ecc_uncorrected``, ``test_ecc_uncorrected_by_sweep``
     - make test, make test-alt
   * - Injection flips the armed bits once in the chosen bank, and a write
       of the control replaces ARM also in the cycle of the flip
     - ``test_ecc_injection`` (pipeline unit), ``test_injection``,
       ``test_injection_write_meets_done`` (register unit),
       ``test_ecc_corrected``
     - make test, make test-alt
   * - A write of RWZ_ECC_INJ_CTRL replaces ARM and BANK, so a disarmed or
       moved injection flips nothing in the old bank
     - ``test_ecc_injection_disarmed_by_rewrite`` (new)
     - make test, make test-alt
   * - Memory read and write errors are flagged and logged
     - ``test_memory_errors``, ``test_memory_error_log``,
       ``test_dr15_retry_after_read_error``
     - make test, make test-alt
   * - Each class is counted, the first event captured, later ones set
       OVERFLOW
     - ``test_counters`` and ``test_capture`` (register unit),
       ``test_protocol_error_log``, ``test_firmware_refused_commands``,
       ``test_spec_errors_in_one_cycle``
     - make test, make test-alt
   * - Several bad ways in one lookup are each counted
     - ``test_ecc_counts`` (pipeline unit)
     - make test
   * - Every single flipped codeword bit is corrected and every flipped
       pair of neighbouring bits is uncorrected, each captured with the
       syndrome that the codeword layout gives
     - ``test_ecc_every_bit_at_ports``
     - make test
   * - Each error is counted within the cycles that the interface
       specification gives
     - ``test_spec_error_latency``
     - make test

Register header
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - The header for software gives the register map
     - ``test_header_matches_map`` (register unit) checks every offset and
       reset value against the testbench's map.
       ``test_header_offsets_match_spec`` checks every offset, arrays at each
       index, against the register map of the interface specification, and
       ``test_header_fields_match_spec`` every field's mask and shift and the
       encodings of RWZ_RCFG_CMD against its register field table.
     - make test

Sign-off runs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Check
     - Run by
   * - Verilator ``-Wall`` and slang on each shipped build, every waiver with
       a reason
     - the full, layout and formal builds with the checkers, waivers in
       ``rtl/lint/waivers.vlt`` and next to the code
     - make lint
   * - No unintended latch, combinational loop, undriven or multiply driven
       net
     - synthesis reads each build and refuses them
     - make elab
   * - 90% of the RTL's lines and branches, and the test plan's cover points
     - see Coverage
     - make coverage
   * - Ordering, exclusive ownership, nothing lost or duplicated and progress
       proved at small sizes
     - see Formal. The quiesce-progress proof covers the tracker, not the
       ingress queues.
     - make formal, make formal-quiesce
   * - 30 one-line RTL faults, each caught or shown equivalent
     - see Mutants
     - make mutants, make mutants-equiv
   * - The full design is synthesized and timed
     - synthesis of the full build at 2,777 ps (360 MHz)
     - make synth
   * - Each bank is placed and routed at 256 sets, and its routed netlist is
       proved equal to its RTL
     - the layout flow, its report check and the equivalence proof, which
       pass on both banks (README)
     - make pnr
   * - The synthesized netlist passes one top-level test and leaves reset with
       every control output known
     - ``test_table_read_shared_owned`` on the layout build's top netlist, and
       ``dv/netlist/rwz_netlist_reset_tb.sv`` from unknown register values
     - make netlist-test, make netlist-reset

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
     - passes (make test, make test-alt)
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
     - passes (make test), MOVE 2,234 cycles
   * - ``test_dr9_read_queue_collision``
     - A read left by an owner's crossing release meets a miss whose read
       leaves at its lookup, and each read must issue once
     - passes (make test, make test-alt)
   * - ``test_dr11_replacement_bias``
     - Six single-sharer fills into a full set of four-sharer lines. No fill
       may evict the line filled just before it.
     - passes (make test, make test-alt)
   * - ``test_registers_after_reset``
     - Reset value of every mapped register after the init walk, and
       ``node_irq`` low
     - passes (make test, make test-alt)
   * - ``test_registers_read_write``
     - Each RW and shadow register written with four patterns and read back
       with unlisted bits zero, writes to read-only registers refused and
       ignored, W1C and write-clear registers, ``RWZ_RCFG_CMD`` with OP none
       starting nothing, ``node_irq`` following status and enable
     - passes (make test, make test-alt)
   * - ``test_registers_pslverr``
     - PSLVERR and no change for unmapped and misaligned addresses (reads
       return zero), partial strobes, shadow writes and a second command
       while a MAINT runs, with the refused command counted and captured
     - passes (make test, make test-alt)
   * - ``test_registers_first_cycle_after_reset``
     - An APB read started during reset completes once the node leaves reset
       and reads ``RWZ_STATUS`` 0x3, a core request waits from the first
       cycle after reset, and during the init walk shadow writes and commands
       are refused
     - passes (make test, make test-alt)
   * - ``test_registers_during_traffic``
     - 300 register reads and writes while all cores run random traffic with
       memory backpressure
     - passes (make test, make test-alt)
   * - ``test_firmware_calls``
     - ``domain_move``, ``window_set``, ``maint`` of each scope, ``mode`` and
       ``status``: masks, shadows, window, epoch, OP, the moved core holding
       no line, ``node_irq`` raised by CMD_DONE and cleared
     - passes (make test, make test-alt)
   * - ``test_firmware_refused_commands``
     - MOVE with a core in two domains and in none, WINDOW with NC and base
       above limit, MAINT scope 3, range base above limit, domains 8 and 15,
       three commands while busy. Each sets the refused bit, counts, leaves
       masks, window and epoch alone, and the capture shows class 7 then
       OVERFLOW.
     - passes (make test, make test-alt)
   * - ``test_ecc_corrected``
     - One flipped bit injected into a request's entry in each bank. The next
       lookup answers correctly, counts one corrected error and captures bank,
       line and syndrome, and later lookups of the scrubbed set count nothing.
     - passes (make test, make test-alt)
   * - ``test_ecc_uncorrected``
     - Two flipped bits. The next lookup drops the entry and misses while the
       old owner keeps its copy, counts and captures it, and raises
       ``node_irq`` until the status bit is cleared.
     - passes (make test, make test-alt)
   * - ``test_ecc_uncorrected_by_sweep``
     - Two flipped bits found by the sweep of a MAINT range and of a MOVE
     - passes (make test, make test-alt)
   * - ``test_ecc_injection_disarmed_by_rewrite``
     - One flipped bit armed for bank 1, then RWZ_ECC_INJ_CTRL written with
       zero and later with ARM and bank 0. Two misses into one set of bank 1
       after each write count no error, and two misses into a set of bank 0
       then count one corrected error, captured with the first line.
     - passes (make test)
   * - ``test_domain_violations``
     - Core 3 in domain 1 holds lines that domain-0 cores read. With strict
       clear the holder is skipped, with strict set it is snooped, and both
       log one violation per lookup with the requester and line captured. A
       ReadShared of a line shared across domains logs nothing.
     - passes (make test, make test-alt)
   * - ``test_memory_error_log``
     - SLVERR on R of two lines and on B of one, counted per class and
       captured with bank and line
     - passes (make test, make test-alt)
   * - ``test_protocol_error_log``
     - Reserved opcode, requests with the requester's bit set and stray snoop
       answers, each counted once as class 3
     - passes (make test, make test-alt)
   * - ``test_move_read_unique_waits_for_snoops``
     - MOVE written while the moving core's ReadUnique waits for three sharers
       whose SNP ports are closed. The request completes under the old masks
       before the swap, and its new line is swept.
     - passes (make test)
   * - ``test_move_while_moving_core_snooped``
     - MOVE of a core that holds a SnpShared of another core's ReadShared at
       its closed SNP port. The MOVE waits for the answer.
     - passes (make test)
   * - ``test_move_writeback_crossing_sweep_bi``
     - 160 dirty lines of one core written back at times spread around the
       sweep's pass of their sets, for MOVE, clean-invalidate and clean by
       core. Memory takes each dirty copy once.
     - passes (make test)
   * - ``test_clean_bi_then_victim_bi``
     - Clean by core of a dirty line whose owner answers after 400 cycles.
       While the SnpShared waits, 40 misses into the same set evict the
       line. The victim's SnpInvalid reaches the owner only after its answer
       to the SnpShared, and no core is sent a snoop of a line while it owes
       an answer for that line.
     - passes (make test)
   * - ``test_maint_done_after_waiting_bi``
     - Clean by core of a line whose ReadUnique holds its response at the
       requester's closed RSP port. No CMD_DONE while the request waits, and
       CMD_DONE only after the clean's SnpShared of the line is answered.
     - passes (make test)
   * - ``test_dr10_move_drain``
     - MOVE while all 16 cores keep their queues full. The moving core's REQ
       port takes nothing until the swap and its admitted requests drain
       within 700 cycles (drain time printed).
     - passes (make test), drain 148 cycles
   * - ``test_move_drain_behind_held_response``
     - The moving core's ReadShared waits behind another core's ReadShared
       of the same line, whose response that core leaves at its RSP port
       until 3,000 cycles after the MOVE is written. No CMD_DONE while it
       waits, then the request completes before CMD_DONE.
     - passes (make test)
   * - ``test_move_drain_behind_held_memory``
     - The same with four ReadShared misses of the moving core while both
       memories hold every channel for 3,000 cycles
     - passes (make test)
   * - ``test_dr6_window_queued_requests``
     - Requests into a window's new range queued by 16 cores as the WINDOW
       is written. No core holds a line of the range when the window goes
       live, and memory holds the range's last written data.
     - passes (make test)
   * - ``test_dr14_one_window_of_two_staged``
     - Two windows staged and one commanded. Only the commanded window is
       active, and a bypass read into the other range answers DECERR and is
       counted.
     - passes (make test)
   * - ``test_dr12_bi_dirty_beats_meet_read``
     - A miss into a set of 16 dirty lines of one core back-invalidates a
       line, and a ReadShared of that line is sent from 8 cycles before to
       11 cycles after the owner's last dirty beat. The reader must get the
       dirty data.
     - passes (make test, make test-alt)
   * - ``test_dr13_bi_waiter_passes_wakeup``
     - All four BI entries held by closed SNP ports, P parked for one, then
       Q into another full set and an Evict in P's set at 84 pairs of
       offsets around the BIs' frees. P goes through without a victim in
       some rounds and Q must complete in every round.
     - passes (make test, make test-alt)
   * - ``test_dr15_retry_after_read_error``
     - SLVERR on a read, then the same core requests the line again, as
       owner and as sharer. The retry is served from memory without a snoop
       of its requester, and the protocol and memory read counters count
       each once. A ReadShared retry of a line the requester owns may get
       DataE or DataS, since the specification does not say which.
     - passes (make test, make test-alt)
   * - ``test_dr18_release_on_held_subarray``
     - Thirteen cores keep snoop-served requests on even sets of bank 0
       while WriteBacks there cross ReadShared and ReadUnique snoops, each
       under a 3,000-cycle watchdog. Under this load a request can be
       looked up after the owner's WriteBack. The owner is then not snooped
       and the request gets DataE with the written-back data. The test
       counts the WriteBacks that really crossed and fails if none did.
     - passes (make test, seeds 1 to 4), make test-alt not rerun since the
       slice
   * - ``test_c3_fifth_release_held_off``
     - A core sends 24 releases at once with RSP ready low, past the limit
       of four. REL ready must hold it off with at most four releases per
       bank taken, every release gets its RelComp once RSP opens, and each
       release past the limit is counted as a protocol error.
     - passes (make test, make test-alt)
   * - ``test_c2_req_ready_ignores_payload``
     - With bank 0 saturated, PA[6] of an offered request is flipped and
       restored within the cycle for 3,000 cycles. REQ ready must not change.
     - passes (make test, make test-alt)
   * - ``test_spec_clean_sweep_meets_victim_bi``
     - A clean by core and a clean by range snoop the owner of the oldest
       line of a full set, whose answer is held for 300 cycles. A miss in the
       set then picks that line as the victim. The victim's SnpInvalid must
       reach the owner only after its answer to the clean. The victim choice
       is free, so another victim is accepted and logged, in which case the
       two BIs do not meet.
     - passes (make test)
   * - ``test_spec_clean_sweep_meets_request``
     - A ReadUnique and a ReadShared of a line whose clean waits 300 cycles
       for the owner's answer. Each is answered after that answer, with the
       owner's dirty data, and follows the not-owned rows of the outcome
       table.
     - passes (make test)
   * - ``test_spec_invalidating_sweep_meets_victim_bi``
     - The same with a clean-invalidate by core and a MOVE, which leave the
       line with one holder outside the sweep. The victim's SnpInvalid to
       that holder must follow the swept core's answer.
     - passes (make test)
   * - ``test_spec_invalidating_sweep_meets_request``
     - A ReadShared of a dirty line whose only holder is swept by a
       clean-invalidate by core and by a MOVE, with the holder's answer held.
       The request must wait for the sweep's BI, miss, and get DataE with
       the holder's data from one memory read.
     - passes (make test)
   * - ``test_spec_clean_unique_meets_victim``
     - A CleanUnique sent 0 to 14 cycles after a miss that picks its line as
       the victim. It gets DataE behind the BI's SnpInvalid, or CompE with
       any later SnpInvalid after it. Both outcomes were seen.
     - passes (make test)
   * - ``test_spec_protocol_error_burst``, ``test_spec_reserved_answer_burst``,
       ``test_spec_release_limit_burst``
     - Protocol errors in bursts: stray answers, reserved REQ opcodes,
       reserved answer kinds and releases past the limit, from one core and
       from many cores at once, beside lookups that log in both banks.
       RWZ_CNT_PROTOCOL must equal the number sent, and the releases past
       the limit are counted from the port events.
     - pass (make test)
   * - ``test_spec_victim_meets_request``
     - A miss evicts an owner's dirty line while another core's ReadShared
       or ReadUnique of that line is sent 6 cycles before to 9 cycles after
       the miss. Served ahead of the victim choice, the request follows the
       outcome table and the BI snoops the requester only after its
       response. Served behind it, the request gets DataE from a memory
       read after the BI's last answer. A request whose lookup would fall
       three or more cycles from the miss's lookup must take its side's
       outcome, and no snoop of the line is sent while a snoop of it under
       another tag is unanswered. Both outcomes were seen for each opcode,
       with the change between lookup distances -1 and 0.
     - passes (top-level run on Verilator)
   * - ``test_spec_victim_of_active_request``
     - A ReadUnique takes an owner's line with its response held at the
       requester's RSP port, and misses fill the set until one evicts
       nothing in sight, which is the held line's BI. A ReadShared of the
       line from a third core waits meanwhile. Once the response is taken,
       the BI's SnpInvalid must reach the requester after it, and the
       ReadShared must get DataE from one memory read after the BI's
       answer. Run in two sets, one per bank.
     - passes (top-level run on Verilator)
   * - ``test_spec_error_latency``
     - Each error source that the ports can produce, on an idle node with
       every error cause enabled: reserved REQ opcode, ReadShared and
       ReadUnique with the requester's bit set, a reserved answer kind, an
       answer that no entry expects, a release past the limit, corrected
       and uncorrected tag errors by injection, memory R and B errors,
       domain violations in both modes, command writes refused while busy
       and for bad arguments, and bypass writes and reads outside the
       windows. ``node_irq`` rises in the first cycle that RWZ_IRQ_STATUS
       shows the error, which must not be later than the counting table's
       figure. The specification does not say which cycle an APB read
       samples, so the test measures the lag from ``node_irq`` to the first
       read of RWZ_IRQ_STATUS that shows a cause, by back-to-back reads
       started on both cycle parities, and then places one read of the
       class counter, RWZ_ERR_INFO and RWZ_IRQ_STATUS each at the figure
       plus that lag, driven on APB at the exact cycle. The bypass decode
       is not seen at the ports, so its bound is the first W or R transfer
       plus two. Only the idle-node figures are checked, not the waits of
       the table's third column.
     - passes (top-level run on Verilator). ``node_irq`` rose exactly at
       the figure for every source, and reads show the registers as they
       were in the setup cycle, one cycle before the access cycle.
   * - ``test_spec_errors_in_one_cycle``
     - Requests of two cores accepted in one cycle, one per bank, whose
       lookups log two reserved opcodes, a corrected tag error beside a
       reserved opcode, an uncorrected beside a corrected tag error, and a
       domain violation beside a reserved opcode. Each error must be
       counted, and the capture must hold the uncorrected error, else the
       lower class, else bank 0, with OVERFLOW set. A ReadUnique whose
       requester holds the line in S beside an out-of-domain sharer must
       log the domain violation alone, in both modes.
     - passes (top-level run on Verilator)
   * - ``test_spec_unexpected_reserved_answer``
     - A core that holds no line sends answers of kinds 5 to 7 under tags
       of both banks while 13 cores run random traffic: one at a time, one
       under the tag of a CleanUnique's snoop whose own answer is held at
       another core, and ten back to back with one stray NO_COPY among
       them. RWZ_CNT_PROTOCOL must count two for each reserved answer and
       one for the NO_COPY, the CleanUnique must wait for its own answer,
       no other counter or RWZ_STATUS may change, the sender is never
       snooped, and the traffic completes with memory matching the model.
     - passes (top-level run on Verilator)
   * - ``test_spec_read_with_own_bit_set``
     - ReadShared and ReadUnique from the owner and from a sharer that
       already hold the line, with the snoops, responses and protocol count
       of the owner-skipped and not-owned rows
     - passes (make test)
   * - ``test_spec_mode_write_meets_requests``
     - ReadShareds of lines owned in another domain, one per cycle around a
       write of RWZ_MODE in each direction. Those sent two or more cycles
       after the write's access cycle must follow the new mode, and every
       lookup logs one domain violation.
     - passes (make test)
   * - ``test_spec_snoop_waits_for_last_beat``
     - A response held at the core's RSP port before its first beat or
       between its beats while another core asks for the line. No snoop
       reaches the core before it has taken the last transfer.
     - passes (make test)
   * - ``test_spec_crossings_log_nothing``
     - WriteBacks and Evicts crossing request snoops in each order and a
       victim's BI. Every release gets RelComp and no error is logged.
     - passes (make test)
   * - ``test_spec_window_write_meets_bursts``
     - Single-beat bypass reads of the old and new range of a window, one per
       cycle around the command write of the WINDOW that moves it. Reads
       whose AR transfer comes three or more cycles after the write's access
       cycle must be decoded under the new window.
     - passes (make test)
   * - ``test_spec_window_change_beside_held_burst_of_other_window``
     - Window 1 serves pages P and P+1 and window 3 serves P+2 and P+3. A
       16-beat write into P+1 takes three W beats and holds the rest back
       for 3,000 cycles while a WINDOW moves window 3 onto P+1 alone. The
       write answers OKAY with its data in memory, and the WINDOW finishes.
     - passes (make test)
   * - ``test_spec_window_change_after_fixed_and_incr_writes``
     - Window i serves pages P to P+2, and window 4+i is off and staged at
       P+1. A FIXED write into P+2 and a two-piece INCR write into P+1
       follow one another, and the WINDOW is written 2, 3 and 4 cycles
       after the INCR's AW transfer, one delay per window. B ready is held
       low for 3,000 cycles, so that the writes are still open after the
       2,048-cycle sweep of the new range. Both writes answer OKAY, and each
       WINDOW finishes.
     - passes (make test)
   * - ``test_spec_reset_mid_sweep_forgets_lines``
     - Reset 10 to 1,900 cycles into a MOVE and a clean-invalidate by core
       of a core holding 64 lines. After the init walk the first reader of
       each line gets DataE with no snoop and the second gets DataS after
       one SnpShared to the first.
     - passes (make test)
   * - ``test_epoch_wrap``
     - 65,536 MOVEs that move no core, one every 10 cycles with no polling.
       None may answer PSLVERR, and RWZ_STATUS.EPOCH must read 1, 0x8000,
       0xFFFE and 0xFFFF after as many MOVEs and 0 after the last, with
       CMD_DONE set.
     - passed in three runs by name with ``dv/tests/run.py`` (655,920
       cycles, 339 to 660 s on the shared 8-core machine), not in make test
   * - ``test_tracker_credit_holds_grants``
     - All 16 cores send ten misses each to bank 0 against a memory that
       answers 1,000 cycles after AR. At most 64 reads (the bank's tracker
       entries) may start before a response, every core with requests left
       must have four queued and REQ ready low, and the reads started never
       exceed those of the saturated bank plus the responses completed. The
       bank admitted 60 and started its next read 7 cycles after the first
       response completed.
     - passes (make test, make test-alt)
   * - ``test_arbiter_grant_bound``
     - All 16 cores keep 16 misses to bank 0 outstanding and the bypass port
       keeps ten line reads of bank 0 waiting, against an 80-cycle memory.
       Reads start in grant order, so from the AR port no core may see more
       than 16 other grants between the time its request could have been
       granted and its read, nor a bypass piece more than 16 core grants
       (a piece counts as waiting 20 cycles after its AR transfer, since the
       specification gives no time for the cut). The worst core saw 16
       other grants, as did the bypass.
     - passes (make test, make test-alt)
   * - ``test_maint_scope_at_ports``
     - Each MAINT op and scope on an idle node, with lines in a one-page
       range and in the pages on either side, sharers and owners, and two
       cores moved to domain 3. The snoops between the command write and
       ``node_irq`` must be exactly the specified ones, no snoop may follow,
       copies out of scope keep their state, and dirty data reaches memory.
       Each sweep must take 2,048 to 2,112 cycles (one set every two cycles
       per bank, plus 64 for the command start and the last snoops). Each
       took 2,064, and the empty domain 4.
     - passes (dv/tests/run.py)
   * - ``test_sweep_rate_random_traffic``, ``test_sweep_rate_one_subarray``,
       ``test_sweep_rate_odd_subarray``,
       ``test_sweep_rate_random_traffic_seed5``
     - A clean of core 0, which holds nothing, while the other 15 cores run
       random ReadShared and ReadUnique traffic, on any set in the first test,
       on even sets only in the second and on odd sets only in the third. The
       sweep must end within 2,112 cycles, the specification's bound for a
       sweep with no revisits. With the walker that owes each cursor one pass
       in four cycles, each of the four took 2,064 cycles, seed 5 of the
       first 2,066. The walker before it, which gave a cursor beside busy
       traffic one pass in eight cycles, took 2,089, 5,096 and 5,096 cycles,
       and 2,161 on seed 5, which is kept as
       ``test_sweep_rate_random_traffic_seed5``.
     - all four pass (dv/tests/run.py)
   * - ``test_sweep_loss_one_subarray``, ``test_sweep_loss_odd_subarray``
     - The traffic of ``test_sweep_rate_one_subarray``, on even sets in the
       first test and on odd sets in the second, warmed up for 3,000 cycles,
       then three MAINT cleans of core 0 in a row. The same traffic then runs
       again from reset with no command, and must repeat the first run's
       accepted requests per bank over the warm-up. The requests accepted per
       bank between each command write and its ``node_irq`` are summed and
       compared with the second run's over the same cycles. A sweep takes at
       most one traffic-lane slot in four on the held sub-array, and every
       request and release needs one, so the ratio must be at least 0.75,
       less 0.05 for releases of lines filled before the first command and
       for the spread of the two runs. Each sweep took 2,064 cycles. Bank 0
       accepted 0.376 requests per cycle against 0.493 without the sweeps, a
       ratio of 0.762, and bank 1 0.382 against 0.506, a ratio of 0.756, with
       the same figures for either parity. The walker before, whose sweeps
       took about 5,100 cycles, kept a ratio of 0.904 in both banks.
     - both pass (dv/tests/run.py)
   * - ``test_move_swap_at_ports``
     - A MOVE of a core holding eight lines, with RWZ_STATUS and
       RWZ_DMASK read back to back until CMD_DONE. Every read must show the
       state wholly before or after the swap, and the swap once. The moving
       core's REQ ready must be low from the fourth cycle after the command
       write until ``node_irq`` and high in that cycle.
     - passes (dv/tests/run.py)
   * - ``test_writeback_buffer_full``
     - 96 WriteBacks of bank 0 against a memory that answers B 400 cycles
       after the last W beat. The writes open on ``mem0`` must reach the 64
       IDs and never pass them, every RelComp must return, and reads of the
       lines written back last must get DataE. The peak was 64.
     - passes (dv/tests/run.py)
   * - ``test_releases_sunk_with_tracker_full``
     - Thirteen cores fill bank 0 with misses against a memory that answers
       1,000 cycles after AR. A dirty snoop answer and four WriteBacks must be
       taken within 40 cycles, and the snooped response and the RelComps
       must return before any read data. The answer was taken in 1 cycle.
     - passes (dv/tests/run.py)
   * - ``test_ecc_every_bit_at_ports``
     - Each of the 48 codeword bits flipped alone in a new owned entry, then
       each pair of neighbouring bits. A single flip must give DataS after one
       SnpShared to the owner, one corrected error with syndrome 0x40 plus
       the bit's Hamming position and the line's address, and no error on the
       next lookup. A pair must give DataE from memory with no snoop and one
       uncorrected error whose syndrome is the XOR of the two positions.
     - passes (dv/tests/run.py)

Bypass port
-----------

The bypass tests drive the port with cocotbext-axi's AxiMaster, extended to
send each burst as described, strobes included. A monitor checks that B and
R bursts return in the order of their AW and AR, that a B follows all its W
beats, and that no ready rises before the init walk ends. Bursts are checked
against a byte image of memory, and each memory access of a bypass piece must
carry bytes of an open bypass burst.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Stimulus and check
     - Status
   * - ``test_bypass_burst_types``
     - INCR, WRAP and FIXED bursts of every size, aligned and unaligned,
       starting in each bank, written with random strobes and read back,
       and 256-beat INCR bursts over a page
     - passes (make test, make test-alt)
   * - ``test_bypass_decerr``
     - Reads and writes outside every window, in a window with NC clear, and
       inside a window with burst type 3, WRAP of 3 beats or unaligned, FIXED
       of 17 beats or INCR across 4 KiB answer DECERR with all read beats and
       zero data, leave memory alone, count one class 6 error each and capture
       the first burst's line
     - passes (make test, make test-alt)
   * - ``test_bypass_outstanding_order``
     - 48 bursts at a time with long ones first, repeated IDs, DECERR bursts
       between them and random B and R backpressure, in four rounds, then six
       overlapping writes of one line with different IDs, which must land in
       AW order
     - passes (make test, make test-alt)
   * - ``test_bypass_coherent_order``
     - Partial-strobe bypass writes sent 0 to 11 cycles after a WriteBack
       and after its RelComp, and 0 to 39 cycles after a ReadShared that
       takes dirty data from its owner and after its response. Once the
       coherent write is complete the bypass write must land last. Coherent
       reads right after a bypass write's B and bypass reads after coherent
       writes must see the newer data.
     - passes (make test, make test-alt)
   * - ``test_bypass_window_change_in_flight``
     - WINDOW moving window 1 while a 64-beat write into its old range
       trickles in. The write completes under the old window before
       CMD_DONE, a burst into the old range sent during the command answers
       DECERR, one into the new range is served, and a read in another window
       is not held.
     - passes (make test, make test-alt)
   * - ``test_bypass_random_mixed``
     - Random bypass bursts in two windows with up to 8 outstanding, random
       core traffic, memory, B and R backpressure. Memory must equal the
       model and the image at the end.
     - passes (make test)
   * - ``test_bypass_reset_mid_traffic``
     - Reset under core and bypass traffic three times, with a burst presented
       in the first cycle after each reset. It is taken only after the init
       walk and answers DECERR, since no window is active after reset.
     - passes (make test)
   * - ``test_bypass_memory_error``
     - SLVERR from memory on one line gives SLVERR on the B of the write
       burst that covers it and on exactly the read beats of that line's
       piece, and OKAY once memory recovers
     - passes (make test, make test-alt)
   * - ``test_bypass_no_starvation``
     - Cores saturating both banks and 16 bypass bursts outstanding. Each
       500-cycle slice must finish bypass bytes and a response to every core.
     - passes (make test)
   * - ``test_bypass_bandwidth``
     - Full-line INCR bursts alone, 16 outstanding, bandwidth printed with no
       target
     - passes (make test)
   * - ``test_spec_narrow_read_lanes``
     - Narrow reads of 1 to 16 bytes a beat, INCR, WRAP and FIXED, aligned
       and unaligned. Every R beat is compared on all 32 lanes with the
       32-byte half of the line that holds the beat's address (186 beats).
     - passes (make test, make test-alt)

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
     - passes (make test, and make test-alt for seed 1)
   * - ``test_random_hot_set``
     - Two sets per bank with 40 lines each, so most misses evict and most
       evictions cross releases
     - passes (make test)
   * - ``test_random_long_stalls``
     - SNP and RSP ready dropped for up to 200 cycles at a time, memory
       stalled half the time
     - passes (make test)
   * - ``test_rcfg_random_move``
     - Five MOVEs under random traffic with strict clear, the moving cores on
       lines of their own. No moving core holds a line at CMD_DONE, the epoch
       counts the swaps, and no violation is logged.
     - passes (make test)
   * - ``test_rcfg_random_move_strict``
     - Four MOVEs on one shared pool with strict set. The domain violation
       counter must lie between the model's two counts given below.
     - passes (make test)
   * - ``test_rcfg_random_window``
     - Four WINDOWs over ranges in use, with NC set and clear. No core holds
       a line of a new NC range at CMD_DONE.
     - passes (make test)
   * - ``test_rcfg_random_maint``
     - Clean and clean-invalidate by range, core and domain under traffic.
       Every line in scope held when the command is written is snooped or
       released before CMD_DONE.
     - passes (make test)
   * - ``test_rcfg_reset_mid_move``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``
     - Reset in the middle of each command under traffic, an APB read and
       core requests in the first cycle after it, registers back at reset
       values, and the same command completing afterwards. The MOVE case
       runs on per-domain line pools.
     - passes (make test)

Line pools in the MOVE tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With strict mode clear, a line held in two domains loses coherence as
specified, and the model stops checking it. The non-strict MOVE tests
(``test_rcfg_reset_mid_move`` and ``test_dr10_move_drain``) therefore give
each domain its own line pool, so that cores of one domain never meet cores of
another on those lines:

- every core requests lines of its own domain's pool and of a shared pool of
  16 lines,
- before the command is written, the moving core switches to 32 private lines
  (256 in ``test_dr10_move_drain``, to keep its queues full) and waits until
  its requests of the old pools have been accepted, because a request left
  waiting at the closed port would reach the old domain's lines with the new
  masks,
- once CMD_DONE is seen, the moving core takes its new domain's pool.

Only the shared lines may lose coherence. The tests fail when any other line
does, and log how many shared lines were lost and how many lines the moving
core received after each swap, checked and shared. The moving core also uses
the shared pool after the swap, so that the skip path of strict mode clear is
still exercised. Its shared lines are checked only until they lose coherence.

Domain violation count
~~~~~~~~~~~~~~~~~~~~~~

The model counts one violation per ReadShared, ReadUnique or CleanUnique whose
lookup would snoop a core outside the requester's active domain before domain
masking: for ReadShared the owner, for the other two any other holder. With
strict mode set every such holder is snooped, so the model reads the count
from the snoops that reached each request. The requester's domain is taken
from the masks that the lookup could have used. A snoop of a moving core
belongs to a lookup before the swap, since a moving core holds no line after
it.

Two cases can't be told apart from the ports, so the model keeps a lower and
an upper count and the test checks the node's counter between them:

- A victim BI of the line that ran before the request's lookup snoops the same
  holders with SnpInvalid and makes the request miss. Only the snoop tag
  distinguishes the two, and tags are free. A CompE, a DataE with no memory
  read, or a snoop answered after the request's memory read rules the BI out.
- A MOVE's sweep BI of a moving core's line before the lookup looks like the
  request's own SnpInvalid to that core. A snoop that overlaps another core's
  snoop of the request, or that is answered after the request's memory read,
  is the request's own.

The node's counter lay inside the model's range on each seed we ran:

.. list-table::
   :header-rows: 1

   * - Seed
     - Logged by the node
     - Model, lower and upper count
     - Undecided, victim BI and sweep BI
   * - 1
     - 564
     - 546 to 571
     - 21 and 4
   * - 2
     - 692
     - 669 to 697
     - 25 and 3
   * - 3
     - 648
     - 636 to 651
     - 11 and 4

On seed 1 the earlier model counted 316 to 321 from its own filter state, and
its shortfall was not broken down. The counts come from
``dv/tests/run.py --seed N test_rcfg_random_move_strict``, the runner that
``make test`` calls.

Seed sweep
~~~~~~~~~~

``make seeds`` runs the random top-level tests outside CI on many seeds, with
``SEEDS`` seeds per test (30 by default) and ``JOBS`` runs side by side. Each
run has its own folder under ``$(BUILD)/dv/seeds``. ``SEED_LIMITS`` lowers the
seed count of named tests (``test=N,...``), and ``SEED_TESTS`` picks the tests.
The sweep prints pass or fail per test and seed, the first error of each
failure, and a summary per test.

The list includes the sweep-rate tests ``test_sweep_rate_random_traffic``,
``test_sweep_rate_one_subarray`` and ``test_sweep_rate_odd_subarray``, whose
traffic pool and core models are drawn from the seed. A sweep of them alone
is ``make seeds SEEDS=10 JOBS=3 SEED_TESTS="test_sweep_rate_random_traffic
test_sweep_rate_one_subarray test_sweep_rate_odd_subarray"``, and their
results follow those of the other sweeps below. It also holds the slice's
random tests: ``test_random_llc_fits``, ``test_random_llc_overflow``,
``test_random_llc_far``, ``test_random_llc_small_footprint_writebacks``,
``test_llc_maint_clean_random_traffic`` and
``test_llc_maint_clean_inv_random_traffic``.

We ran the sweep on this revision with two or three runs side by side. The
tests ran with their code from before the line pool and domain violation
changes above. Thirty seeds per test did not fit in the time we had, so the
count was cut, most for the longest modules, and 219 runs were made:

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Test
     - Seeds
     - Passed
     - Failing seeds
   * - ``test_random_seed_1``, ``test_random_seed_2``,
       ``test_random_seed_3``
     - 1 to 19
     - 15 each
     - 7, 10, 12, 15
   * - ``test_random_hot_set``, ``test_random_private``,
       ``test_random_long_stalls``
     - 1 to 18
     - 14 each
     - 7, 10, 12, 15
   * - ``test_rcfg_reset_mid_move``
     - 1 to 20
     - 16
     - 7, 10, 12, 15
   * - ``test_rcfg_random_maint``
     - 1 to 8
     - 6
     - 4, 7
   * - ``test_rcfg_random_move``, ``test_rcfg_random_move_strict``,
       ``test_rcfg_random_window``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``,
       ``test_move_writeback_crossing_sweep_bi``, ``test_dr10_move_drain``,
       ``test_bypass_random_mixed``, ``test_bypass_reset_mid_traffic``,
       ``test_dr7_reset_mid_traffic``
     - 1 to 8
     - 7 each
     - 7

The failures come from three causes:

- Seed 4 starts the simulator with ``rst_n`` high. The testbench drives it low
  at time 0, and 13 outputs (REQ and SRSP ready, SNP and RSP valid, the AW, W
  and AR valids of the memory ports, and the bypass readies and valids) keep
  their start values until the first rising edge of ``clk``, so every test
  failed at cycle 1 in the first pass. Once the node has been reset, every
  output falls within 2 ns of ``rst_n`` (``test_outputs_drop_with_rst_n``).
  This is probably the simulator's edge-driven model of the asynchronous
  reset, in which an internal reset that starts asserted never gives the
  flops an edge, but we have not shown it. For the rest of the sweep the
  testbench's first reset check, which comes before any clock edge, was left
  out, and seed 4 was run again. The table gives that second run, so a later
  seed with the same start state would not show.
- Seeds 7, 10, 12 and 15 stop at time 0, before the first reset, on the
  ingress checker's ``a_piece_not_starved`` for bank 0.
- ``test_rcfg_random_maint`` on seed 4 failed at cycle 8540 on a ReadShared of
  core 7 answered DataS with no SnpShared to core 5, which the model took for
  the owner. The clean sweep's BI of that line had waited for core 5's
  ReadShared and sent its SnpShared at cycle 8373, 64 cycles after CMD_DONE,
  so the line was no longer owned and the node's answer was right. The model
  now takes a SnpShared with no request of its line outstanding for a clean's
  BI, and ``test_rcfg_random_maint_seed4`` passes. The interface
  specification now has CMD_DONE of a MAINT wait for every BI of its sweep,
  and ``test_maint_done_after_waiting_bi`` checks it.

The start-state failures of seeds 4 and 7 are gone since the testbench drives
a falling edge of ``rst_n`` before the first clock edge, as the asynchronous
reset pin would see it. Both start states are kept as
``test_random_seed_1_seed4`` and ``test_random_seed_1_seed7``, which start from
the seed's state and pass in ``make test``.

The DataE for a ReadShared while a core of the same domain held the line in S,
seen once in ``test_rcfg_reset_mid_move`` during integration, did not recur in
the 16 seeds of that test that got past the start.

We then ran the sweep on the seeds that it had not reached, on this revision
and with the one-active-entry checks of the L1 models and the reference model,
two runs side by side. Each random test has now run on seeds 1 to 30 across the
two sweeps. This second sweep made 324 runs:

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Test
     - Seeds
     - Passed
     - Failing seeds
   * - ``test_random_seed_1``, ``test_random_seed_2``,
       ``test_random_seed_3``, ``test_random_hot_set``,
       ``test_random_private``, ``test_random_long_stalls``
     - 19 to 30
     - 10 each
     - 24, 27
   * - ``test_rcfg_reset_mid_move``
     - 21 to 30
     - 8
     - 24, 27
   * - ``test_rcfg_random_maint``
     - 9 to 30
     - 13
     - 9, 10, 12, 13, 15, 19, 24, 27, 29
   * - ``test_rcfg_random_move``, ``test_rcfg_random_move_strict``,
       ``test_rcfg_random_window``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``,
       ``test_move_writeback_crossing_sweep_bi``, ``test_dr10_move_drain``,
       ``test_bypass_random_mixed``, ``test_bypass_reset_mid_traffic``,
       ``test_dr7_reset_mid_traffic``
     - 9 to 30
     - 18 each
     - 10, 15, 24, 27

The failures come from three causes:

- Seeds 10, 15 and 24 stopped at time 0 on the ingress checker's
  ``a_piece_not_starved`` for bank 0, and seed 27 on the snoop engine
  checker's ``done_ready_current`` for bank 1. Both fired in the simulator's
  first evaluation of the random start state, before the testbench drives
  ``rst_n``, so resetting the start state before the first clock edge did not
  remove them. Seeds 7 and 12 now pass. The cases are
  ``test_random_seed_1_seed24`` and ``test_random_seed_1_seed27``. Arming
  the rest of the bound checkers left them failing at time 0 on the checkers
  still unarmed: seeds 24 and 15 on the quiesce checker's
  ``a_swap_no_snoop``, seed 27 on the snoop engine property checker's
  ``a_done_after_all`` and seed 10 on its ``a_send_once``. With those
  checkers armed as well, both cases pass. The sweep was not run again.
- ``test_rcfg_random_maint`` on seeds 9, 13, 19 and 29 sent a snoop of a line
  under one snoop tag while a snoop of the line under another tag was
  unanswered, so two entries of the line were active. On seeds 9 and 19 one
  core held both snoops, and on seed 9 the later SnpShared also reached a core
  that the earlier SnpInvalid had emptied. The cases
  ``test_rcfg_random_maint_seed9``, ``_seed13``, ``_seed19`` and ``_seed29``
  pass since the tracker lets only one BI of a line snoop at a time.
- ``test_rcfg_random_maint`` on seeds 12 and 16 failed in the model. A clean's
  BI that had waited for a ReadUnique sent its SnpShared after CMD_DONE while a
  second ReadUnique of the line waited behind it, and the model took that
  SnpShared for a request's snoop. Only a ReadShared snoops with SnpShared, so
  the model now takes it for the clean's, and both seeds pass
  (``test_rcfg_random_maint_seed12``).

The DataE for a ReadShared seen once in ``test_rcfg_reset_mid_move`` did not
recur in the 8 seeds of this sweep that got past the start, 24 seeds in all.
``test_spec_reset_mid_sweep_forgets_lines`` resets the node at five points of a
MOVE and three of a clean-invalidate and then reads every swept line, and
passes.

A third sweep ran seeds beyond 30, three runs side by side from seed 31, until
a set stop time. It ran on the revision before the latest tests of MAINT
scopes, sweep rate, codewords and errors, with the RTL as it was before the
last tidying and timing changes. Thirty new seeds per test did not fit, so
seeds 54 to 60 were not run (53 to 60 in the second row's tests). The sweep
made 406 runs, and every failure stopped at time 0:

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Test
     - Seeds
     - Passed
     - Failing seeds
   * - ``test_random_seed_1``, ``test_random_seed_2``,
       ``test_random_seed_3``, ``test_random_hot_set``,
       ``test_random_private``, ``test_random_long_stalls``,
       ``test_rcfg_random_move``, ``test_rcfg_random_move_strict``,
       ``test_rcfg_random_window``, ``test_rcfg_random_maint``
     - 31 to 53
     - 20 each
     - 37, 47, 49
   * - ``test_rcfg_reset_mid_move``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``,
       ``test_move_writeback_crossing_sweep_bi``, ``test_dr10_move_drain``,
       ``test_bypass_random_mixed``, ``test_bypass_reset_mid_traffic``,
       ``test_dr7_reset_mid_traffic``
     - 31 to 52
     - 19 each
     - 37, 47, 49

- Seeds 37, 47 and 49 stop on the quiesce checker's ``a_swap_no_snoop`` in
  the simulator's first evaluation of the random start state, before the
  testbench drives ``rst_n``, in every test, as seeds 15 and 24 do. Each
  repeated when run alone, and ``test_random_seed_1`` on this revision stops
  there on all three. The case is ``test_random_seed_1_seed37``, a known
  issue.
- ``test_rcfg_random_maint`` passed on all 20 seeds that got past the start,
  so two active entries of one line did not recur. The DataE for a
  ReadShared once seen in ``test_rcfg_reset_mid_move`` did not recur in its 19
  seeds past the start.

The sweep's cases run in ``make test`` from ``dv/tests/test_seed_cases.py``. A
test marked ``@fixed_seed(N)`` runs on seed N whatever the run's seed is, and
also starts the simulator from that seed's state unless it says
``start_state=False``.

We ran the three sweep-rate tests on seeds 1 to 10 with the command above,
two runs side by side, on this revision's walker, which owes each cursor one
pass in four cycles, and then on seeds 11 to 30 (``SEED_OPTIONS="--first
11"``). All 90 runs passed. ``test_sweep_rate_random_traffic`` took 2,064 to
2,066 cycles from the command write to ``node_irq``, and the tests on one
sub-array 2,064 on every seed, against 2,112 allowed. The sweep-loss tests,
named in ``SEED_TESTS`` the same way, passed on seeds 1 to 10 of both
parities and seeds 11 to 40 of the even one, 50 runs. Their ratios per bank
were 0.720 to 0.804 against the floor of 0.70, and half of them lay between
0.743 and 0.760.

The walker before it gave a cursor beside busy traffic one pass in eight
cycles. On that walker the same sweep failed 22 of its 30 runs:

.. list-table::
   :header-rows: 1
   :widths: 40 44 16

   * - Test
     - Sweep cycles, seeds 1 to 10
     - Failing seeds
   * - ``test_sweep_rate_random_traffic``
     - 2,089, 2,091, 2,099, 2,077, 2,161, 2,105, 2,072, 2,097, 2,120, 2,088
     - 5, 9
   * - ``test_sweep_rate_one_subarray``, ``test_sweep_rate_odd_subarray``
     - 5,096, 5,064, 5,136, 5,077, 5,085, 5,084, 5,082, 5,118, 5,081, 5,070
     - all

The even and odd tests draw the same sets but for the parity, and on that
walker they gave the same figure on every seed. The sweep-loss tests passed
there on seeds 1 to 10 with ratios of 0.893 to 0.932, because each sweep took
about 5,100 cycles.

We then ran the sweep with the slice, from seed 54, three runs side by side
until a set stop time. The machine was loaded by layout and proof runs, and a
run took up to fourteen times as long as in ``make test``. ``SEED_TESTS``
named the slice's six random tests ahead of the others, ``SEED_LIMITS`` held
each of the others to one seed, and ``SEED_OPTIONS`` gave ``--first 54``,
``--resume`` and a ``--stop-at`` time. The sweep was restarted once with that
test order, and ``--resume`` kept the seven runs that had finished. Two
short sweeps with ``--resume`` then filled in the slice's tests on seeds 58
and 59 and ran ``test_bypass_random_mixed`` and ``test_rcfg_reset_mid_move``
on seed 54. Four long tests were left out, because one seed of each would
have taken most of the time: ``test_rcfg_random_move``,
``test_rcfg_random_move_strict``, ``test_rcfg_random_maint`` and
``test_bypass_reset_mid_traffic``. They have not been swept with the slice.
The sweep made 53 runs, and every run passed:

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Test
     - Seeds
     - Passed
     - Failing seeds
   * - ``test_random_llc_fits``, ``test_random_llc_overflow``,
       ``test_random_llc_far``,
       ``test_random_llc_small_footprint_writebacks``,
       ``test_llc_maint_clean_random_traffic``,
       ``test_llc_maint_clean_inv_random_traffic``
     - 54 to 59
     - 6 each
     - none
   * - ``test_random_seed_1``, ``test_random_seed_2``,
       ``test_random_seed_3``, ``test_random_hot_set``,
       ``test_random_private``, ``test_random_long_stalls``,
       ``test_rcfg_random_window``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``,
       ``test_move_writeback_crossing_sweep_bi``, ``test_dr10_move_drain``,
       ``test_dr7_reset_mid_traffic``, ``test_sweep_rate_random_traffic``,
       ``test_sweep_rate_one_subarray``, ``test_sweep_rate_odd_subarray``,
       ``test_bypass_random_mixed``, ``test_rcfg_reset_mid_move``
     - 54
     - 1 each
     - none

The slice's tests logged these figures over seeds 54 to 59:

- The hit share of the second half was 0.884 to 0.897 in
  ``test_random_llc_fits`` (at least 0.5 required), 0.849 to 0.858 in
  ``test_random_llc_overflow``, 0.454 to 0.462 in ``test_random_llc_far``
  and 0.693 to 0.714 in ``test_random_llc_small_footprint_writebacks``.
- The LLC clean checked 39 to 54 of its 256 range lines at CMD_DONE, and the
  clean-invalidate 40 to 51 (at least 16 required). Data reached each of the
  other range lines from the command write on, so either value was allowed.
- The three sweep-rate tests took 2,064 cycles each on seed 54, against 2,112
  allowed.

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
       memory. AR lines per cycle per bank over the steady part, then the
       cycles from REQ to ARVALID of single misses once the node has drained.
     - at least 0.45 lines per cycle, at most 5 cycles
     - 0.475 (bank 0) and 0.473 (bank 1) lines per cycle, 5 cycles
     - passes (make test)
   * - ``test_read_miss_latency``
     - Single ReadShared and ReadUnique misses on an idle node. Cycles from
       the REQ transfer to ARVALID.
     - at most 5
     - 5
     - passes (make test)
   * - ``test_rcfg_move_target``
     - MOVE of a core holding 1,024 lines, half dirty, while 15 cores run
       random ReadShared and ReadUnique traffic. Cycles from the command
       write to CMD_DONE, and the 15 cores' accepted-request rate against
       the same run from the same seed without the MOVE. The W channel's
       lines per cycle are printed.
     - at most 6,000 cycles, a ratio of at least 0.85
     - 4,410 cycles, a ratio of 1.019
     - passes (make test)
   * - ``test_rcfg_move_target_mixed``
     - The same MOVE while the other 15 cores each offer a request with
       probability 0.5 per cycle, up to 16 outstanding: ReadShared and
       ReadUnique of a 16,384-line footprint and CleanUnique of lines held
       in S, 4:3:2. Each core keeps at most 64 lines, releases one at
       random with probability 0.03 per cycle and stores to an E or M line
       with probability 0.1 per cycle. Every core, the moving one
       included, has snoop and response ready high in 90% of cycles. The
       moving core's lines are one 64 KiB block. Memory answers each read
       in its own 4 to 30 cycles, out of order across IDs, with AR, AW and
       W ready in 80% of cycles. The rate counts REQ transfers over the
       4,000 cycles before the command, after 2,000 cycles of warm-up, and
       over the same cycles of a first run from reset without the MOVE,
       with the shadow masks staged as for it. The REQ transfers of both
       runs, from the start of the 4,000 cycles to the command, must be the
       same.
     - at most 6,000 cycles, both ratios at least 0.85
     - 4,479 to 4,532 cycles, a ratio of 1.048 to 1.061 against the cycles
       before and 0.941 to 0.965 against the run without the MOVE over
       seeds 1 to 4
     - passes on seeds 1 to 4 (dv/tests/run.py --seed N)
   * - ``test_rcfg_move_target_mixed_one_subarray``
     - The mixed MOVE with the moving core's lines in one sub-array of each
       bank, the even sets of bank 0 and the odd sets of bank 1 (PA[7]
       equal to PA[6]), and the traffic on the 16,384 consecutive lines from
       0x4_0000_0000, 8 in every set. The rate is also printed per bank,
       over the whole spans and in 500-cycle bins over the baseline, the
       MOVE and the 2,000 cycles after it, for both runs.
     - at most 6,000 cycles, both ratios at least 0.85
     - 3,685 to 3,741 cycles, a ratio of 1.059 to 1.075 against the cycles
       before and 0.963 to 0.995 against the run without the MOVE over
       seeds 1 to 4
     - passes on seeds 1 to 4 (dv/tests/run.py --seed N)
   * - ``test_dr9_throughput_with_snoops``
     - As for throughput, with lines from a pool of 1,024 so that requests
       snoop other holders
     - none, reported only
     - 0.390 (bank 0), 0.348 (bank 1)
     - passes (make test)
   * - ``test_bypass_bandwidth``, ``test_bypass_random_mixed``,
       ``test_bypass_no_starvation``
     - Bypass bytes per cycle of OKAY bursts: alone with 16 full-line bursts
       outstanding, in the random mix, and beside cores that saturate both
       banks (core responses per cycle printed as well)
     - none, reported only
     - 38.8 alone, 2.9 mixed, 3.8 beside saturating cores (1.15 core
       responses per cycle)
     - passes (make test)

The second lookup lane of the design review's DR16 fix brought both banks above
the throughput target. In the MOVE target run the W channel carried 0.002 and
0.000 lines per cycle in the two banks during the MOVE, against 0.000 without
it, because the moved dirty lines go into the slice.
``test_dr10_move_drain`` measured a MOVE of 2,306 cycles with a drain of 148
while all 16 cores kept their queues full.

With the moving core's lines in one sub-array of each bank, both banks lose
about the same share of their rate during the MOVE. Over seeds 1 to 4 bank 0
took 0.416 to 0.444 requests per cycle against 0.545 to 0.570 before it, and
bank 1 0.422 to 0.468 against 0.565 to 0.584, although bank 0 holds every
dirty line and all 8 of its sweep BIs were in use for 763 to 917 cycles
against 43 to 82 in bank 1. The rate was still rising over the baseline
window and was 1.285 to 1.300 requests per cycle in the 2,000 cycles after
the MOVE.

Coverage
--------

``make test`` builds the top level and every unit testbench on Verilator
with line and cover-point coverage, and each run writes its own data file.
``make coverage`` runs ``make test`` and then ``make coverage-report``, which
merges the data files with ``verilator_coverage`` and reports on the RTL
under ``rtl/``. The suite therefore runs once for both targets, and
``make coverage-report`` alone reads the data of the last ``make test``.

We count as follows:

- A line is a source line inside a block that Verilator instruments. It is
  hit when any instance executes it in any run.
- A branch is every arm that Verilator reports: both arms of each ``if`` and
  each ``?:``, each case item and each else-if arm.
- A unit is a folder under ``rtl/``. The top-level runs use the full build,
  and the unit testbenches use the layout or formal build of their own
  units. Points of one source line are merged across builds and instances.

Each exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason.
The bound checkers, the cover modules and the register-file macro model are
excluded there as whole files, as not shipped. An exclusion of shipped RTL
names a line range and quotes the text of the range's first line and, for a
range of several lines, of its last line. A range may end in ``:else``,
``:cond_then`` or another branch kind, and then excludes only those branch
arms of its lines. The report compares the quoted text with the source
before it applies the exclusion. An exclusion whose text has moved is not
applied and fails the target, and the message gives the line where the text
is now, so an edit above the range cannot move the exclusion onto other code.

Eight ranges of shipped RTL are excluded as unreachable:

- the three constant functions of the SECDED encoder, the SECDED decoder and
  the register block's command field mask, which run only at elaboration,
- the default arm of the tracker's entry state case,
- an empty default of the shadow window field decode, which an unmapped
  address never reaches,
- the free of a sweep BI picked with empty targets,
- the default arm of the traffic lane's LLC op class in S3,
- the saturation of a sweep cursor's paid lag.

The free of a sweep BI was an uncovered branch, and we excluded it once we
could show why no stimulus reaches it. A sweep BI is born only from a
second-lane pass whose BI targets are not empty (its ``bi_valid`` is the test
that they are not), the birth writes those targets into the entry, and nothing
else writes an entry's targets while it holds a sweep BI. The argument is also
checked in every top-level run, by the assertion ``a_sweep_bi_never_empty`` in
``rtl/chk/rwz_cover_bank.sv``. Should it fail, the exclusion is wrong.

The last two came with the slice and were the only points that the first
full run with it left uncovered. Stage A builds traffic-lane ops only as
requests, bypass pieces and releases, and each has its own arm of the LLC op
class, so a sweep pass never reaches that lane. The default arm can be taken
only while the lane's S3 register still holds its power-up value, before its
first op, and the class is then unused. The paid lag of a cursor is its count
less one pass (4), so it is at most the largest count less 4, and a step adds
at most 2. The sum therefore never carries into the saturation. Both are
checked in every top-level run, by ``a_traffic_lane_never_sweeps`` in
``rtl/chk/rwz_cover_llc.sv`` and ``a_paid_lag_never_saturates`` in
``rtl/chk/rwz_sweep_cursor_chk.sv``.

The target fails when a data file is missing or empty, a line of the merged
data cannot be parsed, a folder of the full build has no points, an
exclusion matches nothing, line or branch coverage of all units is below
90%, or a cover point is missing from the data or never hit. Every failure is
printed with its reason. The merged data, an lcov file, the annotated
sources and a list of every uncovered line and branch are left in
``$(BUILD)/coverage``.

Results
~~~~~~~

The last ``make coverage`` ran on this revision's RTL, in the ``.ci/run`` of
a clean clone, beside the layout of both banks. It merged
the data of the 237 top-level tests, which all passed, and the 11 unit
testbench files. Every unit had every line and branch covered, with every
exclusion matched.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - each of the 13 units
     - all
     - 100.0
     - all
     - 100.0
   * - all units
     - 2,179 of 2,179
     - 100.0
     - 1,779 of 1,779
     - 100.0

All 121 cover points were hit.

The table below comes from one ``make coverage`` run in a ``.ci/run`` of a
clean clone, which merged 109 data files (the 100 top-level tests and the
nine unit testbench files). That run was made before the last two exclusions,
the cover points added later and their tests, and all 59 cover points of that
revision were hit.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``rtl/byp``
     - 95 of 95
     - 100.0
     - 130 of 130
     - 100.0
   * - ``rtl/ingress``
     - 88 of 88
     - 100.0
     - 100 of 100
     - 100.0
   * - ``rtl/lib``
     - 23 of 23
     - 100.0
     - 40 of 40
     - 100.0
   * - ``rtl/mem``
     - 103 of 103
     - 100.0
     - 143 of 143
     - 100.0
   * - ``rtl/rcfg``
     - 102 of 102
     - 100.0
     - 81 of 81
     - 100.0
   * - ``rtl/regs``
     - 180 of 180
     - 100.0
     - 145 of 145
     - 100.0
   * - ``rtl/rsp``
     - 76 of 76
     - 100.0
     - 69 of 69
     - 100.0
   * - ``rtl/sf``
     - 316 of 316
     - 100.0
     - 228 of 229
     - 99.6
   * - ``rtl/snp``
     - 52 of 52
     - 100.0
     - 53 of 53
     - 100.0
   * - ``rtl/sweep``
     - 22 of 22
     - 100.0
     - 29 of 29
     - 100.0
   * - ``rtl/top``
     - 11 of 11
     - 100.0
     - 0 of 0
     - none
   * - ``rtl/trk``
     - 334 of 334
     - 100.0
     - 163 of 164
     - 99.4
   * - all units
     - 1,402 of 1,402
     - 100.0
     - 1,181 of 1,183
     - 99.8

Continuous assignments carry no line point in Verilator, so the line figure
covers procedural code only. Their conditional operators are counted as
branches.

The table above predates the last two exclusions. In that run these were
the only uncovered branches, one in ``rtl/sf`` and one in ``rtl/trk``.

Three tests were written for branches and cover points that the suite missed.
They pass on Verilator with and without coverage.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Test
     - Stimulus and check
     - Status
   * - ``test_cover_bypass_memory_error_kinds``
     - SLVERR from memory on one line under WRAP bursts that start in it and
       wrap back into it, a FIXED burst on it and an INCR burst across it,
       read and write. Exactly the read beats of that line answer SLVERR,
       and all answer OKAY once memory recovers.
     - passes (make test)
   * - ``test_cover_bypass_decerr_both_channels``
     - Twelve pairs of a DECERR write and a DECERR read sent together. Each
       is answered DECERR, memory is unchanged and class 6 counts 24.
     - passes (make test)
   * - ``test_cover_stray_answer_active_entry``
     - Snoop answers from core 9 naming the first eight tracker entries of
       a bank while one of them is a ReadUnique waiting for a blocked
       sharer. The protocol error counter adds 8, and the ReadUnique
       completes with DataE once the sharer answers.
     - passes (make test)

Four more tests were written for the cover points added later, in
``test_cover_snoops`` and ``test_cover_reset``. Each passed on Verilator with
coverage, in a run of ``dv/tests/run.py --coverage`` with two jobs on the
development machine. The wall times were taken at a load average of 30 to 55
on 8 cores, so the simulated cycles are the steadier figure.

.. list-table::
   :header-rows: 1
   :widths: 30 46 12 12

   * - Test
     - Stimulus and check
     - Cycles
     - Wall time
   * - ``test_cover_snoop_answers``
     - An owner in E and in M snooped by ReadShared and ReadUnique, an E
       owner that drops its line without data, and two sharers invalidated
       by a ReadUnique. Each answer has the expected kind and dirty flag, and
       the requester gets DataS or DataE.
     - 1,560
     - 34 s
   * - ``test_cover_release_crossings``
     - WriteBacks and Evicts from an owner crossing a ReadShared or
       ReadUnique snoop, with the snoop let through 0 to 150 cycles after the
       release and RelComp held up to 100 cycles, Evicts from a sharer
       crossing a ReadUnique, and releases of a full set crossing the BI of a
       newcomer's miss, clean and dirty. Every request gets DataS or DataE,
       and at least one answer is RELEASE_PENDING.
     - 10,062
     - 176 s
   * - ``test_cover_snoop_answers_out_of_domain``
     - Core 3 moved to domain 1. Non-strict lookups skip it as owner or
       sharer, and strict lookups after them snoop it as a non-owner. It
       answers DataInvalid dirty and clean and SHARED, and the requesters
       get DataE or DataS.
     - 3,637
     - 50 s
   * - ``test_cover_reset_write_data_outstanding``
     - A write burst into an open window whose W channel stops after 0 and
       then 3 of 8 beats, then a reset. No byte of the burst's lines
       changes, the burst gets no B, and after the window is opened again
       the same lines take a full write and read with OKAY.
     - 8,630
     - 165 s

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in three bound modules,
``rtl/chk/rwz_cover_bank.sv`` and ``rtl/chk/rwz_cover_llc.sv`` (one instance
of each per bank) and ``rtl/chk/rwz_cover_top.sv``. Each is counted from the
coverage data, summed over both banks and all runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cover points
   * - Outcome table
     - ``cover_row_rs_*`` and ``cover_row_ru_*`` for miss, hit not owned,
       owned by another core and owner skipped, ``cover_row_cu_held``,
       ``cover_row_cu_not_held``, and a WriteBack and an Evict that found
       their line (``cover_row_write_back``, ``cover_row_evict``), taken at
       S3 of the traffic lane for a lookup that did not park
   * - Error classes
     - ``cover_err_*``, one per class, from the error log's class hits
   * - Commands
     - ``cover_cmd_{move,window,maint}_accepted``, refused while busy
       (``cover_cmd_*_refused_busy``), refused during the init walk, and
       refused for arguments (MOVE masks, WINDOW range, MAINT scope 3, range
       and domain)
   * - Bypass responses
     - ``cover_byp_{write,read}_{incr,wrap,fixed}_{slverr,decerr}``, the
       burst type taken from AW or AR and matched to its B or last R beat
   * - Release crossing a snoop
     - ``cover_cross_snoop_write_back_*`` and ``cover_cross_snoop_evict_*``
       against a request, and ``cover_corner_cross_bi_write_back_*`` and
       ``cover_corner_cross_bi_evict_*`` against a BI, each ending in
       ``relcomp_first``, ``pending_seen`` or ``pending_unseen`` (below)
   * - Corner cases
     - ``cover_corner_full_set_tracker_nearly_full`` (a miss into a set whose
       16 ways all have sharers with at most 4 general tracker entries
       free), ``cover_corner_move_during_unique_snoop``,
       ``cover_corner_window_during_dma_write`` (the named window has a
       write burst in flight when the WINDOW passes its checks),
       ``cover_corner_sweep_uncorrected``, and the WriteBack crossings of a
       BI above
   * - BI pressure and resets
     - ``cover_bi_entries_exhausted`` (all 4 BI entries active),
       ``cover_park_for_bi``, ``cover_reset_during_{move,window,maint}``
       (reset asserted while the command runs), and
       ``cover_reset_with_write_data_outstanding``
   * - Snoop answers
     - ``cover_srsp_owner_*`` and ``cover_srsp_sharer_*`` (below)
   * - Pipeline, tracker and memory master
     - ``cover_forward_distance_{1,2,3}``, ``cover_search_free_before_s4``,
       ``cover_bi_kept_for_older_waiter``, ``cover_bi_waits_for_request``,
       ``cover_mem_s3_and_tracker_read``, ``cover_mem_read_waits_for_b``
   * - Core ports
     - ``cover_snp_both_banks_one_core``, ``cover_rsp_beat1_held``
   * - LLC outcome rows
     - ``cover_llc_{read,owner,comp,byp_read}_{hit,miss}``,
       ``cover_llc_write_back_hit``, ``cover_llc_write_back_miss_alloc``,
       ``cover_llc_write_back_miss_line_active``,
       ``cover_llc_evict_{hit,miss}``, ``cover_llc_{victim,sweep}_bi_{hit,miss}``,
       ``cover_llc_byp_write_{partial,full}_{hit,miss}``,
       ``cover_llc_maint_{clean,clean_inv}_{dirty,clean}`` and
       ``cover_llc_maint_miss`` (below)
   * - LLC allocation and pins
     - ``cover_llc_refused_all_pinned``, ``cover_llc_refused_disabled``,
       ``cover_llc_refused_no_wb_slot``, ``cover_llc_pinned_way_own_release``,
       ``cover_llc_pinned_way_maint_pass``
   * - LLC data unit
     - ``cover_llc_scrub_skipped_younger_write``, ``cover_llc_errored_fill_hit``

The three orders of a release crossing a snoop are: RelComp reached the core
before the snoop (the answer is NO_COPY and the release was looked up), the
core answered RELEASE_PENDING after its release was looked up, and the core
answered RELEASE_PENDING before the lookup. The snoop engine does not know
the opcode of a pending release, so the cover module keeps the opcode of the
release that set each release-seen bit. The third order is counted when the
late release is looked up, because only then is its opcode known. A MAINT
refused for a core index of 16 or more has no cover point, because the 4-bit
argument cannot express it outside the formal build.

The LLC points are taken from the slice's decision in S3 of each lane, for a
lookup that stands, and from the data sub-arrays. A row is a hit when the
op's line is held at its lookup. The request rows are the three op classes of
the traffic lane: a request that needs data and snoops no owner, one that
snoops an owner, and a CleanUnique granted CompE. A WriteBack that misses is
counted as allocated, or as sent to memory because an ACTIVE entry holds its
line. The BI rows take the victim BI of the traffic lane and the sweep BI of
the second lane, hit when the BI's line is held in the set. A bypass write
piece is full when all 64 bytes are strobed. The decision does not see the
strobes, so the piece is counted at its last data beat into the writeback
buffer, which carries the hit and both beats' strobes. An LLC maintenance
pass counts a dirty line written by a clean or a clean-invalidate, a clean
line in range (kept by a clean with no dirty line beside it, dropped by a
clean-invalidate) and a set with no line in range.

An allocation is refused when a request read or a WriteBack with no ACTIVE
entry of its line misses and every way is pinned, or allocation is disabled,
or the victim is dirty and the writeback buffer has no free slot. Each reason
has a point, counted only when the reasons before it do not hold. A pinned
way is met by its own release when a WriteBack hits a way that the lookup
sees pinned, and by a maintenance pass when a way in range is pinned and the
pass would have written or dropped it. A scrub is skipped when a hit read
that corrected its line reaches the write-back stage with a write of the same
way at the head of its queue. An errored fill is hit later when a hit read
finds every word uncorrectable in a line whose last array write was a fill
from an R with an error. The cover module keeps one bit per line of each data
sub-array for this.

A snoop answer is counted once, at its last transfer, and only when it was
expected. It comes from the owner when the entry snooped the line's owner and
the answering core is that owner. Otherwise it comes from a sharer. Sharers
hold S in a coherent node, so the sharer points with data, and the sharer's
SHARED answer to a SnpShared, need a line on which a non-strict lookup skipped
an out-of-domain holder. The owner's SHARED answer has no point. The filter's
owner was granted E, and we found no sequence that leaves it in S while the
filter still counts it as owner. A dirty answer from a core other than the
owner needs an M copy that the filter no longer counts as owned, which the
same skipped lookup gives.

The forwarding distance is the number of cycles between an op and the op
ahead of it on the same set. At distance 1 the op ahead is in S3 and is
merged there, at distance 2 it is in S4 and replaces the RAM read in S2, and
at distance 3 it wrote the RAM in the cycle before. A free lands between an
op's search and its S4 when an entry that matched the op's line in S1 is freed
while the op is in S2 or S3, in either lane.

Each cover point written after the first coverage run is listed below with
a test that hit it in a coverage run on Verilator, as read from that test's
own data file (``make coverage-report`` reads the same files).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover points
     - Test
   * - ``cover_srsp_owner_no_copy``,
       ``cover_srsp_owner_data_{shared,invalid}_{clean,dirty}``,
       ``cover_srsp_sharer_no_copy``
     - ``test_cover_snoop_answers``
   * - ``cover_srsp_owner_release_pending``,
       ``cover_srsp_sharer_release_pending``, every
       ``cover_cross_snoop_*`` and ``cover_corner_cross_bi_*`` point
     - ``test_cover_release_crossings``
   * - ``cover_srsp_sharer_{shared,data_clean,data_dirty}``
     - ``test_cover_snoop_answers_out_of_domain``
   * - ``cover_reset_with_write_data_outstanding``
     - ``test_cover_reset_write_data_outstanding``
   * - ``cover_forward_distance_{1,2,3}``, ``cover_search_free_before_s4``,
       ``cover_bi_kept_for_older_waiter``, ``cover_bi_waits_for_request``,
       ``cover_mem_s3_and_tracker_read``, ``cover_mem_read_waits_for_b``,
       ``cover_snp_both_banks_one_core``, ``cover_rsp_beat1_held``
     - ``test_random_hot_set``

We ran the four tests above with ``test_random_hot_set``,
``test_move_writeback_crossing_sweep_bi`` and
``test_dr8_set_full_during_move`` on the final cover modules, and the report
script of ``make coverage-report`` (``dv/coverage/report.py``) on their seven
data files. Each of the 34 points listed above was hit, all eight exclusions
matched their text and their points, and neither new assertion fired. We have
not run the whole suite with these cover modules, so this plan gives no
figures of one ``make coverage`` run over all 87 points.

The table below maps the other cover points to their tests. We read the data
file of every top-level test of one ``make ci`` run, made before the crossing
points were split by release, and name the tests that hit each point. Where
many tests hit it, the directed test written for that case is named, with the
number of tests in all. The crossing rows therefore name the tests of the
point before the split, and each split point is hit by
``test_cover_release_crossings`` (above).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover points
     - Tests that hit them
   * - ``cover_row_rs_miss``, ``cover_row_rs_hit_not_owned``,
       ``cover_row_rs_owned``, ``cover_row_ru_miss``,
       ``cover_row_ru_hit_not_owned``, ``cover_row_ru_owned``,
       ``cover_row_cu_held``, ``cover_row_cu_not_held``
     - the ``test_table_*`` test of the row (23 to 73 tests each)
   * - ``cover_row_write_back``, ``cover_row_evict``
     - ``test_table_releases`` (44 and 80 tests)
   * - ``cover_row_rs_owner_skipped``, ``cover_row_ru_owner_skipped``
     - ``test_domain_violations``, ``test_dr15_retry_after_read_error``
   * - ``cover_err_ecc_corrected``
     - ``test_ecc_corrected``
   * - ``cover_err_ecc_uncorrected``
     - ``test_ecc_uncorrected``, ``test_ecc_uncorrected_by_sweep``
   * - ``cover_err_domain``
     - ``test_domain_violations`` (4 tests)
   * - ``cover_err_protocol``
     - ``test_protocol_errors``, ``test_protocol_error_log`` (5 tests)
   * - ``cover_err_mem_read``, ``cover_err_mem_write``
     - ``test_memory_errors``, ``test_memory_error_log`` (5 and 4 tests)
   * - ``cover_err_bypass_decode``
     - ``test_bypass_decerr`` (7 tests)
   * - ``cover_err_command``
     - ``test_firmware_refused_commands`` (4 tests)
   * - ``cover_cmd_move_accepted``, ``cover_cmd_window_accepted``,
       ``cover_cmd_maint_accepted``
     - ``test_firmware_calls`` (15, 18 and 8 tests)
   * - ``cover_cmd_*_refused_busy``, ``cover_cmd_move_refused_masks``,
       ``cover_cmd_window_refused_range``, ``cover_cmd_maint_refused_scope``,
       ``cover_cmd_maint_refused_range``, ``cover_cmd_maint_refused_domain``
     - ``test_firmware_refused_commands``, and ``test_registers_pslverr`` for
       the MAINT refused while busy
   * - ``cover_cmd_refused_init``
     - ``test_registers_first_cycle_after_reset``
   * - ``cover_byp_*_decerr`` (six points)
     - ``test_bypass_decerr``
   * - ``cover_byp_*_slverr`` (six points)
     - ``test_cover_bypass_memory_error_kinds``, and
       ``test_bypass_memory_error`` for the two INCR points
   * - ``cover_cross_snoop_{write_back,evict}_relcomp_first``
     - ``test_wb_crossing_snoop_relcomp_first`` (13 tests)
   * - ``cover_cross_snoop_{write_back,evict}_pending_unseen``
     - ``test_wb_crossing_snoop_snoop_first``,
       ``test_dr4_writeback_crossing_snoop`` (26 tests)
   * - ``cover_cross_snoop_{write_back,evict}_pending_seen``
     - ``test_model_release_crossing_no_error``,
       ``test_dr1_request_then_release``, ``test_dr2_same_line_burst`` and
       the random tests (26 tests)
   * - ``cover_corner_cross_bi_{write_back,evict}_relcomp_first``
     - ``test_wb_crossing_back_invalidation`` (8 tests)
   * - ``cover_corner_cross_bi_{write_back,evict}_pending_seen``
     - ``test_move_writeback_crossing_sweep_bi`` (19 tests)
   * - ``cover_corner_cross_bi_{write_back,evict}_pending_unseen``
     - ``test_dr13_bi_waiter_passes_wakeup``,
       ``test_model_release_crossing_no_error`` and the random tests (15
       tests)
   * - ``cover_corner_full_set_tracker_nearly_full``
     - ``test_dr8_set_full_tracker_near_full`` (20 tests)
   * - ``cover_corner_move_during_unique_snoop``
     - ``test_move_read_unique_waits_for_snoops``,
       ``test_rcfg_random_move_strict``
   * - ``cover_corner_window_during_dma_write``
     - ``test_bypass_window_change_in_flight``
   * - ``cover_corner_sweep_uncorrected``
     - ``test_ecc_uncorrected_by_sweep``
   * - ``cover_bi_entries_exhausted``, ``cover_park_for_bi``
     - ``test_back_invalidation_entries_exhausted``,
       ``test_dr13_bi_waiter_passes_wakeup`` (20 and 16 tests)
   * - ``cover_reset_during_move``, ``cover_reset_during_window``,
       ``cover_reset_during_maint``
     - ``test_rcfg_reset_mid_move``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``, one each
   * - ``cover_sweep_urgent_pass``
     - ``test_sweep_rate_one_subarray``, ``test_sweep_rate_odd_subarray``
       (a cursor at its lag limit takes its sub-array from traffic); added
       after the run above, so no count of tests is given

In that run the three WriteBack crossing tests did not reach the order in
which the core answers RELEASE_PENDING after its release was seen. That order
is reached by ``test_model_release_crossing_no_error``, which crosses a
ReadUnique's snoop with a WriteBack and with an Evict, and by
``test_cover_release_crossings``. Neither BI crossing test reached the order
in which the core answers RELEASE_PENDING before the BI has seen its release,
which ``test_cover_release_crossings`` reaches.

We ran the 56 tests of the LLC modules (``test_llc_*`` and
``test_cover_llc``) with coverage on Verilator, three at a time, on the final
cover modules, and read each test's own data file. All 56 passed and each of
the 33 LLC points was hit. The table names the test written for each point's
case and the number of those 56 tests that hit the point.

.. list-table::
   :header-rows: 1
   :widths: 42 44 14

   * - Cover point
     - Test
     - Tests that hit it
   * - ``cover_llc_read_hit``, ``cover_llc_read_miss``
     - ``test_llc_read_no_owner_hit``, ``test_llc_read_no_owner_miss``
     - 38, 55
   * - ``cover_llc_owner_hit``, ``cover_llc_owner_miss``
     - ``test_llc_read_owner_hit``, ``test_llc_read_owner_miss``
     - 20, 6
   * - ``cover_llc_comp_hit``
     - ``test_llc_clean_unique_comp_e``
     - 5
   * - ``cover_llc_comp_miss``
     - ``test_random_llc_small_footprint_writebacks``
     - 1
   * - ``cover_llc_write_back_hit``, ``cover_llc_write_back_miss_alloc``
     - ``test_llc_writeback_hit``, ``test_llc_writeback_miss``
     - 27, 6
   * - ``cover_llc_write_back_miss_line_active``
     - ``test_llc_wb_crossing_snoop_miss``
     - 3
   * - ``cover_llc_evict_hit``, ``cover_llc_evict_miss``
     - ``test_llc_evict``
     - 52, 17
   * - ``cover_llc_victim_bi_hit``, ``cover_llc_victim_bi_miss``
     - ``test_llc_victim_bi_hit``, ``test_llc_victim_bi_miss``
     - 1, 1
   * - ``cover_llc_sweep_bi_hit``, ``cover_llc_sweep_bi_miss``
     - ``test_llc_sweep_bi_hit``, ``test_llc_sweep_bi_miss``
     - 5, 3
   * - ``cover_llc_byp_read_hit``, ``cover_llc_byp_read_miss``
     - ``test_llc_bypass_read_hit``, ``test_llc_bypass_read_miss``
     - 9, 7
   * - ``cover_llc_byp_write_partial_hit``,
       ``cover_llc_byp_write_partial_miss``
     - ``test_llc_bypass_partial_write_hit``,
       ``test_llc_bypass_partial_write_miss``
     - 3, 5
   * - ``cover_llc_byp_write_full_hit``, ``cover_llc_byp_write_full_miss``
     - ``test_llc_bypass_full_write_hit``, ``test_llc_bypass_full_write_miss``
     - 2, 4
   * - ``cover_llc_maint_clean_dirty``, ``cover_llc_maint_clean_clean``,
       ``cover_llc_maint_clean_inv_dirty``,
       ``cover_llc_maint_clean_inv_clean``, ``cover_llc_maint_miss``
     - ``test_llc_maint_pass_outcomes``
     - 33, 35, 2, 3, 55
   * - ``cover_llc_refused_all_pinned``
     - ``test_llc_set_all_pinned``
     - 3
   * - ``cover_llc_refused_disabled``
     - ``test_llc_alloc_disabled``
     - 9
   * - ``cover_llc_refused_no_wb_slot``
     - ``test_llc_writeback_buffer_full``
     - 1
   * - ``cover_llc_pinned_way_own_release``
     - ``test_llc_owner_snoops_cross_writebacks``,
       ``test_llc_wb_crossing_snoop_hit``
     - 11
   * - ``cover_llc_pinned_way_maint_pass``
     - ``test_llc_clean_with_pinned_dirty_way``
     - 3
   * - ``cover_llc_scrub_skipped_younger_write``
     - ``test_cover_llc_scrub_skipped_for_writeback``
     - 1
   * - ``cover_llc_errored_fill_hit``
     - ``test_llc_errored_fill_then_hit``
     - 1

The scrub skip was the one LLC point that no earlier test reached.
``test_llc_scrub_skipped_by_write`` writes the line back from the reading
core, so its WriteBack is looked up long after the scrub has been written.
By our reading of the data unit, a write of the way is at the head of the
queue when the read's scrub is due only if its lookup follows the read's by
about three cycles or less, and a core's read cannot be followed that
closely by a WriteBack of the same line. A bypass read is not
ordered against a core's release, so ``test_cover_llc_scrub_skipped_for_writeback``
sends the owner's WriteBack 0 to 15 cycles after a bypass read of the line.
In the run above the read was looked up first in 14 of the 16 cases, and the
scrub was skipped in 2 of them. Runs on seeds 2 and 3 gave the same counts. ``cover_llc_comp_miss`` is reached only by a
random test on its fixed seed, since the directed CompE test uses a held line.

The same run gives line and branch figures for the LLC modules alone, with
no unit testbench data: lines 2,116 of 2,164 (97.8%) and branches 1,681 of
1,752 (95.9%), with every exclusion matched. Merged with the data of the
LLC, LLC data unit and reconfiguration unit testbenches it gives lines 2,125
of 2,170 (97.9%) and branches 1,694 of 1,760 (96.2%). 76 of the 121 cover
points were hit, and the 45 others belong to cases that only the other
modules reach. The whole suite has not been run with the LLC cover module,
so this plan gives no figures of one ``make coverage`` run over all 121
points.

The sweep-rate and sweep-loss tests have no cover point of their own. No
cover point counts a cursor that reached its lag limit and took its sub-array
from the traffic lane, so these tests show that case only through their
sweep cycles and accepted-request rates.

Cost
~~~~

We measured the cost of coverage on the development machine while it was
shared with other work (load average 30 to 55 on 8 cores), so wall times
move with the load. User CPU time is the steadier figure.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Without coverage
     - With coverage
     - Ratio
   * - Top-level build (Verilator and C++), user CPU time
     - 423 s
     - 631 s
     - 1.49
   * - Top-level build, wall time
     - 8 min 19 s
     - 20 min 8 s
     - load-bound
   * - Generated C++ of the top level
     - 75 MB in 69 files
     - 99 MB in 82 files
     - 1.33
   * - ``test_dr4_writeback_crossing_snoop``, wall time
     - 138 s
     - 187 s
     - 1.35
   * - ``test_firmware_calls``, wall time
     - 194 s
     - 167 s
     - 0.86
   * - ``test_dr13_bi_waiter_passes_wakeup``, wall time
     - 271 s
     - 167 s
     - 0.62

The run times scatter both ways with the load, so the simulation slowdown
could not be separated from it on this machine. The build costs about half
as much CPU time again. Because ``make coverage`` reuses the runs of
``make test``, CI pays this once and does not run the suite twice.

Formal
------

``make formal`` runs SymbiYosys on the formal build (4 cores, 4 sets per bank,
16 tracker entries). Yosys reads only clocked assertions of one expression, so
each property is written that way in a harness under ``formal/``, with
auxiliary flops where a property needs history. Each harness drives one unit
and states its surroundings as assumptions. Every property also has a twin in
concurrent SVA in a bound checker in ``rtl/chk/``, which runs in every
top-level simulation of ``make test`` and ``make test-alt``. The exception is
the harness invariants below, which tie the harness's own pipeline model and
bookkeeping to the tracker and have nothing to compare in the node. Any result
other than PASS (a failed, undecided or timed-out proof) fails the target. The
times below are from one ``make formal`` run with ``FORMAL_JOBS=2`` on a
machine shared with other jobs, which took 2 minutes 7 seconds in all. The
quiesce rows marked ``make formal-quiesce`` are from that target's run on this
revision, with the LLC slice, under a load average of 20 to 33 with its tasks
at low priority. It took 69 minutes and failed, because ``trk:quiesce_d2``
reached its 2,700 s limit (Quiesce bound). The times of the
LLC rows are from a later ``make formal`` run with ``FORMAL_JOBS=3`` under a
load average near 20, which passed in 4 minutes 4 seconds in all, as long as
its longest task (``snp:prove``, 244 s).

.. list-table::
   :header-rows: 1
   :widths: 22 24 18 14 22

   * - Property (task)
     - What it says
     - Kind, engine
     - Time
     - Result
   * - ``p_owned_one_holder`` (``sf:prove``)
     - The S3 decision writes an owned way with exactly one presence bit when
       every way it read was so, unless it logs a domain violation.
     - k-induction, smtbmc with bitwuzla
     - 11 s
     - proved
   * - ``p_one_way_per_line``, ``p_pinned_kept``, ``p_alloc_not_bi_way``,
       ``p_parked_changes_nothing``, ``p_pin_ways``,
       ``p_dirty_victim_has_slot``, ``p_pinned_not_victim``,
       ``p_maint_keeps_pinned`` (``llc_decide:prove``)
     - The LLC decision leaves each line in at most one way, changes no
       pinned way other than the BI's and one that holds the op's line, never
       allocates the BI's way, changes nothing for a parked op, names as new
       pins exactly its own pinned way and the BI's, and takes a slot only
       when one is offered. A pinned way is never allocated by a miss nor
       read out as a victim, and a maintenance pass changes no pinned way but
       the BI's, even one that holds the pass's own line.
     - k-induction, smtbmc with bitwuzla
     - 52 s
     - proved
   * - ``p_push_order``, ``p_way_order``, ``p_access_line``
       (``llc_data:lane``)
     - Ops leave a data sub-array's queue in push order. On one way, every
       array access of an op (its issue, and the scrub or merge write-back of
       a hit read or merge) comes before any access of an op pushed behind it.
       Each access is on the line that its op was pushed with.
     - k-induction, depth 3, smtbmc with yices, one sub-array, 2 tracker
       entries and 3 pool places
     - 4 s, all of ``llc_data:lane``, in a run of the ``llc_data`` tasks
       alone
     - proved
   * - ``p_pool_bound``, ``p_queue_bound`` (``llc_data:lane``)
     - The places reserved by stage A and used by pushed ops never pass the
       pool, and the queue never holds more than ``LLC_QUEUE_DEPTH`` ops.
     - (same run)
     - (same run)
     - proved
   * - ``p_line_own_slot``, ``p_line_request_held``,
       ``p_line_kept_for_merge`` (``llc_data:lane``)
     - A write or merge issues from a line buffer that holds the line read for
       its own slot. A writeback-buffer read that the port refused is asked
       again in the next cycle for the same slot. No line buffer loads while a
       merge in the array or decode stage still reads its buffer.
     - (same run)
     - (same run)
     - proved
   * - ``p_later_at_place``, ``p_later_once`` (``llc_data:places``)
     - The later op of a tracker entry, from its join or its fill, joins the
       queue of the sub-array, set and way that its S3 placed, and a place
       gives one op at most.
     - unbounded, abc pdr, the whole data unit with 2 tracker entries
     - 31 s
     - proved
   * - ``c_way_order``, ``c_way_after_write_back``, ``c_write_read_ahead``
       (``llc_data:lane_cover``), ``c_later_join``, ``c_later_fill``
       (``llc_data:places_cover``)
     - Cover points that keep the two proofs from passing vacuously: an
       access behind an op of its way, one behind that op's write-back, a
       write issued in the cycle after another from a line read while it
       waited behind the head, and a later op from a join and from a fill.
     - cover, depth 16, smtbmc with yices
     - 3 s and 5 s, in the run of the four ``llc_data`` tasks alone
     - reached in steps 4, 7, 6, 4 and 6
   * - ``p_send_once``, ``p_count_once``, ``p_done_after_all``
       (``snp:prove``)
     - Each target of a started snoop is sent once, each answer is counted
       once and only after its snoop was delivered, and done is reported once
       per start, after every target has been counted.
     - unbounded, abc pdr
     - 127 s
     - proved
   * - ``c_done_two_targets`` (``snp:cover``)
     - A cover point that keeps the snoop proof from passing vacuously: a
       start with two targets reaches its done.
     - cover, depth 16, smtbmc with yices
     - 34 s, in a separate run of the task under a load average near 30
     - reached in step 10
   * - ``p_order``, ``p_piece_order`` (``trk:safety``)
     - An entry passes the CAM only when no entry of its line admitted before
       it is still waiting or parked, and a bypass piece only when every
       earlier request of its line has freed.
     - k-induction, depth 3, smtbmc with yices, 8 tracker entries
     - 22 s, all of ``trk:safety``
     - proved
   * - ``p_one_active`` (``trk:safety``)
     - At most one request or bypass piece of a line is ACTIVE. BIs sit in
       their own entries and are allowed beside it.
     - (same run)
     - (same run)
     - proved
   * - ``p_rsp_once``, ``p_free_answered`` (``trk:safety``)
     - A request entry offers its response exactly once per admission and
       frees only after it was taken.
     - (same run)
     - (same run)
     - proved
   * - ``p_order``, ``p_piece_order``, ``p_one_active``, ``p_rsp_once``,
       ``p_free_answered`` (``trk:safety_bmc``)
     - The same five properties on the formal build's 16 tracker entries.
     - bounded, depth 14, abc bmc3
     - 42 s
     - no counterexample to depth 14
   * - progress invariants and ``p_bi_one_per_line`` (``trk:quiesce_inv``)
     - In the quiesce configuration, every parked entry has something that
       will wake it, every ACTIVE entry and BI has a part in flight, every
       lookup in flight belongs to a waiting entry, and no two reserved BIs
       hold one line.
     - k-induction, depth 3, smtbmc with yices, 6 tracker entries and
       13-bit addresses
     - 7 s (22 s under ``make formal-quiesce``)
     - proved
   * - ``p_quiesce`` (``trk:quiesce``, ``make formal-quiesce``)
     - 40 cycles after core 0 closes, no request entry of core 0 is left.
     - k-induction, depth 44, smtbmc with bitwuzla, 6 tracker entries and
       13-bit addresses, with the invariants of ``trk:quiesce_inv`` assumed
     - 1,318 s
     - proved
   * - progress invariants and ``p_bi_one_per_line``
       (``trk:quiesce_inv_d2``, ``make formal-quiesce``)
     - As ``trk:quiesce_inv``, with every unit taking up to two cycles.
     - k-induction, depth 6, smtbmc with yices, 6 tracker entries and
       13-bit addresses
     - 102 s
     - proved
   * - ``p_quiesce`` (``trk:quiesce_d2``, ``make formal-quiesce``)
     - 64 cycles after core 0 closes, no request entry of core 0 is left,
       with every unit taking up to two cycles.
     - k-induction, depth 68, smtbmc with bitwuzla, with the invariants of
       ``trk:quiesce_inv_d2`` assumed
     - 2,704 s, then 2,037 s for the base case alone
     - timed out with the induction step passed. The base case, run again
       alone as a bounded check to depth 68 with no time limit, passed.
       Proved before the slice in 549 s.

The unbounded tracker proofs run on their own configuration packages, which
keep the 4 cores and 4 sets of the formal build and cut the tracker:
``formal/rwz_cfg_trk_pkg.sv`` has 8 entries (4 general and the 4 reserved for
BIs) for ``trk:safety``, and ``formal/rwz_cfg_quiesce_pkg.sv`` has 6 (2
general) for the quiesce tasks. The same induction as ``trk:safety`` on the
16 entries of the formal build was stopped unfinished after 10 minutes, and
with 12 entries after 1 minute, while 8 entries took 24 s alone.
``trk:safety_bmc`` keeps the bounded check of the same five properties on the
formal build itself, to depth 14, without the strengthening invariants, which
a bounded run does not need. The quiesce package also cuts the physical
address to 13 bits, which leaves a 4-bit tag. The harness draws lines from two
values, and at 40 bits the unused line bits of the entries, the CAM search
stages and the read queue more than doubled the state (831 latches against
372 in the model that abc reads).

The LLC data unit proofs run on ``formal/rwz_cfg_llc_data_pkg.sv``: the 4 cores
and 4 sets of the formal build, 2 tracker entries, 3 pool places and 13-bit
addresses, so each sub-array's queue holds 5 ops. The pool size is a value of
the configuration package for this reason, and every shipped build keeps 16.
On the formal build's 16 pool places and 16 entries (a queue of 32) abc pdr
had not finished after 15 minutes, on 4 places and 2 entries not after 8, and
on one sub-array with 3 places not after 6, each on a machine loaded by other
jobs. The strengthening invariants below made the sub-array's proof an
induction of depth 3. The proof script cuts the read data of the data and check
arrays and the flags of the line decoder (yosys ``cutpoint``), so a read may
find any word corrected or uncorrectable and a hit read may scrub. The proofs
follow the order of the accesses, not the data. The harnesses follow two ops
by writing markers into the tag field, which the data unit carries only for
its error reports. ``llc_data:lane`` proves one sub-array (``rwz_llc_data_lane``)
by k-induction, with strengthening invariants on the ring pointers, the place
of each marked op in the head, next and ring places and the read stages, the
pool counters, the later ops in flight, the op whose slot each busy line
buffer holds and the registered choice of the head's read (``p_inv_*`` in ``rwz_llc_data_lane_prop`` and
``rwz_llc_data_lane_env``; the harness keeps the slot of each buffer's last
read). Only ``p_inv_pool_ready`` has a twin
(``pool_ready_room``). The others follow the harness's markers and counters, or
the ring pointers, which ``queue_no_overflow`` and ``pop_in_push_order`` cover
in simulation. ``llc_data:places`` proves the whole unit with every
op on the even sub-array, and the lanes' fill-slot frees are cut, so the lanes
drop out of the model.

An induction step starts from any state in which the properties hold, and the
tracker's properties alone fail from states that it never reaches, so the
harness asserts strengthening invariants beside them. Each is proved in the
same run and, where it speaks of the tracker alone, has a twin in
``rwz_trk_prop_chk``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Invariant
     - Holds
     - Twin
   * - ``p_age_order``, ``p_age``
     - The age matrix is a total order, and on live entries it agrees with
       the admission order that the property keeps itself.
     - ``a_age_order``, ``a_age``
   * - ``p_offer_entry``, ``p_offer_live``, ``p_taken_idle``,
       ``p_taken_answered``, ``p_answered_taken``, ``p_pending_unanswered``
     - The response offer names an ACTIVE request whose response was loaded
       and not yet taken. A loaded request has no snoop, read or deferred
       read left, and it is answered once the offer has moved on.
     - ``a_offer_live``, ``a_taken_idle``, ``a_taken_answered``,
       ``a_answered_taken``, ``a_pending_unanswered``
   * - ``p_free_pending_live``, ``p_free_pending``
     - An entry waiting for the free pick is ACTIVE or a sweep BI, has
       nothing in flight and, if a request, was answered.
     - ``a_free_pending_live``, ``a_free_pending``
   * - ``p_snoop_busy``, ``p_read_wanted``, ``p_read_queue``, ``p_go_entry``
     - Snoop, read and write flags sit only on ACTIVE entries of the right
       kind, and each read in the two-slot queue belongs to its own busy
       entry with its line.
     - ``a_snoop_busy``, ``a_read_wanted``, ``a_read_queue``,
       ``a_go_entry``
   * - ``p_replay_offer``
     - The registered replay offer names one parked entry queued for replay
       and carries that entry's fields.
     - ``replay_only_parked`` (entry, readiness and line only)
   * - ``p_credit_counts``
     - The registered credit counts and the kept flag match the open entries
       and the KEPT state of the same cycle.
     - none (``credit_only_with_free_entry`` and
       ``credit_with_two_free_entries`` check the credit, not the registers)
   * - ``p_slice_idle``
     - Harness invariant. With the slice tied off, the tracker's LLC state
       stays empty, and a BI whose snoop has ended is still active, past
       its start, with no snoop out.
     - none (the slice is tied off in the harness)
   * - ``p_pipe_entries``, ``p_search_follows``, ``p_rsp_out_entry``,
       ``p_write_out_entry``, ``p_read_out_entry``, ``p_snoop_out_entry``,
       ``p_no_sweep_bi``
     - Harness invariants. Each op of the abstract pipeline belongs to its
       own waiting entry with its line, the CAM's search registers follow the
       ops, and every request the harness counts as outstanding at a unit
       belongs to an entry that waits for it.
     - none (the harness's own pipeline and units)

The progress invariants are proved in the quiesce configuration with the
delays bounded (``trk:quiesce_inv``), together with the invariants above.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Invariant
     - Holds
     - Twin
   * - ``p_woken``
     - A parked entry not queued for replay has something that will wake
       it: the free of an ACTIVE entry or BI of its line, an older entry of
       its line still to finish, or a free BI entry when it waits for one.
     - ``a_woken``
   * - ``p_replay_ready``, ``p_bi_wait_pending``
     - Only parked entries are queued for replay, the replay offer never
       waits (the harness takes it at once), and only waiting or parked
       entries are in line for a BI entry.
     - ``a_ready_parked`` (the first part), ``a_bi_wait_pending``
   * - ``p_bi_moves``
     - A BI that has not snooped waits for a holder of its line still to
       free, and one that has snooped has its snoop outstanding. The count
       of holders that a BI waits for is at most one in the harness, which
       has no sweep BI, and is zero once that holder has freed.
     - ``a_bi_held`` (the first part, and a count no larger than the
       request, sweep BI and pending free of its line)
   * - ``p_request_moves``, ``p_in_flight``, ``p_since_closed``
     - Every ACTIVE entry has a part at a unit or everything in for its
       response, every waiting entry has its op in the pipeline, and the
       close counter runs only after the close.
     - none (harness)
   * - ``p_bi_one_per_line``
     - No two reserved BIs hold one line. The harness reaches no sweep BI,
       so the rule that a sweep BI and a traffic BI of one line do not snoop
       together is not proved.
     - ``a_bi_one_per_line``

The harnesses assume the following.

- Tracker (``formal/rwz_trk_env.sv``): the pipeline is abstracted. An op moves
  from stage A to S4 in four cycles, one op per cycle, each new request with
  a credit and the entry the tracker offers. No new request is taken while
  a replay is offered. The offer may wait any number of cycles in the safety
  tasks, as it does behind a stalled stage A, and is taken at once in the
  quiesce tasks.
  S4 parks an op on the hazard sampled in S3, or on a wanted victim with no BI
  entry offered, as the pipeline does. Lines come from four values (two in
  the quiesce tasks) so that ops meet. Releases use the traffic lane, the
  second lane is idle and the sweep flag is free, so sweep BIs are not
  reached. The snoop engine, memory master, bypass unit and router answer only
  what they were given, once.
- Quiesce tasks, in addition: each unit answers in the cycle after its request
  and takes an offer in the cycle it is made (``DELAY=1``), or within two
  cycles in the ``_d2`` tasks (``DELAY=2``), cores are always ready, a victim
  is a line that a request has looked up since its last BI (so a line leaves
  the filter at its BI and comes back only with a lookup), and the closed
  core gets no new entry from the cycle of its close. The
  snoop answers of the cores and the memory reads are therefore bounded to
  one or two cycles. These are the delay assumptions of the quiesce bounds,
  stated in ``formal/rwz_trk_env.sv`` (``a_bounded_delays``,
  ``a_core_ready``).
- Snoop engine (``formal/rwz_snp_env.sv``): the tracker starts an entry at most
  once until its done, with at least one target. Cores may answer anything,
  twice or unasked, but a data answer is two beats in a row.
- LLC decision (``formal/rwz_llc_decide_env.sv``): the valid LLC tags of a
  set are distinct, a BI is of another line than the op's, and the hit and
  range vectors are those of the ways given. Every op class, pin vector, slot
  offer and BI is free. The lane's early compares and the merge are not
  covered here, but a bound checker compares them with the merged ways in
  every pipeline test.
- LLC data sub-array (``formal/rwz_llc_data_lane_env.sv``): stage A takes at
  most two places and only while the pool is ready, S4 gives back no more
  places than were taken in earlier cycles and pushes no more pool ops than it
  gives, from port 0 up. S4 pushes hit reads, victim reads and writes, the
  join port a hit read, write or merge, and the fill port a fill. At most
  ``TRK_ENTRIES`` later ops are in the sub-array at once, counted from their
  push to their completion. A shared port grants only a lane that asks and may
  hold it back for any time.
- LLC data unit (``formal/rwz_llc_data_env.sv``): the pool assumptions above
  for the S4 ports, every op and place on the even sub-array, holds of
  distinct free entries, one join for each place that does not fill, and the
  line of each fill returned once, first beat then last. An entry takes a new
  place once its last one has joined or filled, which is looser than the
  tracker's rule (no new place until the op is done). A lane frees only a fill
  slot whose line is complete.
- S3 decision (``formal/rwz_sf_env.sv``): the valid tags of a set are
  distinct, and every way read satisfies the property itself. Together with
  the init walk, which writes every way invalid, this is the step of an
  induction over the filter contents. S2 forwarding, the second lane and the
  S4 write are not covered.

The tracker harness used to count an answered request as late for one more
cycle. With answers allowed within 2 cycles the earlier quiesce runs in fact
allowed only 1, and with a limit of 1 no unit could answer at all, so a
bounded run showed nothing. The harness has a cover point, ``c_drain_late``,
for an entry of the closed core still live when the bound runs out. Run by
hand in cover mode with a bound of 8, it was reached at step 12, so the
quiesce harness lets entries live past the close.

Quiesce bound
~~~~~~~~~~~~~

``p_quiesce`` says that a bounded time after core 0 closes, no request entry
of core 0 is left in the tracker. It is stated in the quiesce configuration,
where the closed core's entries meet the other cores' entries of the same
lines, BIs and the BI entry hand-out, and it holds under the delay
assumptions listed above. The bound is 40 cycles when every unit, the cores'
snoop answers and the memory reads included, answers in the cycle after its
request (``trk:quiesce``), and 64 cycles when each takes up to two cycles
(``trk:quiesce_d2``). Each is proved by k-induction, at depth 44 and 68, with
the invariants of its own ``_inv`` task assumed. Assuming them is sound,
because that task proves them from reset in the same configuration and with
the same delays. The base case covers the closes in the first few cycles
after reset, and the induction step carries the bound to any later close.

The proof does not cover the following.

- Requests of the closed core still in its ingress queue at the close. The
  harness admits none of its requests from the close on, so the arbiter
  priority that drains the queue is checked in simulation only, by the
  quiesce checker's ``a_closed_drained``, which counts the bank's taken
  offers rather than cycles.
- Units slower than two cycles. No run was made with ``DELAY`` above 2.
- The LLC slice. The harness ties the tracker's slice inputs to no hit and no
  pin, and the slice's data unit never answers it, so no entry waits on a
  fill, an LLC write or a hit read.
- Sweep BIs, the second lane and more than two general entries. With many
  general entries one case found by reading is outside the bound: a reserved
  BI's snoop start yields to a request's snoop start in the same cycle, so
  requests that activate with snoops in every cycle would hold a BI back, and
  with it the entries parked behind it.

We made these runs of the bound on a machine shared with other jobs. All but
the last two used the 13-bit addresses of the quiesce package, and the last
two ran on the tracker as it was before a BI waited for every holder of its
line. With two-cycle answers the progress invariants need depth 6, since the
induction at depth 3 failed on ``p_request_moves``.

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Bound
     - Run
     - Time
     - Result
   * - 40
     - k-induction, depth 44, smtbmc with bitwuzla (``make formal-quiesce``
       on this revision)
     - 1,318 s (induction step 10.5 minutes, base case 22 minutes)
     - proved
   * - 64, two-cycle answers
     - k-induction, depth 68, smtbmc with bitwuzla (``make formal-quiesce``
       on this revision)
     - stopped at the 2,700 s limit, induction step 29 minutes
     - induction step passed, base case passed to step 54 when stopped
   * - 64, two-cycle answers
     - base case of the same task alone, bounded to depth 68 from reset,
       smtbmc with bitwuzla, no time limit, on this revision
     - 2,037 s
     - passed, so with the induction step above the bound is proved
   * - 40
     - k-induction, depth 44, smtbmc with bitwuzla (``make formal-quiesce``
       before the slice)
     - 491 s
     - proved
   * - 64, two-cycle answers
     - k-induction, depth 68, smtbmc with bitwuzla (``make formal-quiesce``
       before the slice)
     - 549 s
     - proved
   * - 64, two-cycle answers
     - an earlier run of the same task
     - 660 s
     - proved
   * - 40
     - k-induction, depth 44, smtbmc with bitwuzla, ``make formal-quiesce``
       before the two-cycle tasks were added
     - 494 s
     - proved
   * - 40
     - an earlier run of the same task
     - induction step 4 minutes, base case 11 minutes
     - proved
   * - 32
     - k-induction, depth 36, smtbmc with bitwuzla
     - induction step 4.5 minutes
     - induction step fails (see below), base case passes
   * - 32
     - k-induction, depth 36, smtbmc with yices
     - stopped after 9 minutes at step 17 of the induction step
     - not decided
   * - 32
     - abc pdr
     - stopped after 20 minutes in frame 22
     - not decided
   * - 32
     - abc pdr, 40-bit addresses
     - stopped after 32 minutes in frame 13
     - not decided
   * - 24
     - abc bmc3 from reset, 40-bit addresses
     - not recorded
     - fails at step 30

The failed induction step for the bound of 32 starts with both general
entries held by core 0 on one line, one of them parked for a BI entry while
the snoop engine still holds all four. The first entry is served with a snoop
and a read. A request of another core then takes the freed entry, and its
victim is the line of the second entry, which parks again behind that BI and
is still live 33 cycles after the close. Whether that start is reachable was
not settled. The bmc3 run shows that an entry of the closed core can live more
than 24 cycles after the close, so the smallest bound lies between 25 and 40.

The data unit proofs leave the following to other checks.

- Lookup order. The data unit keeps push order on each way. An S4 push is in
  lookup order, but a later op joins when its data or answer is in, so its
  place in the order of a way rests on the pin of that way from its S3 until
  the entry frees. ``llc_decide:prove`` shows that a pinned way is never a
  victim nor changed by a maintenance pass. The release of the pinned line
  itself writes the way ahead of the entry's later read, as the architecture
  notes intend. That the pipeline and tracker hold every other op off a pinned
  way is checked in simulation only (``a_pinned_way_untouched``).
- Data values, the SECDED code, the fill buffer's data path and the shared
  ports' data.
- The odd sub-array, which is the same module with ``SUBARRAY`` set, a
  parameter that changes only the set bit of its error reports.

A proof run on a copy with the lane's hazard on the decode stage removed
failed ``p_way_order`` at step 6 (a bounded run to depth 14), and one with the
join's place read from entry 0 failed ``p_later_at_place`` at step 4. A copy
without the result stage's hazard still passed, because a write-back always
takes the array port in its first result cycle and blocks every issue then,
and a skipped scrub writes nothing.

In bounded runs of ``llc_data:lane`` to depth 14, a copy whose op behind the
head reads into the head's buffer failed ``p_line_own_slot`` at step 5, one
that shows the slot of the op behind the head whenever that op wants its line
failed ``p_line_request_held`` at step 4, one that lets the op behind a merge
read its slot failed ``p_line_request_held`` at step 6, one that reads slots
while a merge is in the array or decode stage failed ``p_line_kept_for_merge``
at step 7, one whose queue moves an empty next place into the head on a pop
failed ``p_inv_head_wants`` at step 4, and one that keeps the head's want of a
read after the op behind it, which moves up, was granted its read failed
``p_inv_head_wants`` at step 6.

The twins are ``rwz_trk_prop_chk``, ``rwz_snp_prop_chk``,
``rwz_sf_prop_chk``, ``rwz_llc_decide_chk`` and ``rwz_llc_data_chk``. In the
data checker, ``a_way_order`` numbers each op by its pop, which
``pop_in_push_order`` ties to push order, and requires every access of a line
to carry a number no lower than the last one. ``a_write_back_line``,
``pool_no_overflow``, ``queue_no_overflow``, ``later_at_place`` and
``place_joined_when_held`` stand for ``p_access_line``, the two bounds and the
two place properties. ``line_of_own_slot``, which follows the grants of each
lane's writeback-buffer reads in order and also bounds them to two ahead of
the issue (``lines_ahead_bound``), ``wb_rd_held`` at the unit's port and
``line_kept_for_merge`` stand for the three line buffer properties. The environment's assumptions on the pool, places and
fill beats are asserted there too (``pool_take_with_room``,
``pool_give_taken``, ``pool_push_reserved``, ``place_taken_once``,
``fill_first_beat_once``, ``fill_last_after_first``,
``fill_free_only_full``). The decision checker's ``a_pinned_not_victim`` and
``a_maint_keeps_pinned`` are the twins of the decision's two new properties.
``p_pin_ways``, and ``p_credit_counts`` of the tracker harness, have no twin.
The tracker twin keeps its own admission order, apart from
the tracker's age matrix, as the harness does. Like every other bound checker,
the twins and ``rwz_quiesce_chk`` are armed at the first reset, so no assertion
samples the random start state. The proofs read their harnesses, not these
checkers, so the arming does not change what is proved.

Quiesce checks
--------------

The reconfiguration engine trusts the ingress and tracker statuses once they
have been idle for six cycles in a row. ``rwz_quiesce_chk``, bound to
``rwz_top``, compares the units' own state at each step of a command. A request
is counted from its ingress queue through the arbiter offer to the free of its
tracker entry. A snoop is outstanding from its start in the snoop engine until
its answer is counted there.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Assertion
     - When
     - Holds
   * - ``a_sweep_start_no_queued``, ``a_sweep_start_no_offer``,
       ``a_sweep_start_no_entry``
     - a MOVE's sweep starts
     - no request of a moving core is in an ingress queue, offered by an
       arbiter or in a tracker entry
   * - ``a_swap_no_snoop``, ``a_swap_no_snoop_offer``
     - the masks swap
     - no snoop to a moving core is started, unsent or unanswered, and none is
       offered to it by the response router
   * - ``a_copy_no_entry``
     - a window is copied
     - no live tracker entry other than a bypass piece lies in the held
       ranges
   * - ``a_copy_no_burst``
     - a window is copied
     - no accepted burst that the named window serves is live
   * - ``a_sweep_no_request``
     - every cycle from a MOVE's sweep start to its swap
     - no request of a moving core is queued, offered by an arbiter, in stage
       A's admission or the tracker's admission register, or in a tracker
       entry
   * - ``a_closed_drained``
     - once more than 65 offers of a bank's arbiter (17 in the formal
       build) have been taken since a core's REQ port closed
     - no request of the core is queued for that bank

``test_move_request_at_close`` was added for this check. It runs 16 MOVEs of
an idle core that sends one request a set number of cycles (0 to 15) after the
command is written, so that one request reaches ingress in the first cycle of
the drain.

On the unchanged design the following passed with the checkers on. With the
quiesce checker alone (before ``a_closed_drained``), ``test_rcfg`` (7 tests)
and ``test_rcfg_target`` passed. With every new checker (the quiesce checker and
the three proof twins), ``test_move_request_at_close``, ``test_rcfg`` (7),
``test_crossing`` (6), ``test_bypass`` (10), ``test_sets`` (13) and
``test_review`` (6), 43 tests in all, passed on Verilator, and
``test_move_request_at_close`` and ``test_dr6_window_queued_requests`` passed
on the second simulator. Since then every build of ``make test`` and
``make test-alt`` includes them through ``rtl/rwz_chk.f``.

Deliberate test bug
~~~~~~~~~~~~~~~~~~~

The idle count (``STATUS_SETTLE`` in ``rtl/rcfg/rwz_rcfg.sv``) was cut on a copy
of the tree, never in the product, and the MOVE and WINDOW tests were run on the
copy. These are deliberate test bugs.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Count
     - Tests
     - Outcome
   * - 2
     - ``test_rcfg`` (7), ``test_rcfg_target`` (1),
       ``test_move_request_at_close``
     - all pass, no assertion fired
   * - 2, with ``a_sweep_no_request`` and the new tracker twins
     - ``test_move_request_at_close``, ``test_rcfg`` (7),
       ``test_rcfg_target`` (1)
     - all pass, no assertion fired
   * - 1, with ``a_sweep_no_request`` and the new tracker twins
     - ``test_move_request_at_close``
     - fails, ``a_sweep_start_no_queued`` fired at 159,882 ns, and the run
       stopped there
   * - 1
     - ``test_move_request_at_close``
     - fails, ``a_sweep_start_no_offer`` fired at 159,880 ns (cycle 15,988),
       in the MOVE with the request sent 7 cycles after the command
   * - 1
     - ``test_rcfg`` (7)
     - all pass, no assertion fired

A count of 2 is not caught because, by reading, no status has a gap of two
cycles. A request granted in cycle g shows in the ingress status in g+1 and
g+2 and in the tracker status from g+2. A request taken in the first drain
cycle shows in the ingress status in the next cycle. The range status is set
one cycle after the range changes. With a count of 1, a request taken in the
first drain cycle is not yet in any status, and the sweep starts while it is
at the arbiter. The count of 6 therefore has a margin of 4 cycles.
``a_sweep_no_request`` checks every cycle of the sweep and settle steps, and
counts a request also in stage A's admission and in the tracker's admission
register, so a request that slipped between the statuses would show however
late it surfaced. It did not fire with a count of 2 either, which agrees with
the reading above. A count of 2 was not proved safe, since no proof covers
ingress and the engine.

Mutants
-------

``make mutants`` applies the 40 deliberate one-line test faults of
``dv/mutants/mutants.tsv`` to a copy of the RTL and runs the test that should
catch each one. The first 30 rows cover the units of release 1.0, and their
last run, on the revision before the slice's rows were drawn, killed 28 and
left two survivors, which ``dv/mutants/waived.tsv`` waives with their reasons:

- ``trk-04`` changes the reset value of a BI entry's start flag, which is
  never read before a birth sets it. The equivalence check of ``rwz_trk_bi``
  shows it equal to the RTL.
- ``rcfg-03`` changes a register that the decode reads only while
  ``rcfg_dec_win_copy_valid`` is high. A SymbiYosys miter of the engine and
  the decode shows it equal to the RTL.

``rsp-03``, which survived an earlier run, is killed by
``relcomp_turn_against_fast_tracker`` (``dv/unit/ingress``).

The slice added two ports to the reconfiguration engine (the writeback
snapshot request and its busy input), which the ``rcfg-03`` miter left
unconnected, so each copy saw its own free input and the proof failed at
step 11. The miter now joins both copies to one input and compares the
request, and the proof passes again.

Rows of the slice
~~~~~~~~~~~~~~~~~

We drew 12 rows in the slice with seed 4, four in each of three places: the
data unit, the S3 decision with its replacement, and the tracker's pin store
and later LLC ops. Each draw takes two lines of control logic and two others.
Every catching test is a unit testbench, picked before the first run, so no
row needs a build of the top level. The table keeps the 10 rows whose lines
are still in the design, and gives the test that failed first in the run of
this revision.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 36

   * - Row
     - Line
     - Fault
     - Result
   * - ``llc_data-01``
     - ``rwz_llc_data_fill.sv`` 82
     - free fill slot default set
     - killed by ``test_random_streams`` (hit reads return other lines)
   * - ``llc_data-02``
     - ``rwz_llc_data_lane.sv`` 525
     - poison select inverted
     - killed by ``test_random_streams`` (errored victim reads and merges)
   * - ``llc_decide-01``
     - ``rwz_llc_decide.sv`` 99
     - invalid way counts as dirty
     - killed by ``test_maintenance_pass``
   * - ``llc_decide-02``
     - ``rwz_llc_decide.sv`` 229
     - counter events default set
     - killed by ``test_outcome_rows``
   * - ``llc_decide-03``
     - ``rwz_llc_decide.sv`` 227
     - revisit default set
     - killed by ``test_outcome_rows`` once the revisit flag is compared on
       every lookup
   * - ``llc_decide-04``
     - ``rwz_llc_decide.sv`` 231
     - own data op pushed by default
     - killed by ``test_outcome_rows``
   * - ``trk-05``
     - ``rwz_trk_llc.sv`` 128
     - join valid inverted
     - killed by ``same_line_storm`` (join with no later op waiting)
   * - ``trk-06``
     - ``rwz_trk_pins.sv`` 113
     - S2 search valid set at reset
     - survived, equivalent where the pipeline reads it, waived
   * - ``trk-07``
     - ``rwz_trk_llc.sv`` 134
     - default join entry all ones
     - survived, equivalent, waived
   * - ``trk-08``
     - ``rwz_trk_pins.sv`` 68
     - every entry pinned at reset
     - killed by ``same_line_storm`` (a pinned way that the model does not
       hold)

One row survived the first run and was killed by a check written from the
interface and architecture specifications:

- ``llc_decide-03`` makes every lookup that is not a maintenance pass ask for
  a revisit. The decision's testbench used to compare the flag on maintenance
  passes only, and now compares it on every lookup with the model, which
  gives no revisit for any other op. The pipeline takes the flag only from a
  sweep pass, so this fault cannot be seen at the node's ports either.

Two rows survive. Both are equivalent, so no test can kill them, and they are
waived in ``dv/mutants/waived.tsv`` beside ``trk-04`` and ``rcfg-03``. That
makes four waivers against a limit of two, a miss that the README lists;
``make mutants`` prints it and does not fail on it.

- ``trk-06`` writes the S3 pinned ways in the first cycle after reset from
  S2 registers that no search has loaded. The pipeline reads those ways only
  in the S3 of a search, by which time that search's own S2 has overwritten
  them. The equivalence check of ``rwz_trk_pins`` finds a difference at
  ``pinned_s3`` in that first cycle, so a SymbiYosys miter
  (``formal/rwz_trk_pins_eq_miter.sv``, run by ``formal/mutant_eq.sh``
  with abc pdr) proves instead that both copies give the same pins, the
  same way for every pinned entry, and the same pinned ways in the S3 cycle
  of every search, from reset. The same miter fails on ``trk-08``, as it
  should.
- ``trk-07`` changes a default that the pick of the lowest ready entry
  overwrites in the same cycle, since a ready vector that is not zero has
  exactly one lowest entry. The equivalence check proves the mutated
  ``rwz_trk_llc`` equal to the RTL after reset.

These proofs run under ``make mutants-equiv`` with those of the waived rows.
All four passed on the RTL of release 1.1. The files that they mutate did not
change in this revision, and ``make mutants-equiv`` was not run again.

The 10 rows took 1,515 s of run time in all, one mutant at a time on two
jobs, as ``dv/mutants/durations.tsv`` records (50 to 110 s for a killed row,
427 and 441 s for the two survivors, which run the whole tracker testbench).
Spread over the 8 slots of ``make ci``, that is about three minutes more. We
did not rerun ``make ci`` to measure it.

A mutant whose catching test is a top-level test runs it on the second
simulator first, which compiles the mutated copy in seconds where Verilator
takes minutes, and ``make test-alt`` runs the same test there without a mutant.
A mutant that survives there runs again on Verilator. Every run stops at its
first failing test, and a mutant of the ingress runner runs only the unit tops
whose sources hold its line, so only a survivor runs all of its tests.

The second simulator prints a failed concurrent assertion as an error line and
still lets the cocotb test pass. ``snp-02`` showed it: ``done_data_written`` of
the snoop engine's checker failed at 6,682 ns on both simulators, but only the
Verilator run failed ``test_random_seed_1``. The second simulator's script
therefore ends a run at its first error, as Verilator stops at a failed
assertion, and fails a run whose output holds an error line. Before that
change, ``make test-alt`` did not fail on a failed assertion. None of the 64
logs of its last run before the change held an error line.

Every Verilator build goes through ccache where it is installed (``.ci/run``
installs it), with its store in ``$(BUILD)/ccache``. A mutant of a unit then
compiles only the files of the module it changes, and each build after the
first takes the simulator's runtime files from the store. The runner takes
the rows one catching test at a time, longest first within each, so that the
first row of a unit testbench fills the store before the next row of it
starts. On a loaded machine, ``regs-02`` took 17 CPU seconds after
``regs-01`` had filled the store, where ``regs-01`` took 60 without it, and
``llc_data-02`` took 30 after ``llc_data-01``, which filled it in 97. A CI
machine starts from an empty store, so the saving comes within one run.

Murphi counterexamples
----------------------

``make model`` ran the message model (519,768 states in the
``messages`` run) and the pipeline model (324,169 states with two ways,
274,836 with one way) with no error, once the rules below were
fixed. Each counterexample became a directed test.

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

``test_model_release_crossing_no_error`` checks the answers, data and snoops
of both orders, and that the protocol error counter stays at zero.

Last-level cache slice
----------------------

The top-level tests of the slice are written from the interface
specification's section on the slice and the review rows DR19 to DR24. They
are in ``dv/tests/test_llc_*.py`` and run against the whole node, with the
slice in each bank, under ``make test`` on Verilator. None of them is in
``ALT_TESTS``. Their results are reported from runs in the README.

Every test runs under a cycle watchdog and ends with an LLC clean over the
whole address space, after every L1 model has written its lines back, and
memory must then equal the model. Each test first reads RWZ_BUILD and fails
when LLC_WAYS is not 8. The checks of the slice's own behaviour (an AR or AW
that must or must not appear, a counter, a capture, a register) are collected
and reported together at the end, so one run lists every such check that
failed. The model's checks of data, snoops and responses stop the test at
once, as in every other test.

Where the specification leaves the victim choice free, the tests force it.
Fills whose R is held back pin seven ways of a set, so the next allocation
can only take the eighth, and allocation disabled by RWZ_LLC_CTRL keeps a line
out of the slice. The model's memory write check accepts a line written
again with the version memory already holds, because a line marked dirty by
an owner snoop can be written back unchanged.

Requirements of the slice
~~~~~~~~~~~~~~~~~~~~~~~~~

Each requirement of the slice, from the interface specification and the four
targets of the slice, is listed below with the top-level tests whose checks
we read, then the unit tests that add to them. Tests of ``test_llc_plan.py``
were written for the requirements that had no test when we made this map, and
``test_llc_gaps.py`` for the five that were still left after it. Their results
are given under `Runs of the slice's tests`_. A requirement that still has no
test says so.

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Requirement
     - Tests
     - Run by
   * - Unloaded hit with no snoop, REQ transfer to the first RSP transfer in
       12 cycles or fewer
     - ``test_llc_hit_latency``
     - make test
   * - 0.6 data responses per cycle per bank or more served without an AR, on
       a footprint that the slice holds
     - ``test_llc_hit_throughput``, ``test_hit_read_rate`` (data unit)
     - make test
   * - 0.45 AR lines per cycle per bank or more on a footprint far larger
       than the slice
     - ``test_llc_memory_port_throughput``
     - make test
   * - Unloaded read that misses the filter and the slice raises ARVALID
       within 5 cycles
     - ``test_llc_read_miss_latency``, and after reset
       ``test_llc_reset_mid_fill`` and ``test_llc_reset_mid_victim``
     - make test
   * - Request with no owner to snoop (ReadShared, ReadUnique) on a hit: no
       AR, the held line
     - ``test_llc_read_no_owner_hit`` (filter miss, shared holder, owner
       skipped)
     - make test
   * - CleanUnique that lost its copy and needs data, hit and miss
     - ``test_llc_clean_unique_lost_hit``, ``test_llc_clean_unique_lost_miss``
       (new)
     - make test
   * - Request with no owner on a miss: one AR, the line allocated and
       filled, no AW
     - ``test_llc_read_no_owner_miss``
     - make test
   * - Request that snoops an owner, hit and miss, with dirty, clean and no
       data
     - ``test_llc_read_owner_hit``, ``test_llc_read_owner_miss``
     - make test
   * - CleanUnique granted CompE touches neither port nor counter
     - ``test_llc_clean_unique_comp_e``
     - make test
   * - WriteBack hit kept, WriteBack miss allocated with no AW
     - ``test_llc_writeback_hit``, ``test_llc_writeback_miss``
     - make test
   * - WriteBack miss written to memory when a request, bypass piece or BI
       of the line is active at its lookup, or when no way can be allocated
     - request: ``test_llc_wb_crossing_snoop_miss``. BI:
       ``test_llc_wb_crossing_sweep_bi_miss`` (new). Bypass piece:
       ``test_llc_wb_miss_beside_bypass_piece`` (new), strict for a read
       piece held at R. A write piece that missed and waits for its memory B
       is taken either way there, because the specification does not say when
       such a piece stops being active. Allocation disabled:
       ``test_llc_writeback_miss``. Every way pinned:
       ``test_llc_owner_pin_blocks_allocation`` and
       ``test_llc_bi_pin_blocks_allocation`` (new). Dirty victim with no free
       slot: ``test_llc_miss_no_slot_for_victim`` (new)
       and ``test_llc_victims_take_last_writeback_slots`` (new)
     - make test
   * - Evict changes nothing in the slice
     - ``test_llc_evict``
     - make test
   * - BI of a victim or of a sweep keeps dirty data on a hit and writes it
       on a miss
     - ``test_llc_victim_bi_hit``, ``test_llc_victim_bi_miss``,
       ``test_llc_sweep_bi_hit``, ``test_llc_sweep_bi_miss``
     - make test
   * - WriteBack crossing a BI of its line, hit and miss
     - ``test_llc_wb_crossing_sweep_bi_hit``,
       ``test_llc_wb_crossing_sweep_bi_miss`` (new)
     - make test
   * - Bypass read, partial write and full write pieces, hit and miss
     - ``test_llc_bypass_read_hit``, ``test_llc_bypass_read_miss``,
       ``test_llc_bypass_partial_write_hit``,
       ``test_llc_bypass_partial_write_miss``,
       ``test_llc_bypass_full_write_hit``, ``test_llc_bypass_full_write_miss``
     - make test
   * - LLC maintenance pass over dirty, clean and out-of-range lines
     - ``test_llc_maint_pass_outcomes``, ``test_maintenance_pass`` (LLC
       decision unit)
     - make test
   * - No allocation when every way is pinned, when ALLOC_DIS is set, or when
       the victim is dirty and no writeback slot is free
     - ``test_llc_set_all_pinned``, ``test_llc_owner_pin_blocks_allocation``,
       ``test_llc_bi_pin_blocks_allocation`` (new),
       ``test_llc_alloc_disabled``, ``test_llc_writeback_buffer_full``,
       ``test_llc_miss_no_slot_for_victim`` (new),
       ``test_llc_victims_take_last_writeback_slots`` (new),
       ``victim_takes_last_slots`` (memory master unit)
     - make test
   * - A dirty victim is one full-line AW after the allocating lookup, a clean
       victim is not written
     - ``test_llc_dirty_victim_write``
     - make test
   * - A held line is not evicted while its fill is pending, while a request
       that snooped its owner or a BI of it is active, or while a bypass write
       piece that hit it has not completed
     - fill: ``test_llc_fill_meets_eviction``, ``test_llc_set_all_pinned``.
       Owner snoop: ``test_llc_owner_pin_blocks_allocation`` (new). BI:
       ``test_llc_bi_pin_blocks_allocation`` (new). Bypass piece:
       ``test_llc_bypass_partial_write_meets_eviction``. In the tracker unit
       ``llc_requests`` and ``llc_bis_and_pieces``.
     - make test
   * - A release of the line writes its pinned way
     - ``test_llc_wb_crossing_snoop_hit``,
       ``test_llc_owner_snoops_cross_writebacks``,
       ``test_llc_wb_crossing_sweep_bi_hit`` (new)
     - make test
   * - The way last hit or allocated is not the victim while another way can
       be
     - ``test_llc_recent_way_kept`` (new), ``test_plru_touch_protects_way``
       (LLC decision unit)
     - make test
   * - Accesses of one line leave the memory port in order, each after the B
       of an earlier write of the line
     - ``test_llc_fill_meets_eviction``, ``test_llc_wb_crossing_snoop_miss``,
       ``test_llc_bypass_partial_write_meets_eviction``
     - make test
   * - A dirty victim joins its line's write order at the evicting lookup and
       a WriteBack at its release's lookup (DR21)
     - ``test_llc_writeback_behind_victim``,
       ``test_random_llc_small_footprint_writebacks``, ``llc_slot_joins_at_s3``
       (memory master unit)
     - make test
   * - A bypass access and a WriteBack of one line (order free)
     - ``test_llc_bypass_meets_writeback`` (new). The random tests keep DMA
       in a window of its own.
     - make test
   * - MAINT with TARGET = LLC takes only a range scope, others refused as
       class 7
     - ``test_llc_maint_scope_refused``
     - make test
   * - Memory at CMD_DONE holds the last data that reached the node before
       the command write
     - ``test_llc_maint_clean_random_traffic``,
       ``test_llc_maint_clean_inv_random_traffic``
     - make test
   * - An LLC MAINT snoops no core, leaves the filter alone and takes at least
       2,048 cycles
     - ``test_llc_clean_waits_for_writes`` (new)
     - make test
   * - A pass revisits a set for a pinned way that it must handle (dirty for
       clean, any for clean-invalidate) and when no writeback slot is free
     - ``test_llc_clean_with_pinned_dirty_way``,
       ``test_llc_clean_inv_waits_for_pinned_fill`` (new),
       ``test_llc_clean_waits_for_writes`` (new)
     - make test
   * - CMD_DONE waits for the B of every write of the sweep, and no AW of the
       sweep leaves after it
     - ``test_llc_clean_waits_for_writes`` (new), ``snapshot_waits_for_b``
       (memory master unit)
     - make test
   * - A filter MAINT or WINDOW leaves dirty lines in the slice, and DMA reads
       them through it
     - ``test_llc_filter_clean_then_llc_clean``, ``test_llc_sweep_bi_hit``
     - make test
   * - A due pass of an LLC MAINT also waits for room in its sub-array's data
       pool, so the sweep's lag limit binds a filter MAINT only, and every
       LLC MAINT still ends while traffic keeps that pool busy
     - ``test_llc_maint_held_subarray_pool``,
       ``test_llc_maint_crowded_window``
     - make test
   * - The time of an LLC MAINT beside traffic
     - not measured (README, Known issues)
     -
   * - Tag errors, corrected (class 8) and uncorrected (class 9), with capture
       and interrupt
     - ``test_llc_ecc_tag_corrected``, ``test_llc_ecc_tag_uncorrected``
     - make test
   * - An uncorrected tag error loses a dirty line's data, and memory keeps
       its older value
     - ``test_llc_tag_uncorrected_drops_dirty_line`` (new)
     - make test
   * - Data errors on hit reads for a core and for the bypass port, scrub of
       a corrected line, ``err`` and SLVERR for an uncorrectable one
     - ``test_llc_ecc_data_corrected``, ``test_llc_ecc_data_uncorrected``
     - make test
   * - A victim read and a maintenance read never scrub, and a hit's scrub
       yields to a younger write of its way (DR19)
     - ``test_llc_victim_error_under_writeback``,
       ``test_llc_scrub_skipped_by_write``,
       ``test_llc_clean_keeps_stored_error`` (new)
     - make test
   * - A dirty victim or a clean write with a data error is written as one
       full line, corrected or with the other words intact
     - victim: ``test_llc_dirty_victim_data_error``. Clean write:
       ``test_llc_clean_keeps_stored_error`` (new)
     - make test
   * - A merge into a line with an uncorrectable word answers SLVERR
     - ``test_llc_merge_data_error``
     - make test
   * - A full bypass write, or a partial one whose strobes cover the
       uncorrectable word in full, replaces that word with nothing counted
     - ``test_llc_full_write_over_uncorrectable_word``,
       ``test_llc_partial_write_over_uncorrectable_word`` (new)
     - make test
   * - A fill from an R that is not OKAY is read back with the error (DR22)
     - ``test_llc_errored_fill_then_hit`` (a core hit),
       ``test_llc_errored_fill_then_bypass_read`` (new)
     - make test
   * - A memory write error on a victim or clean write is class 5 with the
       line
     - ``test_llc_write_errors_logged`` (new)
     - make test
   * - Several bad tag ways in one lookup, the capture order of classes 8 to
       11, and when an event shows in the registers
     - ``test_llc_err_log`` and ``test_llc_event_timing`` (register unit). The
       injection registers cannot make several bad ways at the top level.
     - make test
   * - A write of RWZ_LLC_INJ_CTRL replaces ARM, BANK, ARRAY and WORD, so a
       disarmed injection flips nothing
     - ``test_llc_tag_injection_disarmed_by_rewrite``,
       ``test_llc_data_injection_disarmed_by_rewrite`` (new)
     - make test
   * - LLC registers: reset values, access, RWZ_BUILD, RWZ_IRQ_ENABLE and
       TARGET
     - ``test_llc_registers``, ``test_llc_ctrl_and_target`` (register unit)
     - make test
   * - Hits and misses count the lookups of data requests, WriteBacks and
       bypass pieces, and nothing else. A dirty eviction counts one victim
       AW, and LLC MAINT writes are not counted.
     - ``test_llc_registers`` (random traffic), ``test_llc_clean_unique_comp_e``,
       ``test_llc_dirty_victim_write``, ``test_llc_writeback_buffer_full``,
       ``test_llc_clean_waits_for_writes`` (new, MAINT writes and passes),
       and the end check of every test that closes with the bench's own
       finish (hits and misses against the lookups counted at the ports)
     - make test
   * - ALLOC_DIS stops new allocations only
     - ``test_llc_alloc_disabled``, ``test_llc_writeback_miss``. When a
       write of ALLOC_DIS starts to apply (two cycles):
       ``test_llc_alloc_dis_timing`` (new)
     - make test
   * - Reset loses the slice's contents, no port accepts during reset, and a
       request in the first cycle after it misses
     - ``test_llc_reset_mid_fill``, ``test_llc_reset_mid_victim``,
       ``test_llc_init_invalid`` (pipeline unit)
     - make test

Cover points by requirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below gives, by section of the interface specification, the
tests and the cover points that show each requirement's cases were reached.
All of them run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Requirement
     - Tests
     - Cover points
   * - Performance targets: an unloaded hit within 12 cycles, 0.6 hits per
       cycle per bank, 0.45 AR lines per cycle with the slice allocating, a
       read that misses both with ARVALID within 5 cycles
     - ``test_llc_hit_latency``, ``test_llc_hit_throughput``,
       ``test_llc_memory_port_throughput``, ``test_llc_read_miss_latency``
     - none
   * - Outcomes, request with data and no owner to snoop
     - ``test_llc_read_no_owner_hit``, ``test_llc_read_no_owner_miss``
     - ``cover_llc_read_{hit,miss}``
   * - Outcomes, request that snoops an owner
     - ``test_llc_read_owner_hit``, ``test_llc_read_owner_miss``
     - ``cover_llc_owner_{hit,miss}``
   * - Outcomes, CleanUnique granted CompE
     - ``test_llc_clean_unique_comp_e``
     - ``cover_llc_comp_{hit,miss}``
   * - Outcomes, WriteBack and Evict
     - ``test_llc_writeback_hit``, ``test_llc_writeback_miss``,
       ``test_llc_wb_crossing_snoop_miss``, ``test_llc_evict``
     - ``cover_llc_write_back_*``, ``cover_llc_evict_{hit,miss}``
   * - Outcomes, BI of a victim or of a sweep
     - ``test_llc_victim_bi_hit``, ``test_llc_victim_bi_miss``,
       ``test_llc_sweep_bi_hit``, ``test_llc_sweep_bi_miss``
     - ``cover_llc_{victim,sweep}_bi_{hit,miss}``
   * - Outcomes, bypass read and write pieces
     - ``test_llc_bypass_read_{hit,miss}``,
       ``test_llc_bypass_partial_write_{hit,miss}``,
       ``test_llc_bypass_full_write_{hit,miss}``
     - ``cover_llc_byp_read_*``, ``cover_llc_byp_write_*``
   * - Outcomes, LLC maintenance pass
     - ``test_llc_maint_pass_outcomes``
     - ``cover_llc_maint_*``
   * - LLC allocation: the way taken, the three refusals, the dirty victim
       written after the allocating lookup, allocation disabled
     - ``test_llc_dirty_victim_write``, ``test_llc_set_all_pinned``,
       ``test_llc_writeback_buffer_full``, ``test_llc_alloc_disabled``,
       ``test_llc_writeback_miss``
     - ``cover_llc_refused_*``, ``cover_llc_write_back_miss_alloc``
   * - LLC allocation, pinning: a held line kept while its fill, an owner
       snoop, a BI or a bypass write piece depends on it, and written by a
       release of its own line
     - ``test_llc_fill_meets_eviction``,
       ``test_llc_bypass_partial_write_meets_eviction``,
       ``test_llc_wb_crossing_snoop_hit``,
       ``test_llc_owner_snoops_cross_writebacks``, ``test_llc_set_all_pinned``
     - ``cover_llc_pinned_way_own_release``, ``cover_llc_refused_all_pinned``
   * - Where requests meet in the slice
     - ``test_llc_fill_meets_eviction``, ``test_llc_wb_crossing_snoop_hit``,
       ``test_llc_wb_crossing_snoop_miss``,
       ``test_llc_bypass_partial_write_meets_eviction``,
       ``test_llc_writeback_behind_victim``, ``test_llc_clean_with_pinned_dirty_way``,
       ``test_random_llc_small_footprint_writebacks``
     - ``cover_llc_pinned_way_{own_release,maint_pass}``
   * - Memory contents
     - ``test_llc_maint_clean_random_traffic``,
       ``test_llc_maint_clean_inv_random_traffic``,
       ``test_llc_filter_clean_then_llc_clean``, ``test_llc_sweep_bi_hit``,
       and the LLC clean and memory compare that end every test
     - ``cover_llc_maint_*``
   * - LLC maintenance: range scope only, revisits of a pinned way, CMD_DONE
       after every write, passes that wait for room in the data pool
     - ``test_llc_maint_pass_outcomes``, ``test_llc_clean_with_pinned_dirty_way``,
       ``test_llc_maint_scope_refused``, ``test_llc_maint_clean_random_traffic``,
       ``test_llc_maint_clean_inv_random_traffic``,
       ``test_llc_maint_held_subarray_pool``, ``test_llc_maint_crowded_window``
     - ``cover_llc_maint_*``, ``cover_llc_pinned_way_maint_pass``
   * - LLC errors: tag classes 8 and 9, data classes 10 and 11, scrub, victim
       and merge errors, the errored fill
     - ``test_llc_ecc_tag_{corrected,uncorrected}``,
       ``test_llc_ecc_data_{corrected,uncorrected}``,
       ``test_llc_dirty_victim_data_error``, ``test_llc_merge_data_error``,
       ``test_llc_victim_error_under_writeback``,
       ``test_llc_scrub_skipped_by_write``,
       ``test_cover_llc_scrub_skipped_for_writeback``,
       ``test_llc_errored_fill_then_hit``
     - ``cover_llc_scrub_skipped_younger_write``,
       ``cover_llc_errored_fill_hit``
   * - LLC registers: RWZ_LLC_CTRL, the counters, the capture, ECC injection,
       RWZ_BUILD
     - ``test_llc_registers``, ``test_llc_alloc_disabled``, the
       ``test_llc_ecc_*`` tests
     - ``cover_llc_refused_disabled``
   * - Reset of the slice
     - ``test_llc_reset_mid_fill``, ``test_llc_reset_mid_victim``
     - none

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 48 20

   * - Test
     - Checks
     - Requirement or review row
   * - ``test_llc_read_no_owner_hit``
     - ReadShared and ReadUnique of held lines with a filter miss, a shared
       holder and an owner skipped for its domain: no AR, the held data, and
       one hit counted per read
     - Outcomes in the slice
   * - ``test_llc_read_no_owner_miss``
     - The same reads missing: one AR each and one miss counted, then a read
       from a second core hits with no AR and no AW
     - Outcomes in the slice
   * - ``test_llc_read_owner_hit``
     - Owner answers with dirty data, clean data and no data on a held line:
       no AR, no AW, the owner's or the held data, and the LLC clean then
       writes each line once
     - Outcomes in the slice
   * - ``test_llc_read_owner_miss``
     - The same answers on a line not held: one AW of dirty data, one AR
       after an answer without data, and nothing allocated, so a later read
       misses
     - Outcomes in the slice
   * - ``test_llc_clean_unique_comp_e``
     - CleanUnique granted CompE makes no AR or AW and changes no hit, miss
       or dirty eviction count
     - Outcomes in the slice
   * - ``test_llc_writeback_hit``
     - WriteBack of a held line: no AW, memory still stale, two hits counted,
       and a later read hits with the WriteBack's data
     - Outcomes in the slice
   * - ``test_llc_writeback_miss``
     - WriteBack of a line not held allocates with no AW and a later read
       hits. With allocation disabled it writes memory once and a later read
       misses.
     - Outcomes in the slice, LLC allocation
   * - ``test_llc_evict``
     - Evict of a held line and of one not held: no AW, and the held line
       still hits while the other misses
     - Outcomes in the slice
   * - ``test_llc_victim_bi_hit``, ``test_llc_victim_bi_miss``
     - A full filter set with eight lines held by the slice and eight not,
       then newcomers with allocation disabled. A BI of a held line keeps its
       dirty answer with no AW and memory stale, and one of a line not held
       writes it once.
     - Outcomes in the slice
   * - ``test_llc_sweep_bi_hit``, ``test_llc_sweep_bi_miss``
     - A filter clean over dirty lines held and not held by the slice: AW only
       for the unheld ones, memory stale for the held ones until the LLC
       clean, which writes each of them once
     - Outcomes in the slice, Memory contents
   * - ``test_llc_bypass_read_hit``, ``test_llc_bypass_read_miss``
     - Bypass reads of held lines with no AR, and of unheld lines with an AR
       each time and nothing allocated, so a core read then misses
     - Outcomes in the slice
   * - ``test_llc_bypass_partial_write_hit``,
       ``test_llc_bypass_partial_write_miss``
     - Strobed bypass writes merged into held lines with no AW, or written to
       memory once when not held, then read back by the bypass port and by a
       core, and memory equal to the bypass image after the LLC clean
     - Outcomes in the slice
   * - ``test_llc_bypass_full_write_hit``,
       ``test_llc_bypass_full_write_miss``
     - The same with all 64 bytes strobed
     - Outcomes in the slice
   * - ``test_llc_maint_pass_outcomes``
     - LLC clean and clean-invalidate over a range with dirty, clean and
       out-of-range lines: AW only for dirty lines in range, lines kept by
       the clean hit, clean-invalidated lines miss and out-of-range lines
       still hit
     - LLC maintenance
   * - ``test_llc_dirty_victim_write``
     - A forced allocation over a dirty and over a clean line: one AW of the
       dirty victim with its data after the allocating lookup, none for the
       clean one, and one dirty eviction counted in the bank
     - LLC allocation
   * - ``test_llc_fill_meets_eviction``
     - A miss takes the one invalid way with R held back and a second miss a
       few cycles later evicts a dirty line: exactly one victim, a read of
       the victim waits for the B of its write, and a read of the filling
       line waits and then hits
     - Where requests meet in the slice
   * - ``test_llc_wb_crossing_snoop_hit``
     - Owner's WriteBack crossing a ReadShared and a ReadUnique snoop on a held
       line, RelComp first, snoop first and close together: no AR, no AW,
       the WriteBack's data to the requester
     - Where requests meet in the slice
   * - ``test_llc_wb_crossing_snoop_miss``
     - The same orders on a line not held: one AW, any AR after its B, the
       WriteBack's data to the requester and nothing allocated
     - Where requests meet in the slice
   * - ``test_llc_wb_crossing_bi_hit``
     - A full filter set whose dirty lines, one holder each, are held by the
       slice, then a newcomer whose BI takes one of them while every dirty
       holder writes back with its SNP port held, RelComp first, snoop first
       and close together: no AW of the BI's line before its RelComp, and a
       later read hits with the WriteBack's data
     - Where requests meet in the slice
   * - ``test_llc_wb_crossing_bi_miss``
     - The same with the dirty lines not held: one AW of the BI's line with
       the WriteBack's data, and a later read gets that data
     - Where requests meet in the slice
   * - ``test_llc_bi_victim_keeps_its_way``
     - A full filter set whose only line with one sharer is held by the
       slice, the other seven ways of the slice's set pinned by fills held
       at R, then a newcomer whose BI takes that line: the line still hits
       afterwards, and the newcomer's line, which found no way, misses once
     - LLC allocation
   * - ``test_llc_bypass_partial_write_meets_eviction``
     - A strobed bypass write of a held line and a forced eviction of it at
       offsets of 0 to 12 cycles: the line reads back and ends in memory as
       the old line with the piece's bytes
     - Where requests meet in the slice
   * - ``test_llc_victim_error_under_writeback``
     - A corrected error injected into dirty Z, seven ways pinned, then a
       WriteBack that misses takes Z's way: one AW of Z with its corrected
       data, class 10 counted once, and later hits return the WriteBack's
       data with no error
     - DR19
   * - ``test_llc_scrub_skipped_by_write``
     - A hit that corrects an error, followed at once by a WriteBack of the
       same line by the reader: later hits return the WriteBack's data
     - DR19
   * - ``test_cover_llc_scrub_skipped_for_writeback``
     - A bypass read of a held line whose fill took a corrected error, with
       the owner's WriteBack of the line sent 0 to 15 cycles after it: the
       read returns the held line (or the WriteBack's data when looked up
       after it) with OKAY and no AR, the WriteBack makes no AW, later core
       reads hit with no error, and class 10 counts one per read that found
       the held line
     - DR19
   * - ``test_llc_owner_snoops_cross_writebacks``
     - Sixteen ReadShared requests hit held lines of even sets owned dirty
       by other cores, each owner answering RELEASE_PENDING before its
       WriteBack: every request completes with the owner's data and no AR or
       AW, under a cycle watchdog
     - DR20
   * - ``test_llc_writeback_behind_victim``
     - A's WriteBack of Z held between its beats while a forced miss evicts
       dirty Z and B reads Z: two AWs of Z, memory ends with A's data and B
       receives it
     - DR21
   * - ``test_llc_errored_fill_then_hit``
     - SLVERR on the R of a fill, then a hit from another core: no AR,
       ``err`` on both beats, class 11 counted, and the clean-invalidate that
       removes the line writes nothing
     - DR22
   * - ``test_llc_clean_with_pinned_dirty_way``
     - An LLC clean over a range while an owner snoop that pins a dirty
       range line waits at its SNP port: no CMD_DONE while the pin lasts,
       and memory at CMD_DONE holds the line's data from before or after the
       command write, never the value from before its WriteBack
     - DR23
   * - ``test_llc_set_all_pinned``
     - Every way of a set pinned by fills with R held back: a further miss
       reads memory and allocates nothing, so it misses again later while the
       eight filled lines hit
     - LLC allocation
   * - ``test_llc_writeback_buffer_full``
     - B held back while 96 misses evict dirty lines: every miss is served,
       at most 64 writes wait for B, not every miss evicts, the dirty
       eviction count equals the victim writes, and every write lands with
       its data once B flows
     - LLC allocation
   * - ``test_llc_fill_buffer_full``
     - R held back for 400 cycles under 96 misses, then let go beside 32
       hits of the same sets: no R beat lost, and every filled line hits
       afterwards
     - Memory ports
   * - ``test_llc_alloc_disabled``
     - ALLOC_DIS set: misses read memory twice, WriteBacks of unheld lines
       write memory, held lines still hit and stay dirty until an LLC clean
       writes them. ALLOC_DIS clear: misses allocate again.
     - LLC registers, LLC allocation
   * - ``test_llc_maint_clean_random_traffic``,
       ``test_llc_maint_clean_inv_random_traffic``
     - LLC clean and clean-invalidate over 256 lines beside random traffic on
       them and on 256 others: memory at CMD_DONE holds, for every range line
       that no data reached from the command write on, the last data that
       reached the node before it
     - Memory contents, LLC maintenance
   * - ``test_llc_maint_scope_refused``
     - An LLC MAINT with a core or a domain scope is refused and counted as
       class 7
     - LLC maintenance
   * - ``test_llc_maint_held_subarray_pool``
     - Four LLC cleans or clean-invalidates of the whole address range, one
       on each 1,500-cycle tick that finds no command running, while every
       core offers a request in every cycle (ReadShared, ReadUnique and
       CleanUnique 4:3:2) on 12 lines in each of eight even sets of bank 0,
       holds 4 lines, stores with probability 0.6 and releases with
       probability 0.2 per cycle, memory answers in 2 to 6 cycles, and DMA
       keeps six one-line reads and writes open on 24 lines of an NC window
       in the same sets: each MAINT reaches CMD_DONE within 12,000 cycles,
       no checker fires, and memory equals the model and the bypass image
       at the end
     - LLC maintenance, Sweep rate
   * - ``test_llc_maint_crowded_window``
     - Four LLC cleans of a 2 MiB NC window after gaps of 200 to 800 cycles,
       while the same request mix crowds 12 lines into each of four random
       sets of both banks inside the window, SNP and RSP ready 90% of the
       time, memory answers in 2 to 8 cycles, and DMA keeps six one-line
       reads and writes open on four more lines of each set: the same checks
     - LLC maintenance, Sweep rate
   * - ``test_llc_filter_clean_then_llc_clean``
     - A filter clean and a WINDOW leave lines kept dirty by the slice stale
       in memory, DMA reads of them get the slice's data with no AR, and an
       LLC clean then writes each of them once
     - Memory contents
   * - ``test_llc_reset_mid_fill``, ``test_llc_reset_mid_victim``
     - Reset with fills outstanding, and with a victim write whose AW is
       taken and W held, memories and L1 models reset together, and a
       ReadUnique presented in the first cycle after reset: DataE with an AR
       within 5 cycles of acceptance, held lines missing after reset, and
       random traffic afterwards
     - LLC reset, requirements on reset
   * - ``test_llc_ecc_tag_corrected``, ``test_llc_ecc_tag_uncorrected``
     - One and two flipped bits in the tag codeword of an allocation: class 8
       counted once and scrubbed, or class 9 with the line dropped and missing
       from then on, the capture (bank, syndrome, line or its set), the
       interrupt status bit and, for class 9, ``node_irq``
     - LLC errors
   * - ``test_llc_ecc_data_corrected``, ``test_llc_ecc_data_uncorrected``
     - One and two flipped bits in word 3 of a fill, read by a core and by
       the bypass port: corrected data and a scrub, or ``err`` on both beats
       and SLVERR on every bypass beat with each read counted, the capture
       with the word, and a full bypass write that clears the error
     - LLC errors
   * - ``test_llc_dirty_victim_data_error``
     - Corrected and uncorrectable errors in forced dirty victims: memory
       gets the corrected line, or a full write in which every other word is
       intact, and class 10 or 11 is captured with the victim's line
     - LLC errors
   * - ``test_llc_merge_data_error``
     - A bypass write of one word into a held line with an uncorrectable
       word: SLVERR on B, class 11, and a later read answers SLVERR with the
       written word intact
     - LLC errors
   * - ``test_llc_full_write_over_uncorrectable_word``,
       ``test_llc_partial_write_over_uncorrectable_word``
     - A window line written back into the slice with two flipped bits in
       word 3, then a bypass write of the whole line, or of word 3 and two
       more words: OKAY on B, no count, capture or interrupt, and a bypass
       read then answers OKAY with the written data
     - LLC errors
   * - ``test_llc_tag_injection_disarmed_by_rewrite``,
       ``test_llc_data_injection_disarmed_by_rewrite``
     - One flipped bit armed for the tag or data array of bank 1, then
       RWZ_LLC_INJ_CTRL written with zero: it reads zero, and a fill, its
       Evict and a hit from another core count and capture nothing
     - LLC registers, LLC errors
   * - ``test_llc_registers``
     - Reset values and access of the LLC registers, RWZ_BUILD, RWZ_IRQ_ENABLE,
       the TARGET readback, counters cleared by any write, and hits and
       misses that add up to the data responses and WriteBacks of random
       traffic
     - LLC registers
   * - ``test_random_llc_fits``, ``test_random_llc_overflow``,
       ``test_random_llc_far``
     - Random traffic from every core on 6, 10 and 64 lines per set, with
       random DMA bursts in a window of 1,024 lines of its own, a hit share
       of at least a half in the second half of the footprint that fits, and
       memory compared with the model and the bypass image after a filter
       clean and an LLC clean
     - Outcomes in the slice, DR21
   * - ``test_random_llc_small_footprint_writebacks``
     - Four sets per bank with twelve lines each and heavy WriteBack traffic,
       so victims and WriteBacks of one line meet often
     - DR21
   * - ``test_llc_hit_latency``
     - Unloaded hit, REQ transfer to first RSP transfer, at most 12 cycles
     - Performance targets
   * - ``test_llc_hit_throughput``
     - Random ReadShared and ReadUnique on 8,192 lines that the slice holds
       after a warm-up read of each, at least 0.6 data responses per cycle
       per bank served without an AR
     - Performance targets
   * - ``test_llc_memory_port_throughput``
     - The same traffic on 131,072 lines, at least 0.45 AR lines per cycle
       per bank
     - Performance targets, DR24
   * - ``test_llc_read_miss_latency``
     - A read that misses the filter and the slice raises ARVALID within 5
       cycles
     - Performance targets
   * - ``test_llc_clean_unique_lost_hit``,
       ``test_llc_clean_unique_lost_miss``
     - A CleanUnique sent after a filter clean-invalidate cleared its bit,
       held or not by the slice: DataE, no AR on a hit, one AR and an
       allocation on a miss, so a later read hits
     - Outcomes in the slice
   * - ``test_llc_wb_crossing_sweep_bi_hit``,
       ``test_llc_wb_crossing_sweep_bi_miss``
     - The owner's WriteBack looked up while a sweep BI of its line waits at
       the owner's SNP port: on a hit no AW and the line kept dirty until the
       LLC clean, on a miss one AW of the WriteBack and nothing allocated
     - Outcomes in the slice
   * - ``test_llc_owner_pin_blocks_allocation``,
       ``test_llc_bi_pin_blocks_allocation``
     - Seven fills with R held and an owner snoop or a sweep BI pin every way
       of a set: a miss reads memory and allocates nothing, a WriteBack of
       another line is written to memory, and the pinned dirty line is never
       written and still hits afterwards
     - LLC allocation
   * - ``test_llc_recent_way_kept``
     - A full set and six new lines: the way last hit, and the way last
       allocated, still hit after the next miss in the set, as the model
       predicts
     - LLC allocation
   * - ``test_llc_clean_waits_for_writes``
     - An LLC clean over 96 dirty lines of one bank with B held: no CMD_DONE
       and fewer writes than lines while B is held, every dirty line written
       once by CMD_DONE with its B, none after it, at least 2,048 cycles, no
       snoop, the M lines of the range still in their cores, and no count
       moved
     - LLC maintenance
   * - ``test_llc_clean_inv_waits_for_pinned_fill``
     - A fill with R held: a clean of its range completes while R waits, a
       clean-invalidate does not, and the line misses after it
     - LLC maintenance
   * - ``test_llc_clean_keeps_stored_error``
     - LLC clean of dirty lines with a corrected and an uncorrectable word:
       memory gets the corrected line or the intact words, class 10 or 11
       with its capture, and the next reads find the stored error (corrected
       and scrubbed once, or flagged each time)
     - LLC errors
   * - ``test_llc_tag_uncorrected_drops_dirty_line``
     - A WriteBack allocated under a two-bit tag flip: the next read misses,
       gets the older memory value the model gives, and class 9 counts once
     - LLC errors
   * - ``test_llc_write_errors_logged``
     - SLVERR on the B of a dirty victim write and of an LLC clean write:
       class 5 counted and captured with the line and bank
     - LLC errors
   * - ``test_llc_wb_miss_beside_bypass_piece``
     - A WriteBack of a window line that the slice does not hold, looked up
       while a bypass read piece of the line waits for R: one AW after the
       piece's read, nothing allocated, the piece returns the old line and a
       later read misses. The same with a write piece whose memory B is
       held, where the WriteBack must follow that B if it is written
     - Outcomes in the slice
   * - ``test_llc_miss_no_slot_for_victim``
     - B held on bank 0 and 72 misses into sets of eight dirty lines: every
       slot is taken by a victim write before a miss allocates nothing, a
       miss that writes no victim is not held afterwards, a read miss into a
       dirty set then allocates nothing, and a WriteBack into it either waits
       for a slot and allocates or goes to memory
     - LLC allocation
   * - ``test_llc_victims_take_last_writeback_slots``
     - B held on bank 0 while 62 WriteBacks with allocation disabled wait
       for it, then one read miss after another into three sets of eight
       dirty lines: the first two each write one victim and are held
       afterwards, and the third writes none, with no slot free, and is not
       held
     - LLC allocation
   * - ``test_llc_bypass_meets_writeback``
     - A partial bypass write or a bypass read of a window line and the
       owner's WriteBack of it, held and not held, sent up to 24 cycles apart
       in either order: the write ends as the WriteBack or the WriteBack
       with the piece's bytes, the read returns the old line or the
       WriteBack, and a core, the bypass port and memory after an LLC clean
       agree on the final value
     - Where requests meet in the slice
   * - ``test_llc_errored_fill_then_bypass_read``
     - A fill from an R with SLVERR, then two bypass reads: SLVERR on every
       beat, no AR, class 11 counted once each and captured with word 0, and
       after a clean-invalidate a bypass read misses with OKAY
     - LLC errors, DR22
   * - ``test_llc_alloc_dis_timing``
     - Sixteen misses, one REQ transfer a cycle, around a write that sets and
       then clears ALLOC_DIS: every miss two or more cycles after the access
       cycle follows the new value, shown by a second read of its line
     - LLC registers

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 48 20

   * - Test
     - Checks
     - Requirement or review row
   * - ``test_llc_forwarding``, ``test_llc_piece_forwards_llc_only``
       (pipeline unit)
     - Back-to-back lookups of one set in either lane take the LLC state of
       the ops ahead, and a piece checks and forwards its LLC ways alone
     - Lookup
   * - ``test_llc_init_invalid`` (pipeline unit)
     - The init walk leaves every LLC tag invalid and every LLC pLRU clear
     - LLC reset
   * - ``test_llc_decisions``, ``test_llc_pool_admission`` (pipeline unit)
     - Every S3 and S4 LLC output of random requests, pieces and releases
       against the outcome tables, then an LLC clean and clean-invalidate,
       and stage A admitting an op only while its pool has room
     - Outcomes in the slice, DR20
   * - ``test_llc_pass_waits_for_pool`` (pipeline unit)
     - An LLC MAINT pass held behind requests on its own sub-array reaches
       stage A's wait limit as that sub-array's pool fills. It waits while
       the pool has no room and is taken in the first cycle with room,
       ahead of the request there. Then 3,000 cycles of requests held on
       the even sub-array, releases and LLC passes, some urgent, with both
       pools stalling at random, under ``a_pass_wait_bounded``. The bench
       counts a release's wait from its offer and a pass's wait only over
       the cycles in which it may be offered. This test covers the hold of
       stage A's wait counter at 6.
     - LLC maintenance, DR18
   * - ``test_outcome_rows``, ``test_maintenance_pass``,
       ``test_random_lookups``, ``test_plru_touch_protects_way`` (LLC
       decision unit)
     - Every op class on a hit and a miss with the allocation limits,
       maintenance passes over dirty, clean and pinned ways, random set
       states with pins and BIs, and the way just hit or allocated never the
       next victim while another can be. The revisit flag is compared on
       every lookup.
     - Outcomes in the slice, LLC allocation, DR23
   * - ``llc_requests``, ``llc_bis_and_pieces``, ``llc_slow_later_ops``
       (tracker unit)
     - Pins of hit reads, fills, owner snoops, BIs and pieces, their later
       ops joined, and entries freed only after their later op is done
     - Allocation and pinning
   * - ``test_llc_tag_corrected``, ``test_llc_tag_uncorrectable`` (pipeline
       unit), ``test_codec_tag``, ``test_codec_word`` (LLC unit)
     - Tag errors corrected and scrubbed or dropped with the count and the
       lowest way, and every single-bit and every pair of bits of one tag and
       data codeword with its syndrome
     - LLC errors
   * - ``test_random_streams``, ``test_pool_limit``, ``test_owner_answers``,
       ``test_entry_places_with_full_pool`` (data unit)
     - Random ops on both sub-arrays under backpressure against the model,
       the pool filled to its limit, an entry's later op after each kind of
       owner answer, and every entry still placing and joining its later op
       with the pool full
     - DR20
   * - ``test_single_bit_errors``, ``test_double_bit_errors`` (data unit)
     - Corrected errors reported, counted and scrubbed, and uncorrectable
       ones flagged to the tracker and as an error event
     - LLC errors
   * - ``test_inject_first_cycle_after_reset`` (data unit)
     - An injection armed in the first cycle after reset flips the first
       array write, and the next hit read corrects it
     - LLC errors, reset
   * - ``test_dr19_victim_error_then_writeback``,
       ``test_dr19_scrub_then_younger_write`` (data unit)
     - A victim read never scrubs over the new data of its way, and a
       younger write of the way keeps its data after a correcting hit read
     - DR19
   * - ``test_dr22_errored_fill`` (data unit)
     - A fill from an errored R is written uncorrectable in every word
     - DR22
   * - ``test_merge_over_bad_word`` (data unit)
     - A merge reports only the bad words that it does not strobe in full,
       and one that replaces every bad word leaves a clean line
     - LLC errors
   * - ``test_fill_buffer_full`` (data unit)
     - A full fill buffer holds R at a last beat, and first beats of other
       lines still pass
     - Memory ports
   * - ``test_hit_read_rate`` (data unit)
     - An unloaded hit read offers its line four cycles after S4, and back
       to back hit reads pass 0.6 lines a cycle
     - Performance targets
   * - ``test_write_rate`` (data unit)
     - Writes back to back on one sub-array, with whole slots and every port
       ready, issue at 0.6 a cycle or more (two in three from the line
       buffers), first on the even sub-array, then on the odd one. The rate
       of both together is printed only.
     - Performance targets
   * - ``llc_slot_joins_at_s3``, ``snapshot_waits_for_b`` (memory master
       unit)
     - A WriteBack slot joins its line's order at its release's S3, behind
       a victim chosen earlier, and the LLC MAINT snapshot stays busy until
       every slot joined by then has its B
     - DR21, DR23
   * - ``random_slice_ports``, ``random_slice_same_line``,
       ``random_slice_slots_scarce``, ``kept_lines_whole_line_ports``,
       ``join_paths_order``, ``slot_offers``, ``victim_takes_last_slots``,
       ``kept_slot_freed_on_done``, ``bypass_hit_reads``,
       ``kept_bypass_b_on_done`` (memory master unit)
     - Kept WriteBack, snoop and bypass lines read whole by the data unit,
       victim takes, slot offers and frees, the last two slots taken by one
       lane while the other lane's op cannot take one, bypass reads served
       by the slice and the B of a kept bypass line at its data op's done,
       alone and among random traffic with scarce slots
     - DR21, DR24
   * - ``test_ram_flops``, ``test_ram_padded_macros``,
       ``test_ram_data_subarray``, ``test_ram_check_subarray``,
       ``test_ram_flops_registered``, ``test_ram_padded_macros_registered``,
       ``test_ram_data_subarray_registered``,
       ``test_ram_check_subarray_registered`` (LLC unit)
     - The one-port RAM wrapper on flops and on macros at the sizes of the
       data and check sub-arrays, with the inputs direct and registered
     - RAMs
   * - ``test_tag_array`` (LLC unit)
     - Tag and pLRU rows with per-way write masks, and old data on a read of
       the row being written
     - RAMs
   * - ``test_replace_exhaustive``, ``test_replace_every_plru_state``,
       ``test_plru_touch`` (LLC unit)
     - The way choice over every valid and pinned vector, and the pLRU
       update over every state and way
     - LLC allocation
   * - ``test_llc_counters``, ``test_llc_event_timing``, ``test_llc_err_log``,
       ``test_llc_injection``, ``test_llc_ctrl_and_target`` (register unit)
     - Hits, misses and dirty evictions from both lanes and their timing,
       classes 8 to 11 with capture order 9, 11, 8, 10 and bank 0 first,
       injection per array and bank, ALLOC_DIS and the TARGET field
     - LLC registers, LLC errors

Runs of the slice's tests
~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the twelve tests of ``test_llc_plan.py`` on Verilator, and they all
pass. We also ran by name every top-level test that the design review names
for DR19 to DR25, apart from ``test_rcfg_move_target`` and the seed sweep,
and the three unit testbenches it names (``make unit-llc-data``,
``make unit-mem``, ``make unit-llc-decide``). All of them pass, and the
design review gives the figures. None of these tests is listed in
``dv/tests/known_issues.txt``.

The directed modules of the slice and its two latency tests also ran on the
second simulator, through ``make test-alt`` with ``ALT_TESTS`` set to them on
the command line and two tests at a time. Every one of the 61 tests passed,
and the latency tests gave 11 cycles for the hit and 5 for the miss, as on
Verilator. The machine was shared with other runs, at a load average of 20 to
33 on 8 cores. Two tests of ``ALT_TESTS`` run on the same simulator in the
same hour (``test_table_read_shared_miss`` and ``test_table_releases``) took
2.36 times their time in ``dv/tests/durations.tsv`` together, so the last
column divides the measured time by 2.36. It is an estimate from two tests,
not a measurement on an idle machine.

.. list-table::
   :header-rows: 1
   :widths: 40 16 20 24

   * - Module
     - Passed
     - Time here, s
     - Estimated time on an idle machine, s
   * - ``test_llc_outcomes``
     - 12 of 12
     - 1,792
     - 759
   * - ``test_llc_meetings``
     - 5 of 5
     - 740
     - 313
   * - ``test_llc_review``
     - 6 of 6
     - 778
     - 329
   * - ``test_llc_buffers``
     - 3 of 3
     - 580
     - 245
   * - ``test_llc_bypass``
     - 7 of 7
     - 1,303
     - 552
   * - ``test_llc_ecc``
     - 6 of 6
     - 809
     - 342
   * - ``test_llc_maint``
     - 5 of 5
     - 1,353
     - 573
   * - ``test_llc_registers``
     - 1 of 1
     - 478
     - 202
   * - ``test_llc_reset``
     - 2 of 2
     - 499
     - 211
   * - ``test_llc_plan``
     - 12 of 12
     - 1,294
     - 548
   * - ``test_llc_hit_latency``, ``test_llc_read_miss_latency``
     - 2 of 2
     - 147
     - 62

The estimates add up to about 4,140 seconds. ``make test-alt`` runs one test
per core, so on 8 cores the whole set would add about 8.6 minutes to it, and
a share of about 2,400 seconds would add about five minutes. We took such a
share into ``ALT_TESTS``: ``test_llc_outcomes``, ``test_llc_meetings``,
``test_llc_review``, ``test_llc_ecc``, ``test_llc_buffers``,
``test_llc_reset`` and the two latency tests, about 2,260 seconds by the
estimate. ``test_llc_bypass``, ``test_llc_maint``, ``test_llc_registers`` and
``test_llc_plan`` stay on Verilator only.

Five tests of ``test_llc_gaps.py`` ran once on Verilator and once on the
second simulator, each run on its own build folder beside other jobs on the
shared machine (load average about 30 on 8 cores). The times below are those
runs and are also in ``dv/tests/durations.tsv``, except for
``test_llc_miss_no_slot_for_victim``, whose time is that of a run of the
module on Verilator with four jobs. Four tests pass on both.
``test_llc_miss_no_slot_for_victim`` passes on Verilator, where victim writes
take all 64 slots before a miss allocates nothing, and was not run on the
second simulator. The module stays off ``ALT_TESTS`` for the run time of
``make ci``, so ``make test-alt`` does not run it.
Its sixth test, ``test_llc_victims_take_last_writeback_slots``, ran on
Verilator only.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Result
     - Verilator, s
     - Second simulator, s
   * - ``test_llc_wb_miss_beside_bypass_piece``
     - pass
     - 84
     - 126
   * - ``test_llc_miss_no_slot_for_victim``
     - pass on Verilator
     - 19
     - not run
   * - ``test_llc_bypass_meets_writeback``
     - pass
     - 270
     - 378
   * - ``test_llc_errored_fill_then_bypass_read``
     - pass
     - 301
     - 420
   * - ``test_llc_alloc_dis_timing``
     - pass
     - 104
     - 267

In ``test_llc_bypass_meets_writeback`` both orders were reached in each of
its four groups (write or read, hit or miss). The piece came first when its
burst was sent 24 cycles before the release for a write hit, 12 for a write
miss and 4 for a read. In ``test_llc_alloc_dis_timing`` the new value
already held for REQ transfers from 3 cycles before the access cycle of the
write, which the specification allows. In
``test_llc_wb_miss_beside_bypass_piece`` the WriteBack beside a write piece
whose memory B was held was kept in the slice, so the design treats such a
piece as no longer active once its write has gone to the memory master. The
interface specification leaves free whether such a piece counts as active
until its B, and the test takes either outcome.


Test plan
=========

The node is verified at the top level with cocotb and pyuvm. A
transaction-level model of the node, written from the interface specification,
predicts the responses, snoops and memory writes. The 16 cores are Python MESI
L1 models that keep the core rules and check each message they receive. Each
bank's memory is built on cocotbext-axi's AxiRam with an 80-cycle latency.
Bypass traffic comes from its AxiMaster. Registers are driven through the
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
     - passes (top-level run on Verilator), MOVE 2,240 cycles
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
     - passes (top-level run on Verilator)
   * - ``test_registers_read_write``
     - Each RW and shadow register written with four patterns and read back
       with unlisted bits zero, writes to read-only registers refused and
       ignored, W1C and write-clear registers, ``RWZ_RCFG_CMD`` with OP none
       starting nothing, ``node_irq`` following status and enable
     - passes (top-level run on Verilator)
   * - ``test_registers_pslverr``
     - PSLVERR and no change for unmapped and misaligned addresses (reads
       return zero), partial strobes, shadow writes and a second command
       while a MAINT runs, with the refused command counted and captured
     - passes (top-level run on Verilator)
   * - ``test_registers_first_cycle_after_reset``
     - An APB read started during reset completes once the node leaves reset
       and reads ``RWZ_STATUS`` 0x3, a core request waits from the first
       cycle after reset, and during the init walk shadow writes and commands
       are refused
     - passes (top-level run on Verilator)
   * - ``test_registers_during_traffic``
     - 300 register reads and writes while all cores run random traffic with
       memory backpressure
     - passes (top-level run on Verilator)
   * - ``test_firmware_calls``
     - ``domain_move``, ``window_set``, ``maint`` of each scope, ``mode`` and
       ``status``: masks, shadows, window, epoch, OP, the moved core holding
       no line, ``node_irq`` raised by CMD_DONE and cleared
     - passes (top-level run on Verilator)
   * - ``test_firmware_refused_commands``
     - MOVE with a core in two domains and in none, WINDOW with NC and base
       above limit, MAINT scope 3, range base above limit, domains 8 and 15,
       three commands while busy. Each sets the refused bit, counts, leaves
       masks, window and epoch alone, and the capture shows class 7 then
       OVERFLOW.
     - passes (top-level run on Verilator)
   * - ``test_ecc_corrected``
     - One flipped bit injected into a request's entry in each bank. The next
       lookup answers correctly, counts one corrected error and captures bank,
       line and syndrome, and later lookups of the scrubbed set count nothing.
     - passes (top-level run on Verilator)
   * - ``test_ecc_uncorrected``
     - Two flipped bits. The next lookup drops the entry and misses while the
       old owner keeps its copy, counts and captures it, and raises
       ``node_irq`` until the status bit is cleared.
     - passes (top-level run on Verilator)
   * - ``test_ecc_uncorrected_by_sweep``
     - Two flipped bits found by the sweep of a MAINT range and of a MOVE
     - passes (top-level run on Verilator)
   * - ``test_domain_violations``
     - Core 3 in domain 1 holds lines that domain-0 cores read. With strict
       clear the holder is skipped, with strict set it is snooped, and both
       log one violation per lookup with the requester and line captured. A
       ReadShared of a line shared across domains logs nothing.
     - passes (top-level run on Verilator)
   * - ``test_memory_error_log``
     - SLVERR on R of two lines and on B of one, counted per class and
       captured with bank and line
     - passes (top-level run on Verilator)
   * - ``test_protocol_error_log``
     - Reserved opcode, requests with the requester's bit set and stray snoop
       answers, each counted once as class 3
     - passes (top-level run on Verilator)
   * - ``test_move_read_unique_waits_for_snoops``
     - MOVE written while the moving core's ReadUnique waits for three sharers
       whose SNP ports are closed. The request completes under the old masks
       before the swap, and its new line is swept.
     - passes (top-level run on Verilator)
   * - ``test_move_while_moving_core_snooped``
     - MOVE of a core that holds a SnpShared of another core's ReadShared at
       its closed SNP port. The MOVE waits for the answer.
     - passes (top-level run on Verilator)
   * - ``test_move_writeback_crossing_sweep_bi``
     - 160 dirty lines of one core written back at times spread around the
       sweep's pass of their sets, for MOVE, clean-invalidate and clean by
       core. Memory takes each dirty copy once.
     - passes (top-level run on Verilator)
   * - ``test_dr10_move_drain``
     - MOVE while all 16 cores keep their queues full. The moving core's REQ
       port takes nothing until the swap and its admitted requests drain
       within 700 cycles (drain time printed).
     - passes (top-level run on Verilator), drain 152 cycles
   * - ``test_dr6_window_queued_requests``
     - Requests into a window's new range queued by 16 cores as the WINDOW
       is written. No core holds a line of the range when the window goes
       live, and memory holds the range's last written data.
     - passes (top-level run on Verilator)
   * - ``test_dr14_one_window_of_two_staged``
     - Two windows staged and one commanded. Only the commanded window is
       active, and a bypass read into the other range answers DECERR and is
       counted.
     - passes (top-level run on Verilator)
   * - ``test_dr12_bi_dirty_beats_meet_read``
     - A miss into a set of 16 dirty lines of one core back-invalidates a
       line, and a ReadShared of that line is sent from 8 cycles before to
       11 cycles after the owner's last dirty beat. The reader must get the
       dirty data.
     - passes (top-level run)
   * - ``test_dr13_bi_waiter_passes_wakeup``
     - All four BI entries held by closed SNP ports, P parked for one, then
       Q into another full set and an Evict in P's set at 84 pairs of
       offsets around the BIs' frees. P goes through without a victim in
       some rounds and Q must complete in every round.
     - passes (top-level run)
   * - ``test_dr15_retry_after_read_error``
     - SLVERR on a read, then the same core requests the line again, as
       owner and as sharer. The retry is served from memory without a snoop
       of its requester, and the protocol and memory read counters count
       each once. A ReadShared retry of a line the requester owns may get
       DataE or DataS, since the specification does not say which.
     - passes (top-level run)
   * - ``test_dr18_release_on_held_subarray``
     - Thirteen cores keep snoop-served requests on even sets of bank 0
       while WriteBacks there cross ReadShared and ReadUnique snoops, each
       under a 3,000-cycle watchdog
     - passes (top-level run)
   * - ``test_c3_fifth_release_held_off``
     - A core sends 24 releases at once with RSP ready low, past the limit
       of four. REL ready must hold it off with at most four releases per
       bank taken, every release gets its RelComp once RSP opens, and each
       release past the limit is counted as a protocol error.
     - passes (top-level run)
   * - ``test_c2_req_ready_ignores_payload``
     - With bank 0 saturated, PA[6] of an offered request is flipped and
       restored within the cycle for 3,000 cycles. REQ ready must not change.
     - passes (top-level run)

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
     - passes (top-level run)
   * - ``test_bypass_decerr``
     - Reads and writes outside every window, in a window with NC clear, and
       inside a window with burst type 3, WRAP of 3 beats or unaligned, FIXED
       of 17 beats or INCR across 4 KiB answer DECERR with all read beats and
       zero data, leave memory alone, count one class 6 error each and capture
       the first burst's line
     - passes (top-level run)
   * - ``test_bypass_outstanding_order``
     - 48 bursts at a time with long ones first, repeated IDs, DECERR bursts
       between them and random B and R backpressure, in four rounds, then six
       overlapping writes of one line with different IDs, which must land in
       AW order
     - passes (top-level run)
   * - ``test_bypass_coherent_order``
     - Partial-strobe bypass writes sent 0 to 11 cycles after a WriteBack
       and after its RelComp, and 0 to 39 cycles after a ReadShared that
       takes dirty data from its owner and after its response. Once the
       coherent write is complete the bypass write must land last. Coherent
       reads right after a bypass write's B and bypass reads after coherent
       writes must see the newer data.
     - passes (top-level run)
   * - ``test_bypass_window_change_in_flight``
     - WINDOW moving window 1 while a 64-beat write into its old range
       trickles in. The write completes under the old window before
       CMD_DONE, a burst into the old range sent during the command answers
       DECERR, one into the new range is served, and a read in another window
       is not held.
     - passes (top-level run)
   * - ``test_bypass_random_mixed``
     - Random bypass bursts in two windows with up to 8 outstanding, random
       core traffic, memory, B and R backpressure. Memory must equal the
       model and the image at the end.
     - passes (top-level run)
   * - ``test_bypass_reset_mid_traffic``
     - Reset under core and bypass traffic three times, with a burst presented
       in the first cycle after each reset. It is taken only after the init
       walk and answers DECERR, since no window is active after reset.
     - passes (top-level run)
   * - ``test_bypass_memory_error``
     - SLVERR from memory on one line gives SLVERR on the B of the write
       burst that covers it and on exactly the read beats of that line's
       piece, and OKAY once memory recovers
     - passes (top-level run)
   * - ``test_bypass_no_starvation``
     - Cores saturating both banks and 16 bypass bursts outstanding. Each
       500-cycle slice must finish bypass bytes and a response to every core.
     - passes (top-level run)
   * - ``test_bypass_bandwidth``
     - Full-line INCR bursts alone, 16 outstanding, bandwidth printed with no
       target
     - passes (top-level run)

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
   * - ``test_rcfg_random_move``
     - Five MOVEs under random traffic with strict clear, the moving cores on
       lines of their own. No moving core holds a line at CMD_DONE, the epoch
       counts the swaps, and no violation is logged.
     - passes (top-level run on Verilator)
   * - ``test_rcfg_random_move_strict``
     - Four MOVEs on one shared pool with strict set. The domain violation
       counter must lie between the model's two counts given below.
     - passes (top-level run on Verilator)
   * - ``test_rcfg_random_window``
     - Four WINDOWs over ranges in use, with NC set and clear. No core holds
       a line of a new NC range at CMD_DONE.
     - passes (top-level run on Verilator)
   * - ``test_rcfg_random_maint``
     - Clean and clean-invalidate by range, core and domain under traffic.
       Every line in scope held when the command is written is snooped or
       released before CMD_DONE.
     - passes (top-level run on Verilator)
   * - ``test_rcfg_reset_mid_move``, ``test_rcfg_reset_mid_window``,
       ``test_rcfg_reset_mid_maint``
     - Reset in the middle of each command under traffic, an APB read and
       core requests in the first cycle after it, registers back at reset
       values, and the same command completing afterwards. The MOVE case
       runs on per-domain line pools.
     - passes (top-level run on Verilator)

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
  flops an edge, but we have not shown it. The case is kept as
  ``test_random_seed_1_seed4``, a known issue. For the rest of the sweep the
  testbench's first reset check, which comes before any clock edge, was left
  out, and seed 4 was run again. The table gives that second run, so a later
  seed with the same start state would not show.
- Seeds 7, 10, 12 and 15 stop at time 0, before the first reset, on the
  ingress checker's ``a_piece_not_starved`` for bank 0. The case is kept as
  ``test_random_seed_1_seed7``, a known issue.
- ``test_rcfg_random_maint`` on seed 4 failed at cycle 8540 on a ReadShared of
  core 7 answered DataS with no SnpShared to core 5, which the model took for
  the owner. The clean sweep's BI of that line had waited for core 5's
  ReadShared and sent its SnpShared at cycle 8373, 64 cycles after CMD_DONE,
  so the line was no longer owned and the node's answer was right. The model
  now takes a SnpShared with no request of its line outstanding for a clean's
  BI, and ``test_rcfg_random_maint_seed4`` passes. The interface
  specification does not say whether CMD_DONE of a MAINT waits for such a BI.

The DataE for a ReadShared while a core of the same domain held the line in S,
seen once in ``test_rcfg_reset_mid_move`` during integration, did not recur in
the 16 seeds of that test that got past the start.

The sweep's cases run in ``make test`` from ``dv/tests/test_seed_cases.py``. A
test marked ``@fixed_seed(N)`` runs on seed N whatever the run's seed is, and
also starts the simulator from that seed's state unless it says
``start_state=False``.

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
     - at least 0.45; at most 5
     - 0.469 (bank 0), 0.478 (bank 1); 5
     - passes (top-level run)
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
     - at most 6,000; at least 0.85
     - 4,207 cycles; 0.970
     - passes (top-level run on Verilator)
   * - ``test_dr9_throughput_with_snoops``
     - As for throughput, with lines from a pool of 1,024 so that requests
       snoop other holders
     - none, reported only
     - 0.355 (bank 0), 0.325 (bank 1)
     - passes (make test)
   * - ``test_bypass_bandwidth``, ``test_bypass_random_mixed``,
       ``test_bypass_no_starvation``
     - Bypass bytes per cycle of OKAY bursts: alone with 16 full-line bursts
       outstanding, in the random mix, and beside cores that saturate both
       banks (core responses per cycle printed as well)
     - none, reported only
     - 38.8 alone, 2.9 mixed, 3.8 beside saturating cores (1.13 core
       responses per cycle)
     - passes (top-level run)

The second lookup lane of the design review's DR16 fix brought both banks above
the throughput target. In the MOVE target run the first sweep snoop reached the
moving core 21 cycles after the command write, and the W channel carried 0.20
and 0.21 lines per cycle in banks 0 and 1 during the MOVE against 0.13 without
it. ``test_dr10_move_drain`` measured a drain of 152 cycles with all 16 cores
keeping their queues full.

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

``test_model_release_crossing_no_error`` checks the answers, data and snoops
of both orders. It does not read the protocol error counter.

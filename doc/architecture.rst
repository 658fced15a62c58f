Ruwenzori-SF architecture notes
===============================

The node is two identical banks behind a shared front end. A line belongs to
bank PA[6]. Each bank has its own snoop-filter pipeline, transaction tracker,
snoop engine, last-level cache slice and memory master, and owns one AXI4
master. Ingress, domain
decode, the response router, the bypass unit, the reconfiguration engine, the
sweep walker and the register block serve both banks. Everything runs on one
clock with one active-low asynchronous reset, synchronized once at the top,
and all widths derive from the build's configuration package.

::

   16 cores: REQ REL SRSP in, SNP RSP out        bypass AXI4 slave       APB4
          |                                           |                    |
   rwz_ingress  <--- line pieces ---------------- rwz_byp           rwz_regs: irq,
   rwz_decode (domains, windows)                      |             error log, counters
          |                                           |                    |
   +--------------- rwz_bank (x2) -------------------------+        rwz_rcfg
   | rwz_sf_pipe    traffic lane + second lane, tag/pLRU,  |<------ rwz_sweep
   |                LLC tags and decision                  |
   | rwz_trk        entries, hazard CAM, BI entries, pins  |
   | rwz_snp_eng    multicast, answers, forwarding         |
   | rwz_llc_data   LLC data arrays, queues, fill buffer   |
   | rwz_mem_master read queue, line data, writeback ------+--> memN AXI4
   +-------------------------------------------------------+
          |
   rwz_rsp_router  RSP and SNP to the 16 cores

Units
-----

Every unit below is built and wired at the top level.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Unit
     - Per
     - Job
   * - ``rwz_ingress``
     - node
     - Core ports, per-core per-bank request queues, bank arbiters over the
       16 cores and the bypass unit, range holds and drain priority, release
       staging with the RelComp-space hold, snoop-answer routing
   * - ``rwz_decode``
     - node
     - Active domain masks and windows, per-core domain, strict bit. Swaps all
       masks, or copies one window, in one cycle.
   * - ``rwz_sf_pipe``
     - bank
     - Stage A choice for two lanes, tag and pLRU arrays, lookup, eager
       update, SECDED with per-way error counts, replacement, sweep passes,
       ECC injection, LLC tags, pLRU and decision
   * - ``rwz_trk``
     - bank
     - Tracker entries, hazard CAM with two search ports, replay, BI entries,
       sweep BIs, bypass pieces, completion, reconfiguration status, LLC pins
       and later ops
   * - ``rwz_snp_eng``
     - bank
     - Per-target snoop sends, answer collection, dirty-data forwarding,
       release-seen bits for two release lanes
   * - ``rwz_llc_data``
     - bank
     - LLC data arrays of both sub-arrays, one in-order op queue each, fill
       buffer, SECDED per word, scrubs, data ECC injection
   * - ``rwz_mem_master``
     - bank
     - Read queue, AXI IDs, line-data buffer, writeback buffer with strobes,
       per-line order, bypass beats
   * - ``rwz_rsp_router``
     - node
     - Responses and RelComp to the cores, release accounting, SNP merge of
       the two banks
   * - ``rwz_byp``
     - node
     - Bypass AXI4 slave, window check, burst cutting into line pieces,
       in-order B and R
   * - ``rwz_rcfg``
     - node
     - MOVE, WINDOW and MAINT sequences, holds, epoch
   * - ``rwz_sweep``
     - node
     - Init walk after reset, set walk of both banks for MOVE, WINDOW and
       MAINT
   * - ``rwz_regs``
     - node
     - APB4 slave, shadow masks and windows, commands, interrupt, error log
       and counters, ECC injection control, LLC registers and their own error
       log

Line address fields
-------------------

A line address is PA[39:6]. Bit 0 of it selects the bank. The next SET_W bits
are the set, and the rest is the tag. Set bit 0 selects the sub-array (even or
odd sets) and the remaining set bits give the row in the sub-array.

.. list-table::
   :header-rows: 1

   * - Build
     - SET_W
     - Tag bits
     - Entry bits
     - Codeword bits
     - Rows per sub-array
   * - full
     - 10
     - 23
     - 41
     - 48
     - 512
   * - layout
     - 8
     - 25
     - 43
     - 50
     - 128
   * - formal
     - 2
     - 31
     - 37
     - 44
     - 2

An entry is valid, owned, tag and presence vector. The codeword adds six
Hamming bits and an overall parity bit.

Pipeline
--------

Each bank's pipeline has two lanes through the same four stages. The traffic
lane takes new requests, replays, bypass pieces and releases. The second lane
takes releases and sweep passes. The two lanes always work on different
sub-arrays, because each sub-array has one read and one write port, and the
pipeline never stalls. The cycles below are for a request whose REQ transfer
is in cycle 0. The ingress queue head is a flop and feeds stage A directly,
because the AR path has no slack.

.. list-table::
   :header-rows: 1
   :widths: 8 8 84

   * - Stage
     - Cycle
     - Work
   * - A
     - 1
     - Pick the op of each lane. A new request takes the tracker entry
       offered with the credit. The strict bit and the domain masks are read
       here for new requests and replays.
   * - S1
     - 2
     - Tag and pLRU read address presented. CAM search sent to the tracker,
       one search port per lane. The requester's domain mask is picked from
       the masks read in stage A.
   * - S2
     - 3
     - Read data arrives. SECDED check and correction of all 16 ways.
       Forwarding of the ops two and three ahead on the same set. Choice of
       the merge source for S3.
   * - S3
     - 4
     - Merge of the op directly ahead. Tag compare, outcome, victim choice,
       domain masking, park decision. A clean miss or a bypass read piece
       loads the memory read.
   * - S4
     - 5
     - Check bits made for the ways written. Write of changed and corrected
       ways and pLRU. One tracker update per op and lane. RelComp for a
       release.

ARVALID rises in cycle 5 when the memory master's read queue is empty.

Stage A
~~~~~~~

In the traffic lane a replay goes ahead of a new request. A release is placed
by these rules:

- When the traffic lane holds a replay or request on the other sub-array and
  no sweep pass wants the second lane, the release goes to the second lane.
- Otherwise it takes the traffic lane ahead of the replay or request. After
  two releases in a row there, a waiting replay or request gets the next
  slot.
- When the traffic lane is idle, the release takes it.

Sweep passes come from the walker on both sub-arrays of the bank. A pass takes
the sub-array that the traffic lane leaves free, ahead of a release, and no
pass is taken in the cycle after a pass. Two cases take the traffic lane's
sub-array instead:

- The walker marks a pass urgent (``swp_pipe_pass_force``) when its cursor has
  reached the lag limit. An urgent pass is taken in the first cycle it is
  offered. When both sub-arrays have one, the sub-array that did not get the
  last pass goes first and the other follows at the next pass cycle.
- A pass that has waited 6 cycles takes its sub-array when the other
  sub-array has no pass.

The request or replay for that sub-array then waits, and the traffic lane
carries only a release on the other sub-array, still at most two in a row.
The pipeline checker asserts that a release offered is taken within 3 cycles,
whatever the traffic. This bound (DR18) matters because entries waiting on a
release's notification, and the BIs behind them, would otherwise hang while
requests keep the traffic lane on one sub-array. An urgent pass delays a
release of its sub-array by one cycle, and the cycle after a pass has none, so
the bound is unchanged. The checker also asserts that the walker gets a pass
within 7 cycles in which one may be offered.

A release, request or replay is offered once its sub-array's LLC data pool has
room for it (an Evict needs none). A pass of an LLC MAINT also waits for room,
while a filter sweep pass needs none. The checker's release bound counts from
the offer, and its pass bound counts only the cycles in which a pass may be
offered, so neither counts the time that the pool holds an op back. Stage A's
own count of 6 includes those cycles and is never below the checker's count.
A pass that reaches 6 while its pool has no room is taken in the first cycle
with room, so stage A forces a pass no later than the checker requires. The
count holds at 6 only while the pool holds every waiting pass back, which the
bank cover module asserts (``a_pass_wait_never_holds``).

The LLC port checker bounds the time that the pool holds an op back. While an
op waits, its sub-array's pool stays without room for at most 325 cycles. That
is the whole data queue of 80 ops at 4 cycles an op, after the 4 cycles in
which the places already taken come back.

The unit testbench measured 0.791 requests and 0.439 releases per cycle in one
bank under random traffic (``test_lane_capacity``, ``make test``).

Forwarding windows
~~~~~~~~~~~~~~~~~~

An op writes the RAM in its S4, and a RAM read of the address being written
returns old data. An op k places behind another on the same set therefore
reads stale data for k = 1, 2 and 3:

.. list-table::
   :header-rows: 1

   * - Distance
     - Where the newer op is when the older op writes
     - Fix
   * - 1
     - S3
     - S3 merges the older op's S4 register at its input
   * - 2
     - S2
     - S2 forwards from the S4 register
   * - 3
     - S1 (reads old data)
     - S2 forwards from a copy of the write kept for one more cycle

Forwarding covers tag, presence, owned, sharer counts and pLRU, and the LLC
ways and LLC pLRU. Since each sub-array takes at most one op per cycle, the
sources are kept per sub-array and can come from either lane. The S4 source
for each sub-array is chosen a cycle early. Parked ops write nothing, so they
are never sources. A bypass piece reads the filter row but checks and writes
only its LLC ways, so it is a source for the LLC part alone. The ops behind it
take the filter part from the next older source or the RAM and still check the
filter ways that the piece left unchecked. Only the traffic lane writes the
filter's pLRU.

The set state that moves down the pipeline and is forwarded holds entries
without check bits. S2 drops the check bits after correction, and S4 makes
them again for all 16 ways at each sub-array's write port, so a scrubbed way
is written with the same codeword as its correction.

Replacement
~~~~~~~~~~~

An invalid way is used first. Otherwise only the half of the set that the pLRU
root marks as older is considered. Within it the ways with the fewest sharers
are kept, and the pLRU subtree restricted to them picks one. A line filled by
the last miss sits in the younger half, so the next miss cannot evict it.
Lookups that hit or allocate make their way most recent. Releases and sweeps
leave pLRU alone.

Sweep passes
~~~~~~~~~~~~

A pass reads one set and selects the valid ways in the sweep's scope (a page
range, one core or a domain's cores, clean or clean-invalidate). It handles
the lowest selected way, which creates at most one BI. The pass asks for a
revisit of the set when more selected ways remain, or when the tracker had no
sweep BI entry for it (``trk_pipe_swp_bi_avail_s3`` low). The walker queues the
revisit, and in a filter sweep it offers the revisit only while the tracker
shows room for a sweep BI (see Sweep BIs).

SECDED errors
~~~~~~~~~~~~~

S2 corrects single-bit errors in all 16 ways and flags double-bit ones. A
corrected way is written back in S4 even if the op does not change it. An
uncorrectable way is left out of the hit check and written invalid in S4.

Each lookup reports its corrected ways and its uncorrectable ways on separate
outputs, each with the number of bad ways and the fields of the lowest one.
The second lane has its own two outputs, so a bank has five error sources.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - ``pipe_err``
     - Report
   * - 0
     - Traffic lane, corrected ways
   * - 1
     - Traffic lane, uncorrected ways
   * - 2
     - Second lane, corrected ways
   * - 3
     - Second lane, uncorrected ways
   * - 4
     - Policy, one per lookup (a domain violation ahead of a protocol error)

A set state taken from forwarding is not checked again.

Timing
~~~~~~

S2 and S3 are the long stages. These choices keep them inside the 2,777 ps clock
at the slow corner:

- The check bits are made in S4, so S3 ends at the new entry.
- S2 decides whether S3 merges and from which lane. The decision sits in one
  select flop per way and lane, so the merge is one AND-OR level and no
  select drives more than one way.
- The traffic lookup takes the hit entry with an AND-OR over the one-hot hit
  vector. The victim is chosen one-hot as well: every pLRU node is decided at
  once and a way wins when each node on its path points toward it. The
  second lane picks its way with a one-hot lowest-bit search.
- The traffic victim is chosen three times, on the read state and on the S4
  state of each lane, each straight from its flops, and the merge selects
  then pick one result. The selects fan out to every bit of the set, so the
  victim choice does not wait behind them.
- The second lane's page range compares are balanced trees of greater and
  equal pairs. Its new sharer count comes from the chosen way's count, or
  from a way choice by core alone, so the range compares do not feed the
  adders.
- S2 counts sharers on the raw read, beside the SECDED check, and moves the
  count by one where the correction flips a presence bit. It captures the
  lowest bad way of each error class, and S3 counts the bad ways.
- Stage A keeps all 16 domain masks for S1 rather than picking one by the
  request's core index, which comes late out of the ingress arbiter.
- Each lane registers both of its stage A candidates in every cycle, the
  release and its own other op, and S1 selects between them by a registered
  pick. The pick comes late out of the release arbitration, so it loads one
  flop rather than the enable and select of every op bit.
- The pLRU write mask comes from one flop per slot, decoded in S3, and the
  walker's init rows are registered before the write ports. The first op
  still reads after the last init row is written.
- The pLRU array returns whole words and each lane picks its set with its own
  row bits in S2.

With these, ``make synth`` gave the pipeline a worst setup slack of +43.5 ps
in bank 0 and +39.6 ps in bank 1 (ideal clocks, before repair) on the
released RTL. With the LLC slice the traffic lane's S3 is longer, and the
pipeline still misses before repair, although the layout estimate meets the
clock (README, Known issues).

ECC injection
~~~~~~~~~~~~~

An armed injection flips the mask bits in the RAM write of the next request
that writes its own line (a hit or a new entry), and the pipeline then pulses
``pipe_reg_inj_done``. The forwarded copy of that write stays clean, so a
same-set op within three cycles that rewrites the way writes the clean
codeword over the flip.

Tracker
-------

The last 4 entries of a bank (60 to 63 in the full build) are kept for
back-invalidations of traffic evictions, and the others are general. The
credit to stage A is "a general entry is free", and the offered entry is a
registered choice that changes after each allocation.

The credit comes from registers too, because stage A's lane choice depends on
it and the release ready leaves the bank from that choice. Each cycle the
tracker finds whether one and whether two general entries will be open in the
next cycle, once with and once without the entry that stage A admits in this
cycle, and stage A's late admission valid picks which pair is loaded. The
entry freed in the cycle comes from the free pick late in the cycle, so it is
added as a count of one, which is exact because one entry frees per cycle.
The registered credit is therefore the same as one taken from the open
entries in its own cycle, and no credit is lost after a free.

Stage A's admission is registered at the tracker's input and written into the
entry (state, line, age, requester fields) in the next cycle. This keeps the
queue heads, the bank arbiter and stage A's lane choice off the 64 entries'
write enables. The admitted op is in S1 in that cycle, and its own search is
refreshed against the write, so it sees the same CAM as before. Until the
write, the entry is left out of the credit, the offered entry and the KEPT
pick. The requesting-core status counts it from the admission register, and
the range status compares its page from stage A's offer, so neither status
shows an admitted entry later than it would with a direct write.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - FREE
     - Unused
   * - KEPT
     - Free, but held for the next sweep BI while a sweep runs
   * - WAITING
     - Allocated at stage A, or replayed, with its lookup in flight
   * - PARKED
     - Lookup refused, registered at S4, waiting for a wake-up
   * - ACTIVE
     - Lookup done (request or bypass piece), or born at S4 (BI), until
       completion

An entry is a request, a bypass piece, a traffic BI or a sweep BI. Completions
are registered, and one general entry is freed per cycle.

Hazard decision
~~~~~~~~~~~~~~~

A request or bypass piece in S3 parks when an ACTIVE entry holds its line, or
an older WAITING or PARKED entry of its line exists. A request also parks when
it needs a victim and no BI entry may be given to it. The tracker answers for
the op in S3 in the same cycle. The answer must include all activations,
allocations, BI births and frees since the op's S1 search, so the tracker
keeps a small record per op in S1 to S3. The second lane's search is carried
from S1 to S4 the same way and refreshed against admissions and births, and
its release notification reaches ACTIVE entries through the second
release-seen lane.

Wake notes
~~~~~~~~~~

An op in flight records each free of an entry of its line and each BI free
between its search and its S4. If it parks with such a record it is queued for
replay at once. Otherwise, when an entry frees, the oldest PARKED entry of that
line becomes ready. Only PARKED entries replay, so an op is never replayed
twice. A replay goes back to WAITING when stage A takes it.

Stage A's ready for the replay comes late in its cycle, so we register the
take and write WAITING into the entry in the next cycle. In that cycle the
entry is already counted as WAITING by the CAM, the status and the wake and
offer picks, which therefore see the same states as with a direct write.

The replay offer is a register as well, with the entry's fields. The oldest
ready PARKED entry is picked in one cycle and offered to stage A from the
next, and an offer stays until stage A takes it. In the cycle of a take the
pick leaves out the entry being taken, so replays can still go one per cycle.
A replay therefore reaches stage A one cycle after its entry becomes ready,
which is a cycle later than with a direct offer. The wake and BI rules below
are unchanged.

BI entries
~~~~~~~~~~

An op that parks for want of a BI entry takes a claim, and keeps it through its
replay until its lookup proceeds. A BI entry may be given to an op in S3 only
when one is free and no older entry holds a claim, so a freed BI entry is kept
for the oldest claimant even while that claimant is being replayed, and BIs go
out in age order. While a BI entry is free, the oldest claimant that is parked
is queued for replay. This is a level rather than an event, so a claimant whose
replay no longer needs a victim (a release emptied a way meanwhile) drops its
claim on proceeding and the next claimant is woken. A claimant whose replay
parks on a line hazard instead also drops its claim, so it cannot keep a free
BI entry from the claimants behind it (DR13). The pipeline model found the
first three rules necessary (a lost wake-up, a younger op overtaking a
replaying claimant, and a claim left unused), as its notes describe.

A BI is born ACTIVE at the S4 of the op that chose the victim, with the
victim's line, presence vector and owner. It starts its snoops only when no
ACTIVE request entry holds its line, so a requester always has its data before
it is invalidated. Traffic BIs snoop with SnpInvalid, and a sweep BI takes its
snoop opcode from the pass. A BI completes when all answers and awaited
releases are in and dirty data is in the writeback buffer. BIs depend only on
snoop answers, releases and writeback-buffer space, none of which waits for
requests, so they always finish and parked lookups always replay.

A clean, or a clean-invalidate by core or domain, leaves its line in the
filter, so a victim choice can take that line while the sweep BI still
snoops. To keep a core from holding two snoops of one line, every BI waits for
the entries that hold its line at its birth. The birth compare counts the
ACTIVE request and the sweep BI of the line into a 2-bit count per BI entry,
and each later free of the line (the registered free compare that also wakes
parked entries) takes one off. The BI may snoop once the count is zero. No
new holder of the line can appear behind a BI, because requests of the line
park behind it, so the count only falls.

Sweep BIs
~~~~~~~~~

Sweep BIs use general entries, at most 8 per bank. The sweep walker tells
both trackers that a sweep runs (``swp_trk_sweep_active``), from the cycle
after its start until every pass, revisits included, has left S4. From the
first cycle of the flag, one free general entry is KEPT for the next sweep BI,
and the credit is withheld from the last free general entry, so the next freed
entry goes to the sweep ahead of new requests. With a free entry, the KEPT
entry is picked and cleared in the snoop engine within two cycles, before the
first pass reaches S3, so the first pass of a sweep can get a BI. The KEPT
entry returns to the credits in the first cycle the flag is low, which is the
cycle the walker reports the sweep done. Whether an entry is KEPT is also held
in a flop of its own, loaded from the next states, so that the sweep birth and
the want of a kept entry, which the credit depends on, do not search the
entry states.

The tracker also tells the walker whether a pass taken now would find room
for a sweep BI (``trk_swp_bi_free``, from a flop). The flag is high when the
sweep BIs after this cycle's births and frees, with one more for each sweep
pass in S2 or S3, are fewer than 8, and no sweep pass is in S1. Each of those
passes may still take an entry ahead of the pass taken next cycle. The S1
term is there because a pass two cycles behind a birth reaches S3 before the
next kept entry has been cleared. The flag counts every pass, since the
tracker cannot tell before S3 whether a pass needs a BI, so it errs towards
holding a revisit back. The tracker checker keeps its own history of sweep
passes in S1 and checks the flag against it and the entry states.

Bypass pieces
~~~~~~~~~~~~~

A bypass piece takes a general entry with a credit and orders in the CAM like
a request, but its lookup changes nothing in the filter. A write piece gets
``trk_byp_wr_go`` one cycle after it turns ACTIVE, and completes when the
memory master reports both beats in the writeback buffer. A read piece
completes on its ``mem_trk_rd_done``. Pieces send nothing to the router.

Completion
~~~~~~~~~~

A request is ready to respond when its snoops are done (or it had none), no
memory read is pending and, when it needs data, the data is in its line-data
slot. When the snoop finishes without data and no read left in S3, the tracker
issues the read itself. These deferred reads wait in a two-entry queue, and
the oldest wanted read is loaded whenever a slot is free. The memory master's
ready moves only the queue's head, which keeps the S3 read valid behind it off
the 60 entries' flags. It offers the response to the router only for a core
whose output buffer can take it, and frees the entry when the core accepts the
last beat.

LLC pins and later ops
~~~~~~~~~~~~~~~~~~~~~~

Every entry, the reserved BI entries included, has an LLC pin bit and way. The
S4 update writes them for the entry that activates (``llc.pin``), for the BI
that it creates (``llc.bi_pin``) and for a sweep BI of the second lane. The
pinned set is the set of the entry's line, and the pin ends when the entry
frees.

Each lane's search also returns the pinned ways of its set
(``trk_pipe_llc_pinned_s3`` and ``trk_pipe_llc_pinned2_s3``), with the same
timing as the hazard answer. S1 compares the set of every pinned entry, as the
CAM compares lines. S2 collects the ways of the matching entries, adds the
pins written by the S4 updates of the S1 and S2 cycles, and registers the
answer for S3. The answer therefore holds every pin of the set as registered
at the start of S3, and a pin that ended since the search may still show. The
pipeline adds the pins of the op directly ahead and those made in its own S3.

An entry whose update sets ``llc.later`` has exactly one later op, which it
joins to the data unit on ``trk_llc_join`` once its data or answer is in.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Entry
     - Join
     - Ends on
   * - Request that fills
     - None, the fill buffer joins the fill
     - Write done of the fill
   * - Request that snoops an owner on a hit
     - WRITE with the kept slot after a done with dirty data, READ after a
       done without data when the line is needed, otherwise CANCEL
     - Write done, the hit read's done, or the cancel
   * - BI that hit
     - WRITE with the kept slot after a done with dirty data, otherwise
       CANCEL
     - Write done or the cancel
   * - Bypass write piece that hit
     - MERGE with the kept slot
     - Merge done

The snoop's done and the memory master's note of the kept slot
(``mem_trk_wb_kept``) come in either order, and a WRITE or MERGE waits for
both. Joins leave from a register, one per cycle, lowest entry first. A done
ends the later op only when it names the entry and comes from the entry's own
place (``pool`` clear). The data unit reports a merge with its read done, and
the tracker takes a merge done from either bus.

An entry frees only after its later op has ended, and a cancel ends it in the
cycle in which the join leaves. A request therefore frees once the requester
has taken its response and its later op has ended, a BI once its snoops and
its later op are done, and a write piece that hit on its merge done alone (a
``mem_trk_byp_wr_done`` for it is ignored). While a BI waits for its write,
its targets still count in ``trk_rcfg_snp_cores``.

A request with ``llc.read_hit`` takes the slot write of its hit line (the
``llc_mem_ldb`` handshake, which the tracker also sees) as it would take
``mem_trk_rd_done``, and its error flag goes into the response. The write
marks the data in the slot in that cycle, a cycle ahead of the data unit's
done, so the response is picked in the next cycle and the router's read of
the slot, a cycle after the pick, finds the line. The done
(``llc_trk_rd_done``, kind HIT_READ) still ends an entry's later op. Its snoop start asks for no data,
and an answer without data starts no memory read. A bypass read piece that hit
still completes on ``mem_trk_rd_done``, which the memory master sends once it
has passed the line on. The snoop start of a request that snoops an owner on a
hit, and of a BI that hit, carries ``llc_keep``, and the snoop engine marks
the entry's dirty beats with it. ``trk_byp_wr_go.llc_keep`` marks a write
piece that hit.

Reconfiguration status
~~~~~~~~~~~~~~~~~~~~~~

The tracker gives the reconfiguration engine three registered statuses.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Status
     - High or set while
   * - ``trk_rcfg_range_busy``
     - A live entry of any kind has its line's page in a valid range, or a
       sweep BI is live in any page. It is held high for TRK_ENTRIES + 1
       cycles after a range changes, while each entry's in-range bit is
       recomputed, one entry per cycle.
   * - ``trk_rcfg_req_cores``
     - A core has a request entry in any state
   * - ``trk_rcfg_snp_cores``
     - A core is a target of a snoop not yet answered, including BIs that
       wait to snoop. The whole target vector stays until the snoop is done.

Snoop engine
------------

Per entry the engine holds the targets still to send, the answers still due,
opcode, line, owner, a release-seen bit per core, and whether data reached the
slot. Each target's SNP is offered on that core's port on its own and held
until taken. Answer beats come in by tag. Data for an entry that wants it goes
to the line-data slot through a registered write, and dirty data also goes to
the writeback buffer through a 2-entry output queue (``rwz_shift_queue``). A
clean beat is always taken, and a dirty beat only while the writeback queue
has room, whether or not it goes to the queue. The ready is then the queue's
registered room or the beat's dirty bit, and the answer decode stays off the
ready output. The queue drains into the writeback buffer without waiting on
any request, so answers are always sunk. An entry reports done only after its
dirty beats have left the engine.

An owner's answer without data ends its wait unless it is RELEASE_PENDING with
the owner's release-seen bit clear. That case waits for the release op, which
sets the bit. Release-seen comes from both lanes, on two ports per cycle.
Answers that no entry expects are logged and dropped whole.

The queue and the registered writes cut the path from the answer staging in
ingress through the engine into the writeback buffer's dependency registers,
at the cost of one cycle on each snoop answer.

The tracker's alloc, start and release-seen inputs are registered together on
entry, so they keep their order and the tracker's late selects reach only those
flops. This costs one cycle between a lookup and its first SNP, and one cycle
on the done report. Each core's offer picks the next entry round robin over
groups of eight entries and then within the group, so no priority chain is
wider than eight entries. The done pick is built the same way.

Memory master
-------------

Reads come from S3 (always taken, first priority) and from the tracker
(valid/ready) and share one read queue. An S3 read loads the AR register
directly when the queue is empty and AR is free. ARID is the tracker entry.

The S3 valid arrives late in its cycle, so it drives only a few flops: the AR
valid, an AR register of its own for direct S3 reads, and an arrival stage. The
arrival stage writes the read into the per-entry queue state one cycle later.
The write-order check and the decision to go direct are still made in the
arrival cycle. A read in the arrival stage that may issue and finds no queued
read ready goes to AR from the stage, ahead of new arrivals, so a queued read
costs no extra cycle when AR is free. A B of the awaited write in the stage
cycle clears the wait as the read is written.
R beats pass through a small FIFO, so ``rready`` comes from flops. A beat is
written to its entry's slot at the index given by RLAST, so reads of different
IDs may interleave, and the last beat tells the tracker.

The line-data buffer is two 64 x 256 arrays, one per beat, so a memory beat
and a snoop beat are written in the same cycle unless they carry the same beat.
Then the snoop beat goes first and the R beat waits in the FIFO for a cycle.
The router reads a whole line in one cycle, so each bank can hand the router
one response per cycle.

The writeback buffer has three writers: WriteBack data from ingress, dirty
snoop data and bypass write beats. Every writer's beat is registered in a
beat stage before it enters the buffer, and the per-line dependency logic
works from that registered state, so a write takes one more cycle. The buffer
has one RAM per beat, each entry a beat and its 32 strobes (2 x 64 x 288
bits), so the data unit reads or writes a whole line in one cycle while W and
the writers move one beat per cycle. A slot is taken on beat 0, a full line
leaves as one AW and two W beats with AWID = slot, and a slot that went to
memory frees on B. WriteBack and snoop data carry all strobes set, and bypass
beats carry theirs to the AXI write as they are.

Free slots are picked a cycle ahead into three registers: one per S3 lane
(``mem_pipe_wb_free``, ``mem_pipe_wb_slot``) and one for the beat writers
(its slot is ``mem_ing_wb_slot``). A register reloads only when its slot is
taken, so no slot is handed out twice and the late S3 take valid only
selects which register loads. The three picks are the lowest free slot, the
highest and the lowest of the upper half, each found by groups of eight and
side by side. With a second-lowest pick behind the lowest, a synthesis of the
layout bank missed the clock by 266 ps on this reload. With the parallel
picks the memory master had 75 ps to spare before repair.

The lane registers take the picks ahead of the writers' register, and once
no other slot is free the writers' slot moves into an empty lane register.
The writers therefore use at most 62 slots at a time, and the last two free
slots stay with victims and LLC maintenance writes. A lane whose register is
empty is offered the other lane's slot while the other lane's S3 op cannot
take one (``pipe_mem_wb_may_take_s3``, from the op's registered kind: a
request, a WriteBack or an LLC maintenance pass). When both lanes hold such
an op, each is offered only its own register, so one slot never goes to both.
The offers and the register that a take empties depend only on registers and
the take valid.

A slot joins its line's memory write order in one of three ways:

- on arrival, for snoop and bypass data that is not kept for the slice,
- at the S3 of its release (``pipe_mem_wb_join_s3``), for a WriteBack, whose
  beats always arrive kept,
- at the S3 that takes it (``pipe_mem_wb_take_s3``), for a dirty victim or
  an LLC maintenance write, whose line follows on ``llc_mem_wb_wr``.

S3 joins and takes pass a join stage register, as beats pass the beat stage,
and up to three slots join in a cycle in the order beat stage, lane 0, lane 1.
A slot that never joins is kept. The data unit reads it once through
``llc_mem_wb_rd`` when it holds its whole line, and the slot frees at the
data unit's done of the write or merge that read it. A kept snoop or bypass
line is named to the tracker on ``mem_trk_wb_kept`` once both beats are in.

The slot for the next AW is picked one cycle ahead, round robin over groups of
eight slots and then within the group, and held in a register until AW is
free. The pick therefore reaches only that register and not the AW address
mux, at the cost of one cycle between a slot becoming ready and its AW. A
picked slot stays ready, since only its own AW clears that, and it is left out
of the next pick. Writes of different lines may leave in any order, because a
write of a line still waits for the B of the line's earlier write.

A read or a joining write of a line waits for the B of any earlier joined
write of that line still in the buffer, so one line's accesses leave in the
order they arrived or joined, and different IDs need no ordering at the
memory. A read is checked where it arrives, at the read queue or in S3's cycle
on the direct AR path, against every joined slot then held and against the
beat and join stages. A BI whose dirty beats reach the buffer after the read's
S1 is therefore still seen (DR12), and so is a victim taken in the S3 just
ahead. A write that meets a read in the read queue's arrival stage when it
joins waits for that read, as for any earlier read of its line. Kept slots
take no part in either check.

The data unit's read of a kept slot takes both beat RAMs, so the W read waits
a cycle, and after a W read was refused the data unit waits one cycle. A
victim line is written in a cycle with no staged beat, and after a refused
victim line no new writer line starts until it is in. When
``rcfg_mem_wb_snap`` pulses, the joined slots are copied to a snapshot, each
bit clears on its slot's B, and ``mem_rcfg_wb_snap_busy`` is high while any
bit remains.

Bypass pieces use the same ports. The memory master reports
``mem_trk_byp_wr_done`` two cycles after the handshake of a write piece's
second beat, and ``mem_byp_b`` two cycles after that write's AXI B. A kept
piece sends ``mem_byp_b`` after the data unit's done of the op on its slot,
with that done's error flag, and a B from memory goes first when both are due.
R beats of a read piece skip the line-data buffer and go to the bypass unit on
``mem_byp_r``, which has no ready because the bypass unit reserves space
before it issues the piece. R errors and B errors are reported on two error
ports (classes 4 and 5).

Every coherent R beat passes the data unit on ``mem_llc_r`` as it goes into
its slot, and waits for ``llc_mem_r_ready``. A whole line from the data unit
(``llc_mem_ldb``) is written into both beat RAMs of its entry's slot in a
cycle with no snoop beat, no R beat and no second beat of a bypass line. Its
ready does not look up whether the line is for a bypass read, because the
tracker takes the handshake as the slot write of a hit line. When it is refused, R yields in the
next cycle. A bypass read that hit in the slice (``pipe_mem_rd_s3`` with
``llc_hit``) makes no AR. Its line goes to the bypass unit as two
``mem_byp_r`` beats in consecutive cycles with the line's error flag, and
``mem_trk_rd_done`` follows as for R. Such a line is not logged as a memory
error, because the data unit logs its own.

Last-level cache slice
----------------------

This section gives the slice as far as the lookup, the tracker and the memory
master see it. The data unit's queues and ports, the one-port RAM wrapper and
the replacement unit are described in their own sections.

Each bank gets one slice between its tracker and its memory master. Its tags
live in the snoop-filter pipeline, beside the filter's, so every LLC decision
is made at a lookup in pipeline order and needs no stage of its own. Its data
lives in two one-port data sub-arrays behind a data unit, which runs the line
reads and writes that the lookups decide. The writeback buffer carries lines
both ways between the slice and memory.

Lookup
~~~~~~

The LLC tag array has the filter's sets and sub-arrays, so one row address
serves both. Each row holds the 8 tag codewords of a set (valid, dirty, tag,
SECDED). The stages do the same work as for the filter state:

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - LLC work
   * - S1
     - LLC tag and pLRU read with the filter row. The CAM search also
       returns the pinned LLC ways of the op's set.
   * - S2
     - SECDED check and correction of all 8 ways. Forwarding of LLC ways and
       pLRU from the ops two and three ahead on the sub-array.
   * - S3
     - Merge of the op directly ahead, tag compare, pin correction, victim
       choice, LLC outcome. A miss in both the filter and the slice still
       loads the memory read here.
   * - S4
     - Write of changed and corrected ways and the LLC pLRU. Data ops pushed
       to the sub-array's data queue.

Requests, replays, bypass pieces, releases and sweep passes all read the LLC
tags. A bypass piece still skips the filter part, and forwards only its LLC
part (see `Forwarding windows`_). A parked op writes nothing and pushes
nothing, so, as for the filter, its write is never a forwarding source. A lookup that makes a BI (a miss with a filter victim, or a sweep
pass) looks two lines up in the same S3: its own line and the victim's, which
lies in the same set. The BI's way is pinned before the own line's victim is
chosen, so the two never take one way.

The LLC pLRU is a 7-bit tree per set. A request, bypass piece or WriteBack
that hits or allocates makes its way most recent, from either lane. BIs,
Evicts and sweep passes leave it alone. The filter's own pLRU stays written by
the traffic lane only. The LLC pLRU has its own array beside the LLC tags, so
either lane writes it without touching the filter's.

S3 hands S4 the new LLC ways and pLRU of the set, and S4 finds what to write
by comparing them with the state that S3 started from. The way mask of the
write takes the ways that differ and the ways that S2 corrected or dropped,
and the pLRU is written when it differs. The compare sits in S4 so that S3
ends at the new state. A way that turns valid, from invalid or with another
tag, is an allocation, which is what the LLC tag injection looks for. The init
walk writes every LLC way invalid and the LLC pLRU clear in the cycles of the
filter rows.

S2 and S3 are the long stages, and the LLC compare, pin correction and victim
choice add to S3. These choices keep the compares out of the S3 decision:

- The lane compares the op's line with the corrected and forwarded LLC ways
  in S2, beside the sharer counts, and compares each way's page with the LLC
  maintenance range there as well.
- When S3 merges the state of the op directly ahead, the hit vector is
  compared again on that op's S4 flops. The range vector is not compared
  again. A way that the op ahead left on its line keeps this op's own S2
  result, because this op's S2 state is the state that the op ahead started
  from. The way that the op ahead allocated takes a compare of that op's own
  line, made in its S3, which is the same cycle. Every way is therefore
  compared against the scope of one cycle, and a scope change at a sweep
  start cannot leave a vector mixed from two scopes in a run of same-set
  ops.
- The BI's line is the line of one filter way, the victim or the swept way,
  and that way is known only late in S3. S3 therefore compares the tag of
  every filter way with the LLC ways beside the filter decision, and the
  BI's one-hot filter way picks its row, so no tag compare follows the victim
  choice.
- S3 makes the own line's way choice once for each way that the BI could
  pin, and once for no BI, each with its victim's tag and dirty bit and
  whether the op may allocate, and the BI's ways only select among the
  nine. The
  second lane makes BIs for filter sweep passes alone, which allocate
  nothing, so its decision keeps the no-BI choice and nothing else.

A request read that hits only masks the valid of the memory read, so the
5-cycle AR path keeps its stages. The pipeline was synthesized alone in the
layout build with every LLC port free, slow-corner cells and 30% of the
period on each port. It met the earlier 2,780 ps clock by 14 ps in the layout
estimate, with +134 ps and +95 ps in the two lanes before repair. The same
run with the range compare behind the merge and a single way choice behind
the BI's compare missed by 68 ps.

S3 outcomes
~~~~~~~~~~~

"Later op" is the entry's one data op that waits for data or an answer, with
its queue place held from S3 (DR20). Everything else is pushed at S4.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Op
     - LLC hit
     - LLC miss
   * - Request, no owner to snoop
     - pLRU. Hit read to the entry's line-data slot. No memory read.
     - Memory read from S3. The allocated way is written valid and clean and
       pinned by the entry. Later op: fill from the fill buffer.
   * - Request that snoops an owner
     - Way marked dirty and pinned by the entry. Later op: dirty-data write
       from its writeback slot, or after an answer without data a read to
       the line-data slot.
     - No change. Dirty data to memory, and a read after an answer without
       data, as before.
   * - WriteBack
     - Marked dirty, pLRU. Write from the release's slot into the way.
     - With no ACTIVE entry of the line and a way to allocate: way written
       valid and dirty, then the write from the slot. Otherwise the slot
       joins the line's memory order and goes to memory.
   * - Evict
     - Nothing
     - Nothing
   * - BI made in this S3 (victim or sweep)
     - Victim's way marked dirty and pinned by the BI. Later op: dirty-data
       write from its slot.
     - Dirty data to memory, as before
   * - Bypass read piece
     - pLRU. Hit read to the bypass unit.
     - Memory read from S3, as before. No allocation.
   * - Bypass write piece
     - Marked dirty, pLRU, pinned by the piece. Later op: merge (partial) or
       write (full) from its slot once both beats are in.
     - To memory, as before. No allocation.
   * - LLC maintenance pass
     - The lowest dirty unpinned way in range takes a slot here when one is
       free, is read to it at S4 and is written clean (clean) or invalid
       (clean-invalidate). Clean-invalidate also writes invalid every clean
       unpinned way in range. Revisit when more remain or a pinned way in
       range needs handling.
     - Nothing

An allocation whose victim is dirty takes a writeback slot in its S3 and
pushes the victim read to that slot at S4, ahead of its own data op. Data ops
of one way therefore run in the order of the lookups that decided them. A
later op joins its queue only when its data or answer is in, and pinning
keeps every other op off its way until then, apart from the release of the
line itself.

The pipeline never stalls, so stage A admits an op only when its sub-array's
data queue has room for the ops that its S4 pushes. That room comes from a
pool apart from the entries' own places, and the ops in it wait only on
writeback data already arriving and on slots reserved at S3, never on
requests or releases. Admission can therefore delay a release but never
block it (DR20).

Allocation and pinning
~~~~~~~~~~~~~~~~~~~~~~

A miss of a request read or a WriteBack allocates an invalid way that is not
pinned, or else the pLRU choice among the unpinned ways, with the tree
restricted to them as the filter restricts its own to the fewest sharers. It
allocates nothing when every way is pinned, when RWZ_LLC_CTRL.ALLOC_DIS is
set, or when the victim is dirty and the memory master reports no free
writeback slot in that cycle. The slot level reaches S3 as the BI-entry answer
does.

Pins are held in the tracker. A request that fills or snoops an owner, a BI
whose line hit and a bypass write piece that hit keep an LLC way and a pin
bit in their entry, and the set is that of the entry's line. The S1 search
returns the 8-bit pinned vector of the op's set for each lane. S3 corrects it
for pins set and freed since the search, from the same record that corrects
the hazard answer, so a pin set by the op directly ahead is seen. A pin ends
when its entry frees. An entry frees only after its later op has joined the
queue, so an op decided after the pin ends runs behind it. An entry that
fills frees only after its fill is written, and a bypass write piece only
after its merge or write.

A pinned way is never a victim and never changed by a maintenance pass.
Apart from the pinning entry's own later op, only the release of its line
writes it, which is the WriteBack crossing of a request that hit. A way dropped for an uncorrected tag error stays pinned
until its entry frees, so allocation never takes it meanwhile.

Decision in the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has one ``rwz_llc_decide``, which takes the op's class from the op
kind and the filter outcome (``llc_cls_e``), the merged LLC ways and pLRU, the
corrected pins and the lane's writeback slot offer. It returns the new ways
and pLRU of the set, the LLC part of the tracker update, the S3 slot take or
WriteBack join, the entry places and the data ops that S4 pushes. A parked op
decides nothing. The traffic lane's places go to hold ports 0 (request) and 1
(the BI of its filter victim), and the second lane's sweep BI goes to port 2.
S4 pushes a lane's ops to the data queue of its op's sub-array, the victim
read first.

Stage A reserves pool places by op kind (request or piece 1, WriteBack 2,
Evict 0, LLC maintenance pass 1, filter sweep pass 0) and offers an op only
while ``llc_pipe_pool_ready`` of its sub-array is high, unless it needs no
place. S4 gives back the same number whether the op parked or not.

The tracker's pins and its answer for an ACTIVE entry of a release's line are
registered at the start of S3. S3 adds the pins of the op directly ahead on
the sub-array from its S4 register, and counts that op as ACTIVE on its line
when it is a request or piece that stood, or when the BI that it made is of
that line. A sweep pass searches in the second lane too, with its set and a
zero tag, so that the tracker returns the pins of its set.

Besides its ports to the data unit and the memory master, the pipeline takes
these LLC answers from the tracker:

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - From, to
     - Meaning
   * - ``trk_pipe_llc_active_s3``, ``trk_pipe_llc_active2_s3``
     - trk, pipe
     - An ACTIVE request, piece or BI holds the searched line (traffic lane,
       second lane), timed as the pins
   * - ``trk_pipe_bi_entry_s3``
     - trk, pipe
     - Reserved entry that a traffic BI made in this S3 takes at its S4, for
       its place on hold port 1
   * - ``trk_pipe_swp_bi_entry_s3``
     - trk, pipe
     - Entry kept for the sweep BI that this S3 makes, for hold port 2

Writeback buffer and memory write order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The writeback buffer holds WriteBack data from arrival, dirty snoop data,
bypass write data, dirty victims and the writes of an LLC MAINT. S3 decides
where each slot goes, into a way through the data unit or to memory. Victims
and maintenance writes take their slot at S3, and the data follows from the
data arrays.

A slot joins its line's memory write order at the S3 that sends it to memory,
not when its data arrives (DR21). For a victim or a maintenance write that is
the S3 of the op that chose it, so the write-order check sees the line from
the next cycle and a read of the line one op behind waits for its B. A
WriteBack joins at its release's S3, behind any victim of the line chosen
earlier. Until then the filter still lists the releaser, so a coherent read
of the line snoops it and waits for the release. A bypass read does not, and
the specification lets it pass. Dirty snoop data of an entry that missed, and
bypass write data of a piece that missed, join when they enter the buffer,
which is safe because their entry is ACTIVE on the line and no release of the
line carries data meanwhile. The write-order check (DR12) compares a read or
write against the joined slots only.

The buffer has one RAM per beat (DR24), so a whole line moves between it and
the data arrays in one cycle, and W still takes one beat per cycle.

Maintenance
~~~~~~~~~~~

An LLC MAINT runs through the sweep walker with the range scope. Its passes
take the second lane as filter passes do, read the set's LLC tags and handle
at most one dirty line each, as in the S3 table. The walker's revisit queue
takes a set back when dirty lines of the range remain, when no writeback slot
was free, or when a pinned way in range needs handling (dirty for clean, any
for clean-invalidate). A pinned dirty way is therefore never skipped (DR23).
The revisits are bounded because every pin ends when its entry frees, and
entries that pin depend only on memory, snoop answers, releases and the
requester taking its response.

CMD_DONE waits in SETTLE. When the walker reports done, the engine takes a
snapshot of the writeback slots that have joined the memory order, which
holds every write of the sweep, and clears each bit on its slot's B. CMD_DONE
follows once the snapshot is empty. A victim of a range line chosen just
before its set was passed is therefore in memory at CMD_DONE as well.

Errors
~~~~~~

The LLC tags are checked in S2 like the filter's, beside them, and the
corrected ways join the set state at the same forwarding select. A corrected
way is written back in S4, and an uncorrectable one is left out of the hit
check and written invalid. Each lane reports its LLC corrected and
uncorrected ways as separate error sources with the count and the fields of
the lowest bad way, at S4 with the filter's reports and only for a lookup
that does not park. A state taken from forwarding or from the merge is not
checked again.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - ``pipe_llc_err``
     - Report
   * - 0
     - Traffic lane, corrected LLC ways (class 8)
   * - 1
     - Traffic lane, uncorrected LLC ways (class 9)
   * - 2
     - Second lane, corrected LLC ways (class 8)
   * - 3
     - Second lane, uncorrected LLC ways (class 9)

An armed LLC tag injection flips the mask bits in the RAM write of the first
way that the next allocating lookup writes valid. When both lanes allocate in
one cycle, the traffic lane takes it. As in the filter, the forwarded copy
stays clean.

The data unit checks all 8 words of every line that it reads. The rules for
scrubs and errored fills close DR19 and DR22:

- A hit read that corrects a word and finds none uncorrectable writes the
  corrected line back as the next op of its queue, and skips it when a
  younger queued op already writes that way. A merge writes the corrected
  words with its own write.
- A victim read and a maintenance read, clean or clean-invalidate, never
  scrub. A clean sends the corrected line to memory and leaves the way in the
  slice with its stored error, which the next hit read corrects and scrubs.
- A fill from an errored R writes the correct check bits with two Hamming
  bits inverted in every word, which reads back as an uncorrected error.
  The line stays clean, so it is dropped without a write when evicted.
- A dirty victim or a clean write with an uncorrectable word is written to
  memory in full with all strobes, corrected words corrected and bad words
  as read.
- A merge keeps the poisoned check bits in every bad word that the piece
  does not strobe in full, and the piece's B carries SLVERR.

The data unit reports corrected and uncorrected lines with the lowest bad
word's index and syndrome. The register block logs the four LLC classes with
their own capture, so the existing capture order of classes 0 to 7 is
unchanged.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - Array, per bank
     - Full build
     - Macros
     - Layout build
     - Macros
   * - LLC tag, 2 sub-arrays
     - 512 x 256 each (8 x 32)
     - 32 fakeregfile_128x64
     - 128 x 272 each (8 x 34)
     - 10
   * - pLRU of the filter, 4 sets a row, 2 sub-arrays
     - 128 x 60 each
     - 2 fakeregfile_128x64
     - 32 x 60 each
     - flops
   * - LLC pLRU, 2 sub-arrays
     - 512 x 7 each
     - flops
     - 128 x 7 each
     - flops
   * - LLC data, 2 sub-arrays, one-port
     - 4,096 lines x 576 each
     - 64 fakeram7_256x256 and 64 fakeram7_256x32
     - 1,024 lines x 576 each
     - 16 and 16
   * - writeback buffer, one RAM per beat, data and strobes
     - 64 x 288 each
     - 10 fakeregfile_128x64 (5 more)
     - 64 x 288 each
     - 10 (5 more)

A data sub-array is addressed by row and way and reads or writes one whole
line a cycle. Its 512 data bits take two fakeram7_256x256 side by side and its
64 check bits two fakeram7_256x32, 16 deep in the full build and 4 deep in the
layout build. These macros are one-port with no write mask, so a partial write
is a read, a merge and a full write, and the LLC tag array keeps the write
mask of its register-file macros to write one way alone.

With the slice a bank has 276 macros in the full build (165 more) and 86 in
the layout build (47 more), so the full build has 565 and the layout build
185. The LLC pLRU is built from flops (see `LLC replacement`_). The 32 data
macros of a layout bank are the largest change to its floorplan.

LLC budgets
~~~~~~~~~~~

These are the plan's figures. The test plan names the test that measures
each target.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Budget
   * - Unloaded LLC hit, REQ transfer to the first RSP transfer within 12
       cycles
     - REQ in cycle 0, stage A 1, S1 2, S2 3, S3 4 (hit), S4 5 (hit read
       pushed into the empty data queue and issued to the registered array
       inputs), macro read 6, check and correct 7, line-data slot write 8
       (the tracker marks the data in), response picked 9, router accepts
       and reads the line 10, first RSP transfer 11 straight from the read.
       The router's turn can cost one more cycle, so the worst case is 12.
       ``test_llc_hit_latency`` measures the whole path.
   * - LLC hits, 0.6 lines per cycle per bank or more
     - A hit costs one lookup and one line read of its data sub-array. The
       lookups are about 0.6 requests and 0.6 releases per cycle over both
       lanes. The pipeline's unit testbench measured 0.791 requests and
       0.439 releases per cycle under random traffic, only a little above
       1.2 lookups in all, so this target has little margin. Each data
       sub-array takes about 0.3 hit reads and 0.1 to 0.15 WriteBack writes
       per cycle. The line-data buffer takes 0.6 whole lines per cycle from
       hits through the write ports that R and snoop data use.
   * - Memory port at 0.45 lines per cycle per bank with the slice on a
       footprint far larger than it
     - AR still carries at most 0.5. Each data sub-array takes about 0.23
       fills, 0.1 dirty victims and 0.1 WriteBack writes per cycle, under
       its one op per cycle with room for merges. R is held back only by a
       full fill buffer. A filling entry lives a few cycles longer than
       before, about 45 of the 60 general entries. Victim slots live from S3
       to B, about 0.2 x 90, or 18 of the 64 slots.
   * - Writeback buffer ports (DR24)
     - Each beat RAM takes about 0.45 writes (WriteBack beats, victim lines,
       dirty snoop data) and 0.4 reads (to the data arrays and to W) per
       cycle at 0.45 lines per cycle, under its one read and one write.
   * - AR within 5 cycles of acceptance
     - Unchanged. A read that misses the filter and the slice loads AR from
       S3 in cycle 4, with ARVALID in cycle 5. The LLC compare must fit the
       S3 timing (see Lookup).


Ingress and router
------------------

Each core has a 4-deep request queue per bank. REQ ready is a flop. It is high
when both of the core's bank queues will have room, the core's port is not
closed by a MOVE and the init walk is done, so it never looks at the offered
payload. A request accepted in cycle 0 is at stage A in cycle 1. The price is
that a full queue in one bank also holds the core's requests to the other.

Stage A takes an offer late in its cycle, so a queue only registers its pop.
The next cycle applies the pop to the occupancy, the read pointer and the head
flag before the arbiter reads them. REQ ready counts the room without the pop
of its own cycle, so a full queue lets REQ ready rise two cycles after its head
is granted rather than one. The queue status that ingress gives the
reconfiguration engine is built from queued heads and pushes in the same way,
without the pop. Each bank arbiter registers the round-robin pointer past its
winner in every cycle and uses it in the next cycle only if stage A took the
grant, which gives the same grants as a pointer moved in the cycle of the take.

Each bank arbiter serves 17 requesters in one round robin: the 16 core queue
heads and the bypass unit's piece. A grant needs a tracker credit, and the
transfer to stage A is the grant. Two reconfiguration inputs act on it:

- A range hold (``rcfg_ing_hold``) keeps a queue head from being granted when
  its line's page lies in a valid range. Each queue keeps a hold flag for its
  head, computed a cycle ahead.
- Drain priority (``rcfg_ing_drain_prio``) masks every other requester while
  a moving core has a queued request, pieces included.

A release is staged per core. WriteBack data is pushed into the bank's
writeback buffer first and the release is offered to stage A after it. Snoop
answers go to the bank named in their tag, and a two-beat answer keeps the
arbiter until its last beat. Snoop answers and WriteBack beats leave ingress
from 2-entry output queues, which add one cycle to each snoop answer and two
to the way of a WriteBack to its lookup.

REL ready of a core also waits for ``rtr_ing_relcomp_space``. The router counts
the releases that ingress has taken but that no lookup has reached yet, and
reserves them in both banks' RelComp queues because their bank is not known
there. Ingress takes a new release only while both queues (4 per core and
bank) can hold the reserved releases and one more, so no RelComp is ever
refused. A core within the four-release limit always finds that space. A
release taken while the core already has four outstanding is logged as a
protocol error (class 3) and served.

Ingress finds three kinds of protocol error per core: a malformed release
transfer, a malformed snoop answer transfer, and the router's report of a
release beyond the limit. A release can raise two in one cycle. Every error
adds to a backlog count, and ingress sends the error log one report per cycle
while the backlog is not empty, carrying up to 31 errors. The report's fields
come from one pending source, picked round robin over the 16 release sources
and the 16 answer sources. A source keeps the fields of its first error until
it is picked, and later errors of that source are counted without their
fields. Releases and snoop answers leave ingress at one per bank and cycle and
a release raises at most three errors, so over time at most eight errors arrive
per cycle and the 8-bit backlog cannot overflow (``a_err_backlog_fits``).

The router holds one response per core. It reads the line data from the
bank's buffer when it accepts a response, sends the first beat straight from
that read in the next cycle and the second from its own copy of the line,
with no other response between them, and tells the bank when the last beat
is taken.

A free buffer is shown to one bank at a time, its turn holder. A tracker
picks its offer a cycle ahead from these readies, so the buffer is hidden
from the other bank while an offer for it is shown, and every offer is taken
once the buffer is free. The two banks therefore never offer one core at
once. While the buffer is free and no offer names it, the turn passes every
cycle, which costs an unloaded response at most one cycle. An accept hands
the turn to the other bank, which keeps it until the buffer is free again, so
neither bank can starve the other on a core.

The first beat's data reaches the RSP port from the line-data macros through
the bank select and the port's line select, not from a flop. The other bank's
offer reaches a tracker's response pick through the ready mask. In a synthesis
of the full build (ideal clocks, wires by fan-out, before repair) the outputs
kept +945.0 ps, the router +933.9 ps and the trackers' response offer
+830.4 ps.
RelComp comes from either lane of either pipeline. Once a tracker response is
loaded while a RelComp waits, the RelComps hold the turn until every queued
one has gone, so a RelComp waits behind at most two responses. A core's SNP
port alternates between the two banks' offers, and keeps its choice until the
core takes the snoop.

Bypass unit
-----------

The bypass unit is an AXI4 slave that takes nothing until the init walk ends.
Decode checks each burst's start page against the active windows. A burst
whose start page lies in a range held by a WINDOW waits at decode, with the
bursts behind it. A burst outside every active NC window gets DECERR and a
class 6 report. Up to 8 bursts per direction are held from decode to
response.

A served burst is cut into line pieces, and each bank receives its pieces in
AW order for writes and AR order for reads. A write piece is offered to its
bank only after its last W beat is in the unit. When the tracker sends
``trk_byp_wr_go``, the unit reads the piece's two beats with their strobes
from its write RAM and sends them to the writeback buffer. That RAM has one
read port, so the two banks share one beat per cycle. A read piece reserves
two beats in its bank's read RAM before it is offered. R beats land there and
leave on the R channel in AR order, one beat per cycle. B and R return in the
order of their AW and AR. The cut and the R side each lose one cycle at the
start of a new burst.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - RAM
     - Size
     - Use
   * - write data
     - 64 x 288
     - 16 pieces per bank, two beats each, data and strobes
   * - read data, one per bank
     - 32 x 256
     - 16 pieces, two beats each

The read RAMs fill a quarter of their macros' words and the write RAM half.

Reconfiguration engine and sweep walker
---------------------------------------

The engine runs one command at a time through the states below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Work
   * - IDLE
     - Waits for a command from the register block
   * - CHECK
     - Checks the arguments, refuses a bad command (class 7), computes the
       moving cores or the ranges
   * - DRAIN
     - MOVE. Moving cores' REQ closed and their queued requests given
       priority, until no queue or tracker entry holds a request from them.
   * - HOLD
     - WINDOW. Core requests and bypass bursts in the old and new ranges
       held, until no tracker entry is in either range.
   * - SWEEP
     - Starts the walker with the scope and waits for its done pulse
   * - SETTLE
     - MOVE. Waits until no snoop to a moving core is pending. MAINT. Waits
       until no sweep BI is live.
   * - BYPASS
     - WINDOW. Waits until the bursts that the named window serves have
       finished and no tracker entry is in either range.
   * - SWAP
     - Pulses the mask swap or the one-window copy to decode, increments the
       epoch, releases the holds and reports CMD_DONE

MOVE goes CHECK, DRAIN, SWEEP, SETTLE, SWAP, or straight from CHECK to SWAP
when no core moves. WINDOW goes CHECK, HOLD, SWEEP, BYPASS, SWAP, and skips the
sweep when the staged window is not NC. MAINT goes CHECK, SWEEP, SETTLE and
back to IDLE, so its CMD_DONE follows the last answer to its BIs. The statuses
that the engine waits on arrive registered, one or two cycles late, so it
trusts an idle status only after 6 idle cycles in a row.

The walker writes every row of both sub-arrays of both banks invalid after
reset, one row per cycle (512 cycles in the full build), and only then lets
the ports accept. For a sweep it keeps four cursors, one per bank and
sub-array. Each cursor has a 4-row revisit queue, and every pass in flight
holds a slot of it, so a revisit always finds room. A cursor offers new rows
first and queued revisits when it is blocked or finished. In a filter sweep
it offers a queued revisit only while its bank's ``trk_swp_bi_free`` is high,
because a revisit that finds no sweep BI entry only comes back again. An LLC
MAINT makes no BI, so its revisits, which wait for writeback slots and pins,
are offered at once. A cursor whose revisits are held this way is not done,
so the other cursor is still owed one pass in four. The walker offers
both sub-arrays of a bank to stage A, which takes the one its traffic lane
leaves free, and stays silent on that bank for the cycle after a take.

Each cursor keeps its lag, the cycles it is owed at one pass in four cycles,
as defined under Sweep rate in the interface specification. The count rises by
one in each cycle the cursor offers, by two when the other cursor of the bank
has no row or revisit left, and falls by four, not below zero, for each pass
taken. It drops to zero, with the urgent flag, in every cycle the cursor
offers nothing. A cursor whose revisits are still in the pipeline or wait
for room for a sweep BI offers nothing, and a lag kept over that gap would
make it urgent as soon as a revisit was offered again, so that its pass would take the sub-array from traffic, and
the turn from the other cursor, without being owed. Once the count reaches 12
(a lag of 3 passes) a registered flag marks the cursor's offer urgent, and
stage A takes it at the next pass cycle. So while traffic keeps to one
sub-array, its cursor gets one pass in four cycles and the other cursor the
rest, and a bank's sweep of P passes issues its last pass within 2P + 12
cycles, apart from cycles in which a cursor is short of revisit slots or
waits for room for a sweep BI. The checker ``rwz_sweep_lag_chk`` keeps its own count of the lag and
asserts that no cursor with sets left is owed 16 cycles, that a pass is urgent
only while its cursor is owed 12 cycles or more, and that whenever an urgent
pass is offered, one urgent pass is taken. The cursor checker asserts that a
revisit is popped only while the walker lets it and that a revisit let
through is offered, and the walker checker that no set of a filter sweep is
taken again while its bank shows no room.

The sweep is done when every cursor has passed its last row with nothing
queued or in flight. The walker holds ``swp_trk_sweep_active`` high while a sweep runs, and
the trackers keep their entry for sweep BIs on it.

While the sweep BIs are all in use, a cursor with only revisits left offers
nothing, owes nothing and costs traffic no slot. New rows are still offered,
since the walker cannot tell which rows need a BI. A row that finds no entry
joins the revisit queue, and once the queue's four slots are held the cursor
stops offering rows until a revisit leaves. Holding revisits back makes
a sweep that is bound by its sweep BIs a little longer, because a revisit is
offered only after the room shows in the flag and reaches S3 three cycles
later, where a spinning revisit would have found the freed entry at once.

Register block
--------------

The register block is an APB4 slave that decodes each transfer in its setup
cycle and answers from flops in the first access cycle, so PREADY, PRDATA and
PSLVERR all come from flops. A transfer started during reset is decoded in the
first cycle out of reset and completes in the next. BUSY is the engine's busy, the init walk or
the command pulse itself, so the transfer after a command write already sees
it. The shadow masks and windows live here, and the active sets live in
decode.

The error log takes 19 sources: 8 per bank (``pipe_err`` 0 to 4, the snoop
engine, memory R and memory B), then ingress, the bypass unit and the
reconfiguration engine. The register block adds its own refused command
writes. In one stage the reports are summed per class and the capture
candidate is chosen. In the next stage the sums are added to 32-bit
saturating counters and the candidate is captured, so a report shows in the
registers two cycles after it arrives. An uncorrected tag error is captured
first, then the lowest class, and within a class bank 0, bank 1, ingress,
bypass, engine and the register block in that order. ``node_irq`` is a flop
equal to the OR of interrupt status and enable.

ECC injection is armed per bank from RWZ_ECC_INJ_CTRL and clears itself on
``pipe_reg_inj_done``.

Unit interfaces
---------------

All handshakes are valid/ready with valid held and payload stable until the
transfer, unless the table says "always taken" (no ready). A name stands for
the signal group that shares it, such as ``trk_snp_alloc_valid`` and
``trk_snp_alloc_entry``.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 40

   * - Signals
     - From, to
     - Handshake
     - Content
   * - ``ing_pipe_req``
     - ingress, pipe
     - valid/ready offer
     - Round-robin choice of the bank's queue heads and the bypass piece.
       The transfer is the grant.
   * - ``ing_pipe_rel``
     - ingress, pipe
     - valid/ready
     - Release with its data already in the writeback buffer
   * - ``ing_mem_wb``
     - ingress, mem
     - valid/ready
     - WriteBack beats, slot taken on beat 0
   * - ``ing_snp_srsp``
     - ingress, snp
     - valid/ready
     - Snoop answer beats of the bank, with the sending core
   * - ``trk_pipe_credit``, ``trk_pipe_alloc_entry``
     - trk, pipe
     - level
     - A general entry is free, and which one
   * - ``pipe_trk_alloc``
     - pipe, trk
     - always taken
     - Entry, core, opcode, id and line of the admitted request or piece,
       written into the entry one cycle later
   * - ``trk_pipe_replay``
     - trk, pipe
     - valid/ready
     - One ready PARKED entry, from a register
   * - ``pipe_trk_search_s1``
     - pipe, trk
     - always taken
     - Kind, entry and line of each traffic-lane op in S1
   * - ``pipe_trk_search2_s1``
     - pipe, trk
     - always taken
     - Kind and line of the second-lane op in S1 (release or sweep pass)
   * - ``trk_pipe_hazard_s3``, ``trk_pipe_bi_avail_s3``
     - trk, pipe
     - level
     - Hazard and BI-entry answer for the traffic-lane op in S3
   * - ``trk_pipe_swp_bi_avail_s3``
     - trk, pipe
     - level
     - A general entry may be taken by a sweep BI this cycle
   * - ``trk_pipe_llc_pinned_s3``, ``trk_pipe_llc_pinned2_s3``
     - trk, pipe
     - level
     - LLC ways of the searched set pinned by entries, for the op of each
       lane in S3
   * - ``pipe_trk_update_s4``
     - pipe, trk
     - always taken
     - Exactly one per traffic-lane op that left S3. Park, outcome, victim,
       release hit.
   * - ``pipe_trk_update2_s4``
     - pipe, trk
     - always taken
     - Second-lane result (release notification or sweep BI)
   * - ``pipe_mem_rd_s3``
     - pipe, mem
     - always taken
     - Memory read of a clean miss, unsnooped hit or bypass read piece
   * - ``pipe_rtr_relcomp_s4[1:0]``
     - pipe, router
     - always taken
     - RelComp for a release, one per lane
   * - ``trk_snp_alloc``
     - trk, snp
     - always taken
     - Clears the engine's state of an entry
   * - ``trk_snp_start``
     - trk, snp
     - always taken
     - Line, opcode, targets, owner, want-data, BI flag
   * - ``trk_snp_relseen[1:0]``
     - trk, snp
     - always taken
     - Entries of a released line and the releasing core, one per lane
   * - ``snp_trk_done``
     - snp, trk
     - always taken
     - All answers in, with data-in-slot and dirty flags
   * - ``trk_mem_rd``
     - trk, mem
     - valid/ready
     - Memory read after a snoop without data
   * - ``mem_trk_rd_done``
     - mem, trk
     - always taken
     - Read data in the slot (or sent to the bypass unit), with error flag
   * - ``snp_mem_ldb``
     - snp, mem
     - always taken
     - Snoop data beat into a line-data slot
   * - ``snp_mem_wb``
     - snp, mem
     - valid/ready
     - Dirty snoop data beat into the writeback buffer
   * - ``trk_rtr_rsp``
     - trk, router
     - valid/ready
     - Entry, core, opcode, id and error of a response
   * - ``rtr_trk_core_ready``
     - router, trk
     - level
     - Cores whose output buffer can take a response from this bank
   * - ``rtr_trk_done``
     - router, trk
     - always taken
     - The requester took the last beat
   * - ``rtr_mem_ldb_rd_entry``, ``mem_rtr_ldb_rdata``
     - router, mem
     - read, data next cycle
     - Line-data buffer read of a whole line
   * - ``snp_rtr_snp``, ``rtr_snp_snp_ready``
     - snp, router
     - valid/ready per core
     - Snoop offers of the bank
   * - ``ing_rtr_rel_accept``
     - ingress, router
     - always taken
     - Cores whose release was taken this cycle
   * - ``rtr_ing_relcomp_space``
     - router, ingress
     - level
     - Cores whose RelComp queues in both banks can take one more release
   * - ``rtr_ing_rel_over``
     - router, ingress
     - always taken
     - A release beyond the four-release limit was taken (logged by ingress)
   * - ``byp_ing_piece``, ``ing_byp_piece_ready``
     - bypass, ingress
     - valid/ready per bank
     - Line piece for the bank's arbiter
   * - ``trk_byp_wr_go``
     - trk, bypass
     - always taken
     - A write piece is ACTIVE, with its entry
   * - ``byp_mem_wb``, ``mem_byp_wb_ready``
     - bypass, mem
     - valid/ready
     - Write-piece beat with strobes, tagged with the entry
   * - ``mem_trk_byp_wr_done``
     - mem, trk
     - always taken
     - Both beats of a write piece are in the writeback buffer
   * - ``mem_trk_wb_kept[1:0]``
     - mem, trk
     - always taken
     - A kept slot holds its whole line, with its entry (index 0 snoop data,
       1 bypass data)
   * - ``mem_byp_b``
     - mem, bypass
     - always taken
     - B of a write piece
   * - ``mem_byp_r``
     - mem, bypass
     - always taken
     - R beat of a read piece
   * - ``mem_ing_wb_slot``
     - mem, ingress
     - level
     - Slot that a beat 0 taken in this cycle fills, carried in the release
   * - ``mem_pipe_wb_free``, ``mem_pipe_wb_slot``
     - mem, pipe
     - level, per lane
     - A free slot that the lane's S3 may take, from the lane's register or
       the other lane's
   * - ``pipe_mem_wb_may_take_s3``
     - pipe, mem
     - level, per lane
     - The lane's S3 op is of a kind that can take a slot
   * - ``pipe_mem_wb_take_s3``
     - pipe, mem
     - always taken, per lane
     - Victim or maintenance slot taken and joined, with its line
   * - ``pipe_mem_wb_join_s3``
     - pipe, mem
     - always taken, per lane
     - WriteBack slot sent to memory by its release
   * - ``mem_trk_wb_kept``
     - mem, trk
     - always taken
     - Kept snoop line (index 0) or bypass line (index 1) in, with entry
       and slot
   * - ``llc_mem_rd_done``, ``llc_mem_wr_done``
     - llc, mem
     - always taken, per sub-array
     - The data unit's done buses, which free kept slots
   * - ``rcfg_mem_wb_snap``, ``mem_rcfg_wb_snap_busy``
     - rcfg, mem
     - pulse, level
     - Snapshot of the joined slots, busy until each has its B
   * - ``swp_pipe_init_valid``, ``swp_pipe_init_row``
     - sweep, pipe
     - always taken
     - Row to write invalid in both sub-arrays
   * - ``swp_pipe_pass_valid``, ``swp_pipe_pass_row``, ``pipe_swp_pass_ready``
     - sweep, pipe
     - valid/ready per sub-array
     - Sweep pass of one row, taken at stage A
   * - ``swp_pipe_scope``
     - sweep, pipe
     - level
     - Scope of the running sweep, stable during it
   * - ``pipe_swp_done_s4``
     - pipe, sweep
     - always taken
     - Pass finished, with its set and the revisit flag
   * - ``swp_ing_init_done``, ``swp_byp_init_done``
     - sweep, ingress and bypass
     - level
     - Init walk finished
   * - ``rcfg_swp_start``, ``rcfg_swp_scope``, ``swp_rcfg_done``
     - rcfg, sweep
     - pulse, level, pulse
     - Sweep start with its scope, and its end
   * - ``swp_trk_sweep_active``
     - sweep, trk
     - level
     - A sweep runs, from the cycle after its start until the cycle of
       ``swp_rcfg_done``, when no pass is left in flight
   * - ``trk_swp_bi_free``
     - trk, sweep
     - level, from a flop
     - Room for one more sweep BI for a pass taken this cycle, one flag per
       bank. A filter sweep's revisits wait for it.
   * - ``rcfg_ing_req_close``, ``rcfg_ing_drain_prio``, ``rcfg_ing_hold``
     - rcfg, ingress
     - level
     - Closed REQ ports, drain priority, held page ranges
   * - ``ing_rcfg_queued_cores``
     - ingress, rcfg
     - level
     - Cores with a request in any ingress queue
   * - ``rcfg_trk_range``
     - rcfg, trk
     - level
     - Page ranges for ``trk_rcfg_range_busy``
   * - ``trk_rcfg_range_busy``, ``trk_rcfg_req_cores``, ``trk_rcfg_snp_cores``
     - trk, rcfg
     - level
     - Tracker statuses, registered
   * - ``rcfg_byp_hold``, ``byp_rcfg_win_busy``
     - rcfg, bypass
     - level
     - Held page ranges, and windows with bursts still in flight
   * - ``reg_rcfg_cmd``
     - regs, rcfg
     - always taken
     - Command written while not busy
   * - ``rcfg_reg_busy``, ``rcfg_reg_op``, ``rcfg_reg_epoch``, ``rcfg_reg_done``
     - rcfg, regs
     - level, done a pulse
     - Engine state, epoch and CMD_DONE
   * - ``reg_dec_shadow_dmask``, ``reg_dec_shadow_win``, ``reg_dec_strict``
     - regs, decode and rcfg
     - level
     - Shadow masks and windows, strict bit
   * - ``dec_reg_active_dmask``, ``dec_active_win``
     - decode, regs, rcfg, bypass
     - level
     - Active masks and windows (``dec_byp_win`` at the bypass unit)
   * - ``rcfg_dec_swap_dmask``, ``rcfg_dec_win_copy_valid``, ``rcfg_dec_win_copy_idx``
     - rcfg, decode
     - pulse
     - Swap all masks, or copy the named window
   * - ``dec_pipe_core_dmask``, ``dec_pipe_strict``
     - decode, pipe
     - level
     - Domain mask per core and the strict bit
   * - ``reg_pipe_inj_arm``, ``reg_pipe_inj_mask``, ``pipe_reg_inj_done``
     - regs, pipe
     - level, done a pulse
     - ECC injection per bank
   * - ``bank_err``, ``ing_err``, ``byp_err``, ``rcfg_err``
     - units, regs
     - always taken
     - Error reports with class and count, ``src_reg_err`` at the register
       block

RAM organisation
----------------

Each array goes through ``rwz_ram_1r1w``, which tiles arrays above 4,096 bits
with 128x64 register-file macros and keeps smaller ones in flops. The tag
array of a sub-array is one wrapper with a row per set and 16 codewords per
row, so one way is written alone through the write mask. The pLRU array keeps
four sets per 60-bit word.

.. list-table::
   :header-rows: 1

   * - Array
     - Full build
     - Macros
     - Layout build
     - Macros
   * - tag, 2 sub-arrays per bank
     - 512 x 768 each
     - 96
     - 128 x 800 each
     - 26
   * - pLRU, 2 sub-arrays per bank
     - 128 x 60 each
     - 2
     - 32 x 60 each
     - flops
   * - line-data buffer per bank, one array per beat
     - 64 x 256 each
     - 8
     - 64 x 256 each
     - 8
   * - writeback buffer per bank, data and strobes
     - 128 x 288
     - 5
     - 128 x 288
     - 5
   * - total per bank
     -
     - 111
     -
     - 39
   * - bypass write RAM, one
     - 64 x 288
     - 5
     - 64 x 288
     - 5
   * - bypass read RAMs, one per bank
     - 32 x 256 each
     - 8
     - 32 x 256 each
     - 8

The full build has 235 macros and the layout build 91. Each line-data array
fills half of its macros' words, which buys a whole-line read per cycle. In
the formal build the tag and pLRU arrays and the line-data buffer are flops,
while the writeback buffers (5 macros each) and the bypass RAMs (13) still map
to macros.

Budgets
-------

Measured figures come from one ``make test`` run of the integrated design on
Verilator, with the named test.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Target
     - Budget
     - Measured (``make test``)
   * - 0.45 lines per cycle per bank
     - The AR channel carries at most 0.5. About a fifth of random
       ReadShared/ReadUnique requests take their data from an owner and read
       nothing, so 0.45 reads per cycle needs about 0.57 requests and 0.45
       releases per cycle, more than one lane takes. The second lane carries
       releases on the sub-array that the traffic lane leaves free. A request
       lives about 95 cycles, so about 43 of the 60 general entries are busy.
     - 0.475 (bank 0) and 0.473 (bank 1) AR lines per cycle
       (``test_throughput``)
   * - ARVALID 5 cycles after REQ
     - REQ in cycle 0, stage A 1, S1 2, S2 3, S3 4, ARVALID 5. Nothing may be
       added between the queue head and stage A or between S3 and the AR
       register.
     - 5 cycles (``test_read_miss_latency``, ``test_throughput``)
   * - MOVE within 6,000 cycles
     - Drain about 150 cycles with arbiter priority (about 700 without it).
       Sweep at one set per two cycles per bank, 2 x 1,024 cycles plus about
       2 x 110 for sets that need more than one pass. Settle about 50. About
       2,500 in all.
     - 4,410 cycles for one core with 1,024 tracked lines, half dirty,
       while 15 cores run random traffic (``test_rcfg_move_target``),
       broken down below. 2,234 cycles with a set full
       (``test_dr8_set_full_during_move``).
   * - Other cores at 85% during MOVE
     - The sweep uses the second lane on the sub-array that traffic leaves
       free, so it takes few lookup slots. Sweep BIs hold at most 8 general
       entries, leaving 52 against the 43 needed. W carries about 0.23 lines
       per cycle of traffic and 0.13 of moved dirty data, under its 0.5.
     - Ratio 1.019 (1.168 against 1.146 accepted requests per cycle). W at
       0.002 and 0.000 lines per cycle in the two banks, against 0.000
       without the MOVE, since the moved dirty lines go into the slice
       (``test_rcfg_move_target``). With mixed traffic, 94.1% to 96.5% of the
       same run without the MOVE, and 96.3% to 99.5% with the moving lines in
       one sub-array of each bank (``test_rcfg_move_target_mixed``,
       ``test_rcfg_move_target_mixed_one_subarray``, seeds 1 to 4).

Figures with no target, from the same run:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Measured (``make test``)
   * - AR lines per cycle with CleanUnique and shared lines mixed in
     - 0.390 and 0.348 (``test_dr9_throughput_with_snoops``)
   * - Bypass bandwidth, bypass traffic alone
     - 38.8 bytes per cycle (``test_bypass_bandwidth``)
   * - Bypass bandwidth, mixed random traffic
     - 2.93 bytes per cycle (``test_bypass_random_mixed``)
   * - Bypass beside saturating core traffic
     - 3.8 bytes per cycle beside 1.15 core responses per cycle
       (``test_bypass_no_starvation``)

``test_dr10_move_drain`` also reports a MOVE under full queues, 2,306 cycles
with a drain of 148.

MOVE breakdown
~~~~~~~~~~~~~~

``test_rcfg_move_target`` reads step counters kept by the bound checkers of
the reconfiguration engine, the sweep walker and the trackers, and prints them
as METRIC lines. The figures below are from one run of that test (``make
test``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Step
     - Cycles
     - Counted as
   * - Drain
     - 6
     - Engine in DRAIN. The moving core has nothing in flight in this test,
       so only the 6 quiet cycles of the status check remain.
   * - Sweep
     - 4,370
     - Engine in SWEEP, from the walker's start to its done
   * - Settle
     - 29
     - Engine in SETTLE
   * - Check, swap, interrupt and the register access
     - 5
     - The rest, from the command write to the interrupt
   * - Total
     - 4,410
     -

The sweep made 3,031 passes in both banks, 2,048 first passes (one per set)
and 983 revisits. At one pass every two cycles per bank they fill about 3,030
of the sweep's 4,370 cycles. In the other cycles a cursor had only revisits
left that waited for room for a sweep BI, and offered nothing. The revisits
are spread over the whole sweep, because a cursor takes new rows ahead of its
revisit queue until the queue fills. Every set had had its first pass 4,348
cycles after the start, and 21 cycles of revisits followed.

The revisits come from the sweep BI entries. The moving core's lines lie one
per set in sets 0 to 511 of each bank, so 1,024 sets each need a sweep BI. A
pass that finds no BI entry ready leaves its set for a revisit, and the
tracker counters show two causes.

* The KEPT entry is not ready. A new one is picked from the free entries and
  cleared in the snoop engine only after the previous one became a BI, which
  takes at least two cycles, so the pass right behind a birth finds none. This
  held for 1,339 cycles of the sweep in bank 0 and 1,325 in bank 1.
* All 8 sweep BIs are in use, each waiting for its snoop answer and, for a
  dirty line, the writeback. This held for 318 cycles in bank 0 and 372 in
  bank 1.

The budget above assumed about 110 revisits per bank, which holds only when a
BI entry is ready for nearly every pass that needs one.

The sweep-active flag (see Sweep BIs) lets the first pass of a sweep get a
BI and returns the KEPT entry as soon as the sweep is done. It does not
shorten this MOVE, which took 4,207 cycles on the previous revision with the
64-cycle timer.

We tried a second KEPT entry on a working copy, picked and cleared while the
first waits for its pass, and ran ``test_rcfg_move_target`` on it. That was
before revisits waited for room for a sweep BI, and the table compares it
with the walker of that time. The change was not kept, because the sweep did
not get shorter:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure of ``test_rcfg_move_target``
     - One KEPT
     - Two KEPT within the 8
     - Two KEPT beside the 8
   * - MOVE, cycles
     - 4,262
     - 4,280
     - 4,299
   * - Revisits
     - 2,136
     - 2,160
     - 2,152
   * - KEPT entry not ready, cycles (bank 0 / bank 1)
     - 1,307 / 1,336
     - 1,171 / 1,197
     - 8 / 19
   * - All 8 sweep BIs in use, cycles (bank 0 / bank 1)
     - 590 / 560
     - 767 / 754
     - 1,927 / 1,934
   * - Other cores' rate against the run without the MOVE
     - 97.0%
     - 99.1%
     - 94.9%

With both KEPT entries held beside the 8 sweep BIs, a cleared entry was nearly
always ready, and the waits moved to all 8 sweep BIs in use. The sweep is
therefore bound by the number of sweep BIs and how long each takes to get its
answer and write back its dirty line. The revisits of the first kind in the
breakdown above are a symptom of that bound, not its cause. Fewer revisits need more sweep BI entries or shorter BIs, and either
holds more general entries out of the credits, so the 85% target must then be
measured again.

MOVE with the lines in one sub-array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_rcfg_move_target_mixed_one_subarray`` puts the moving core's lines in
the even sets of bank 0 and the odd sets of bank 1, and the mixed MOVE's
traffic on 16,384 consecutive lines. The moving core stores to every other
line, so all 512 dirty lines are in bank 0, and each hits in the slice. Every
dirty sweep BI of bank 0 then writes its line into the same data sub-array
from the writeback buffer, beside that sub-array's own traffic of WriteBacks,
fills and hit reads. Two parts of the design keep the other cores' rate:

* The line buffers of the data lane (see Line buffers) let writes in a row
  issue two in three cycles. A write that read its slot only at the head took
  about three lane cycles, and the sub-array's queue then grew, fills waited
  in the fill buffer and held R back for the whole bank, reads stayed in the
  tracker longer, and bank 0 ran out of credits. The cores' 16 outstanding
  requests then filled with bank 0's, so bank 1 got fewer requests as well.
* A filter sweep's revisits wait for room for a sweep BI (see Sweep BIs and
  the walker). Otherwise the cursor that holds the moving lines offers
  revisits that find no entry, and once the other cursor of its bank is done
  every such pass is owed and urgent, and takes the traffic lane's
  sub-array in one cycle of two.

With both, the MOVE takes 3,685 to 3,741 cycles over seeds 1 to 4, and the
other cores keep 96.3% to 99.5% of the rate of the same run without the MOVE
over the same cycles. Each part alone left the target missed on a working
copy of the design (seed 1 of the same test).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Design, seed 1
     - MOVE, cycles
     - Against the same cycles without the MOVE
     - Against the 4,000 cycles before
   * - Revisit hold, no line buffers
     - 4,086
     - not measured
     - 75.6%
   * - Line buffers, no revisit hold
     - 3,368
     - 83.0%
     - 91.4%
   * - Both
     - 3,741
     - 97.0%
     - 107.5%

One-port RAM wrapper
~~~~~~~~~~~~~~~~~~~~

``rwz_ram_1p`` carries the LLC data arrays. It takes one access a cycle, a
read or a write, and has no write mask, so a partial write is a read, a merge
and a write by its caller. Arrays of more than 4,096 bits are tiled from
one-port macros 256 words deep: fakeram7_256x256 when the width is a multiple
of 256, else fakeram7_256x32 with the width padded to a multiple of 32. The
upper address bits pick a row of macros, and only that row gets its chip
enable. Smaller arrays are flops.

``READ_LATENCY`` is 1 by default, and the inputs then go straight to the
macros. With ``READ_LATENCY`` = 2 every access is registered first and reaches
the array a cycle later, so read data comes two cycles after the read. Each
macro row then has its own flops for chip enable, write enable and address,
loaded only by accesses to that row, and one set of write data flops serves
all rows. Accesses still take effect in the order given, so a read sees every
earlier write. The wrapper has no reset, and these flops follow ``en``, which
is low during reset, from the first clock edge of reset on. The LLC data unit
uses ``READ_LATENCY`` = 2, for the timing given with that unit.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Meaning
   * - ``clk``
     - in
     - Clock
   * - ``en``
     - in
     - One access this cycle
   * - ``wr``
     - in
     - The access is a write, else a read
   * - ``addr[ADDR_W-1:0]``
     - in
     - Word address, ``ADDR_W`` = clog2(``DEPTH``)
   * - ``wr_data[WIDTH-1:0]``
     - in
     - Word written
   * - ``rd_data[WIDTH-1:0]``
     - out
     - Word of the last read, from ``READ_LATENCY`` cycles after it until the
       next read's word

The platform's Liberty files do not say what a macro's output does during a
write, and our models show the written word. The wrapper therefore keeps the
row of the last read and a copy of its word, taken in the cycle after the
macros read, and drives ``rd_data`` from the macros in that cycle and from the
copy after it. A write never disturbs ``rd_data``, at the cost of one flop per
data bit. Flop arrays read into their own output register and hold it anyway.

.. list-table::
   :header-rows: 1

   * - Array per data sub-array
     - Full build
     - Macros
     - Layout build
     - Macros
   * - data words
     - 4,096 x 512
     - 2 x 16 fakeram7_256x256
     - 1,024 x 512
     - 2 x 4 fakeram7_256x256
   * - check words
     - 4,096 x 64
     - 2 x 16 fakeram7_256x32
     - 1,024 x 64
     - 2 x 4 fakeram7_256x32

Synthesis of the wrapper alone with ``READ_LATENCY`` = 1, with the
platform's slow-corner cells and macro libraries at the earlier 2,780 ps clock and 30%
of the period on each port, gave
32 fakeram7_256x256 and 517 flops for 4,096 x 512 (worst setup slack +926 ps),
32 fakeram7_256x32 and 69 flops for 4,096 x 64 (+1,125 ps), and 680 flops and
no macro for 16 x 40 (+1,297 ps). It is not yet placed or routed.

LLC replacement
~~~~~~~~~~~~~~~

``rwz_llc_replace`` chooses the way of an allocating miss in S3, and
``rwz_llc_plru_touch`` makes a way the most recent. Both are combinational.
The 7-bit tree pLRU of a set uses the filter's encoding. Node n has children
2n+1 (the lower ways) and 2n+2 (the upper ways), and a node bit of 1 marks the
upper child as older. Node 0 splits ways 0-3 from 4-7, and nodes 3 to 6 each
hold a pair of ways.

A miss takes the lowest invalid way that is not pinned. With none, it walks
the tree from the root, and each node picks its older child when that child
holds a way that is not pinned, else the other child. When every way is
pinned, nothing is allocated. An invalid way that is pinned is skipped too,
because an uncorrectable tag error can drop a pinned way while its entry still
owns it. The caller also refuses allocation when it is disabled by register,
or when the victim is dirty and no writeback-buffer slot is free. It reads
the victim's dirty bit from its own copy of the tag entry.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port of ``rwz_llc_replace``
     - Direction
     - Meaning
   * - ``way_valid[7:0]``
     - in
     - Valid bit of each way, after correction and forwarding
   * - ``way_pinned[7:0]``
     - in
     - Ways pinned by tracker entries, corrected for pins set and freed since
       S1
   * - ``plru[6:0]``
     - in
     - pLRU state of the set
   * - ``alloc_ok``
     - out
     - Some way is not pinned
   * - ``alloc_way[2:0]``
     - out
     - Way to allocate, valid with ``alloc_ok``
   * - ``alloc_hot[7:0]``
     - out
     - The same way one-hot, zero without ``alloc_ok``
   * - ``victim_valid``
     - out
     - The way holds a line, which is evicted

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port of ``rwz_llc_plru_touch``
     - Direction
     - Meaning
   * - ``plru[6:0]``
     - in
     - pLRU state of the set
   * - ``way[2:0]``
     - in
     - Way that hit or was allocated
   * - ``plru_next[6:0]``
     - out
     - State in which each node on the way's path marks the other child as
       older

The tag array of a sub-array (``rwz_llc_tag_array``) keeps the pLRU in an
array of its own, one set a row. At 512 x 7 bits (3,584) it stays under the
wrapper's 4,096-bit threshold, so it is built from flops. Synthesis of the tag
array alone in the full build gave 16 fakeregfile_128x64 for the tags and
3,591 flops in 1,944 um2 for the pLRU, where one macro takes 275 um2. Four
sets of LLC pLRU beside the four sets of filter pLRU in each word of the
filter's pLRU array would cost one more macro per sub-array instead.

LLC data unit
-------------

The data unit of a bank (``rwz_llc_data``) holds the LLC data arrays and runs
every data op that the lookups of the LLC decide. Each sub-array has a lane of
its own (``rwz_llc_data_lane``) with an in-order op queue, its two one-port
arrays (512 data bits and 64 check bits a line, addressed {row, way}), an
array stage, a decode stage and a result stage. The fill buffer and the three shared ports
(line-data slot write, writeback-buffer read and writeback-buffer write) serve
both lanes. Each shared port keeps its choice of lane until the transfer is
taken, and the other lane goes first next time.

Queues and places
~~~~~~~~~~~~~~~~~

A lane's queue has ``LLC_POOL_PLACES + TRK_ENTRIES`` places (16 + 64 in the
full build) and takes up to four pushes a cycle, in this order:

* the ops that the lookup's S4 pushes, first port first (at most
  ``LLC_POOL_OP_MAX``, two, for a WriteBack that evicts a dirty line: the
  victim read, then the write),
* the tracker's join of an entry's later op,
* a fill whose line the fill buffer has just completed.

The victim read and the write of a WriteBack that evicts a dirty line touch
the same way, and the port order puts the read first. Other ops of one cycle
touch different ways. The pool size ``LLC_POOL_PLACES`` is set by the build's
configuration package (16 in every shipped build). An
entry's later op is placed in S3 (``pipe_llc_hold_s3``, up to three a cycle:
the request, the BI of its filter victim and a sweep BI), which records its
set and way. It joins when the tracker has its data or answer
(``trk_llc_join``: read, write from a slot, or cancel when no op is needed) or
when the fill buffer holds its whole line. Each entry has exactly one place,
so the queue can never hold more than the pool plus one op per entry. An entry
must not free before the done of its later op, and the checker refuses a new
place for an entry whose op is still queued.

Pool accounting
~~~~~~~~~~~~~~~

Stage A reserves on ``pipe_llc_pool_take_a`` the number of ops that its op's
S4 may push (0 to 2), and S4 gives the same number back on
``pipe_llc_pool_give_s4`` in the cycle in which it pushes. An op pushed by S4
holds its place until it leaves the queue for the arrays. The lane registers
``llc_pipe_pool_ready`` when reservations plus queued pool ops, after this
cycle's changes, leave room for two more, so stage A can admit one op a cycle
per sub-array and the pool can never overflow. Pool ops wait only for the
line-data port, the writeback-buffer ports and writeback data that is already
arriving, none of which waits on requests or releases. A release is therefore
delayed by a full pool but never blocked.

Ops
~~~

The head of the queue issues to the arrays in a cycle where the result stage
does not write back. The arrays are built with ``READ_LATENCY`` = 2, so every
access, a result-stage write included, reaches the macros a cycle after it
issues. A read spends that cycle in the array stage (X), then goes through the
decode stage, which checks and corrects all eight words, and the result stage,
which hands the line over. Writes need no further stage.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Op
     - Array access
     - Before and after
   * - hit read
     - read
     - Corrected line and error flag to the entry's line-data slot. A line
       that corrected a word and has no uncorrectable word is written back
       by the result stage in its first cycle.
   * - victim read
     - read
     - Corrected line and error flag to a writeback-buffer slot. Never
       written back, since the line leaves.
   * - write
     - write
     - The slot is read into a line buffer first (see Line buffers), and
       the line issues from that register.
   * - fill
     - write
     - From the fill buffer. A fill from an errored R writes check bits that
       are uncorrectable in every word (two Hamming bits flipped, parity
       kept).
   * - merge
     - read, then write
     - The slot is read into a line buffer first. The decode stage merges
       its bytes by their strobes into the corrected line. A word that was
       uncorrectable and is not wholly overwritten stays uncorrectable.

Ops on one line reach the arrays in queue order. A head op waits while an op
of its line that may still write back (a hit read or a merge) is in the array,
decode or result stage, so a scrub or merge never lands over a younger write.
The scrub is skipped when the head of the queue is a write or fill of the same
line. An unloaded hit read issues in its S4 cycle (see below), is read by the
macros a cycle later, is decoded in the cycle after that and offers the
line-data write three cycles after S4.

The head of the queue and the op behind it sit in registers. A read issues
only when the array stage holds no read and the decode stage is empty or sure
to move on in that cycle, judged from registers, so the array inputs never
wait on a port's ready. The decode stage is then free when the read leaves the
array stage, before the macros' output changes again. Back-to-back reads
therefore run at one in two cycles per sub-array, above the budget of about
0.4 ops per cycle, and writes can issue in the cycles between.

With the queue empty, the first op that S4 pushes can issue in its push
cycle when it is a hit or victim read, under the same checks as the head.
Without this the head register would hold it for a cycle. Ops that read a
writeback slot first, joins and fills always issue from the head. A tracker join is registered
before it is pushed, which keeps it behind the S4 pushes it must follow.

Every push of a cycle is written into the ring behind these two registers,
even when one of them takes the first push at once, and the ring then skips
that copy. The ring's write enables therefore depend only on the push valids
and its own pointers, never on the issue. On a pop the op behind the head
moves into the head. One op a cycle then moves into a free head or next
register: the oldest op of the ring, or with the ring empty the first push of
the cycle. A push that issues in its own cycle is skipped in the same way, and
the head stays empty, so the other pushes of that cycle reach the head from
the ring a cycle later.

Line buffers
~~~~~~~~~~~~

A write or merge takes the line of its writeback slot from one of the lane's
two line buffers, registers of 512 data and 64 strobe bits. One buffer belongs
to the head and the other to the op behind it, and a pop hands the second one
to the new head. The head reads its slot first. Once the head needs no read
(it reads the arrays, fills, or has its line asked for or held), the op
behind it reads its slot into the other buffer while the head waits or
issues. A read goes over the shared writeback-buffer read port, its line is
on the port one cycle after the grant, and the buffer registers it at the end
of that cycle, so a write issues two cycles after its grant at the earliest,
from a register. Writes in a row then issue two in every three cycles per
sub-array when the port grants at once. Whether the head waits for its line is
kept in a register, set from the op that moves into the head, so the slot
reaches the shared port through one multiplexer from flops.

* Slots are read in queue order, each once, and never more than two ahead of
  the issue.
* A buffer is written only in the cycle after its grant and frees when its op
  leaves the head.
* A merge reads its buffer again in the decode stage, so no slot is read while
  a merge is in the array or decode stage. The op behind a merge at the head
  waits with its read as well, so a read that the port has refused is always
  asked again for the same slot.

A line buffer only decides when a write or merge is ready to issue, so the
order of array accesses stays as above.

Fill buffer
~~~~~~~~~~~

R may interleave the beats of different IDs, so the first beat of a fill is
kept per entry in a 1R1W array of ``TRK_ENTRIES`` beats and is never held
back. The last beat takes one of ``LLC_FILL_SLOTS`` (4) line slots, and the
first beat is read out beside it. ``llc_mem_r_ready`` is low only for a last
beat of a fill while all four slots are taken. Line slots drain through the
queues whatever R does, so a held R always moves again. A slot frees when its
fill writes the arrays.

Errors and injection
~~~~~~~~~~~~~~~~~~~~

Every read reports corrected or uncorrectable words on ``llc_err`` of its
sub-array in the cycle after it reaches the result stage, never after its
done, with the number of words in error,
the set, the way and the syndrome of the lowest uncorrectable word (else of
the lowest corrected one). A merge leaves out the words that it strobes in
full. While ``reg_llc_inj_arm`` is high, the bits of
``reg_llc_inj_mask``, laid out as the array line {check, data}, are flipped
in the next array write of either sub-array (the even one in a tie),
including a scrub or merge write. ``llc_reg_inj_done`` marks that write, and
the register block clears the arm on it.

Timing
~~~~~~

The data unit was synthesized alone in the full build, with the slow-corner
cells and macro libraries at the earlier 2,780 ps clock and 30% of the period on each
port. With the macros driven straight from the issue logic, the worst setup
slack before repair was -303 ps in the even lane and -195 ps in the odd one,
at the macro address pins, because one gate drove the address of all 64
macros of a lane. The ring places behind the S4 push valids missed by 40 ps.
With the registered array inputs and the ring placement above, the worst
slack before repair is +229 ps and +275 ps, at the result-stage flags behind
the decode of a read. The layout estimate of the same run leaves 61 ps on
that path (17 ps before). The unit has not been placed or routed.

The early issue of an S4 read puts the pipeline's S4 push registers, through
its sub-array select and one more multiplexer, in front of the line compares,
the issue and the array input registers. In a synthesis of the full build with
``make synth`` (ideal clocks, wires by fan-out, before repair) the array input
registers kept +1,150.6 ps and the array stage's op +780.8 ps. That run missed
the clock before repair on other paths of the bank (worst -515.0 ps, from the
pipeline's S3 into S4, the data unit's entry places and pool ready, the
memory master and the sweep walker), as a run of the same script on the
revision before this change did (worst -589.2 ps). The data unit's decode
into the result-stage flags, which this change leaves alone, came out at
-132.6 ps in that run and +102.8 ps in the earlier one.

The line buffers were timed in the bank synthesis of ``make pnr`` for bank 0
of the layout build (slow corner, 2,777 ps, medium effort). Its layout
estimate met the clock with 11 ps to spare, against 10 ps for the revision
before the line buffers, and in both runs the latest path lies in the
pipeline's S2 to S3. Before repair, a write's data from a line buffer through
the encoder to the array input registers kept +1,294.1 ps. The worst path out
of a lane, from the head's valid through the writeback-buffer read request,
the shared port's choice and the buffer's slot checks to the read address of
its beat RAMs, kept +11.1 ps, where the earlier revision kept +317.2 ps on
these ends and had its worst lane path at -7.1 ps, from the result stage into
the check array's input registers.

Ports
~~~~~

Arrays with one element per sub-array are indexed by the sub-array.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 40

   * - Signals
     - From, to
     - Handshake
     - Content
   * - ``pipe_llc_pool_take_a``
     - pipe, llc
     - always taken
     - Pool places reserved by stage A, per sub-array
   * - ``llc_pipe_pool_ready``
     - llc, pipe
     - level
     - Room for two more ops, per sub-array
   * - ``pipe_llc_hold_s3``
     - pipe, llc
     - always taken
     - Entry, set and way of an entry's place, and whether it fills
   * - ``pipe_llc_pool_give_s4``, ``pipe_llc_push_s4``
     - pipe, llc
     - always taken
     - Reservation given back and up to two ops (kind, {row, way}, entry,
       slot), per sub-array
   * - ``trk_llc_join``
     - trk, llc
     - always taken
     - Entry, read, write from a slot, or cancel
   * - ``llc_trk_rd_done``
     - llc, trk
     - always taken
     - Hit read (line in the slot), victim read (line in the slot) or merge
       done, with entry, slot, line and error flag, per sub-array
   * - ``llc_trk_wr_done``
     - llc, trk
     - always taken
     - Write or fill written, per sub-array. The entry of a fill may free
       from the next cycle.
   * - ``mem_llc_r``
     - mem, llc
     - valid/ready
     - R beat on its way to the line-data slot (entry, beat, error, data).
       The beat passes only with ready.
   * - ``llc_mem_ldb``
     - llc, mem
     - valid/ready
     - Whole line with error flag into an entry's line-data slot. The
       tracker takes the handshake as the slot write of a hit line.
   * - ``llc_mem_wb_rd``
     - llc, mem
     - valid/ready
     - Slot to read. Ready means the port is free and the slot holds its
       whole line. Line and strobes follow ``LLC_WB_RD_LATENCY`` (1) cycle
       later, and the slot is not read again.
   * - ``llc_mem_wb_wr``
     - llc, mem
     - valid/ready
     - Victim line with error flag into a slot reserved in S3
   * - ``reg_llc_inj``
     - regs, llc
     - level
     - ECC injection arm and mask, and the done pulse
   * - ``llc_err``
     - llc, regs
     - always taken
     - Corrected or uncorrected data error, per sub-array

Verification
~~~~~~~~~~~~

``make unit-llc-data`` runs the unit testbench (``dv/unit/llc_data``) on the
formal build's geometry, where 16 lines per sub-array make ops meet often on
one line. The testbench stands in for the pipeline, the tracker, R and both
buffers. Its model of the data arrays keeps what each way holds and applies
every op in the lookup order of its line, with its own SECDED code, and it
checks every line handed over, every done and every error event.

* Random op streams on both sub-arrays for 6,000 cycles, with random ready on
  all three ports, writeback data arriving up to 6 cycles late, errored fills
  and interleaved R beats.
* The pool filled to its limit behind held hit reads, and the fill buffer
  filled until R is held.
* Injected single-bit errors (corrected, reported, and gone on the next read)
  and double-bit errors (flagged to the line-data slot, the done and the error
  event).
* DR19: a corrected error in a dirty victim read while a write of its way
  follows, and a corrected hit read followed at once by a write of its way.
* DR22: an errored fill followed by a hit that flags every word.
* Owner answers: a read after a no-data answer, a dirty-data write and a
  cancelled place.
* DR20: with the pool full behind held hit reads, an entry place and join
  for every free entry on the same sub-array.
* The unloaded hit read (line-data write offered 3 cycles after S4) and hit
  reads back to back on both sub-arrays (0.6 lines a cycle or more through
  the one line-data port).
* Writes back to back on one sub-array with whole slots and ready ports (0.6
  a cycle or more, from the line buffers), and on both sub-arrays through the
  one writeback-buffer read port.

Message model
=============

The message model (``model/rwz_messages.m``) checks the coherence protocol of one
bank at the level of whole messages. Two cores, each with its own MESI state per
line, talk to the home node over the five core channels. Each channel is a FIFO
per core, and nothing orders one channel against another, so a snoop can overtake
a RelComp and a snoop response can overtake a WriteBack. The node holds a filter
of one set with one way in every run but ``llc_miss``, so a miss to one line
evicts the other and starts a back-invalidation (BI). Lookups, release ops and snoop-response handling are
atomic steps, taken in any order the rules allow.

A bypass agent (the DMA side) makes one line access at a time, a read or a
write, into a line of an active window. Its piece takes a general tracker
entry and passes the hazard rule like a request, and leaves the filter alone.
A read takes memory's value at its lookup, and a write reaches memory when the
piece completes. One WINDOW command moves the bypass window from line 1 (the
old range) to line 0 (the new range), or opens a window on line 0 when no
window was active.

The LLC runs add the bank's slice of the last-level cache, one set shared by
both lines. A line is absent from it, clean or dirty, and its way is pinned
while an ACTIVE entry depends on it. In these runs every memory read and
write passes through the slice as the specification's outcome table for the
slice gives, and the slice's copy is one more place that holds a value of the
line.

What it covers
--------------

* ReadShared, ReadUnique and CleanUnique with the transaction table of the
  specification, including the eager filter update at lookup and CleanUnique
  after its copy was invalidated.
* The tracker's per-line order: one ACTIVE request per line, the hazard rule
  against ACTIVE entries and older WAITING or PARKED entries, parking, and the
  replay of the oldest PARKED entry when an entry of the line frees.
* Traffic BIs born ACTIVE at the lookup that evicts, which snoop only once no
  ACTIVE request holds their line.
* WriteBack and Evict with RelComp, the release-seen bit per target, and the
  wait of an owner's "release pending" answer, in both orders of RelComp against
  the snoop.
* Responses sent only after every snoop response and awaited release, and a
  request freed only when its requester takes the response.
* One MOVE of core 1 at any time: its REQ port closes, its queued requests and
  tracker entries drain, the sweep clears its presence bits and starts a sweep
  BI for each line, settle waits for every snoop to core 1, and the swap moves
  it to domain 1.
* One WINDOW at any time, before or after the MOVE but never beside it. Core
  requests into either range are held at admission, those already queued
  included, and bypass accesses into either range wait at decode. The
  command then waits until no tracker entry of either range is live, sweeps
  the new range with clean-invalidate (a sweep BI that snoops every holder
  with SnpInvalid and writes dirty data to memory), waits for the bypass
  access decoded under the old window and for the range entries to drain
  again, and makes the window live.
* Bypass reads and writes in the old window while the command runs, and in
  the new window after it.
* In the slice, requests with no owner to snoop read a held line or fill the
  way they allocate, and requests that snoop an owner pin a held way and mark
  it dirty, so the owner's dirty data, or the read after an answer without
  data, uses the way. After a miss they use memory as before.
* WriteBacks write a held way, allocate a way on a miss when no entry of the
  line is ACTIVE, and otherwise go to memory. Evicts leave the slice alone.
* BIs, of a victim or of a MOVE sweep, pin a held way and mark it dirty, and
  send dirty data to memory after a miss.
* Allocation takes a free way or the set's unpinned line. A dirty victim is
  written to memory at the lookup that chooses it. A miss may also allocate
  nothing, which stands for ALLOC_DIS and for a dirty victim with no free
  writeback slot.
* The WriteBack crossing a snoop or a BI on both paths, with the slot of a
  WriteBack that misses joining the line's memory order at its release's
  lookup, behind any victim of the line chosen earlier (DR21).

Every message that a state does not expect stops the run with an error, on the
core side (a DataE with no request, a CompE after the copy was lost) and on the
node side (a snoop response that no entry expects, data from a core that is not
the owner).

Checks
------

* At most one core holds a line in E or M.
* Data. A store marks every other copy of the line stale (memory, the slice,
  caches, data in flight and line-data slots). Every DataE and DataS must
  carry the latest value, and every valid copy must be latest. Whenever no
  core holds the line in M and no WriteBack or dirty snoop response is in
  flight, the slice must hold the latest value if it holds the line, and
  memory must hold it if the line is absent or clean in the slice.
* A clean way always holds what memory holds, a pinned way holds its entry's
  line, and neither the filter nor the slice holds more lines than its ways.
* A fill, dirty data or a read aimed at a way that no longer holds its line
  stops the run, as does a victim whose fill has not been written.
* Inclusion: every valid copy has its presence bit, or an ACTIVE entry still
  awaits that core's snoop response.
* An owned filter entry has exactly one holder.
* One ACTIVE request per line, older than every other request of the line.
* As the window goes live, no core holds the new range's line in S, E or M,
  and memory holds its latest data. In the ``window`` run no core holds it
  or has a request for it outstanding after that either. Every bypass read
  returns the latest written value, before and after the command.
* A bypass piece is ACTIVE only when no request of its line is ACTIVE, and
  only ahead of the line's waiting requests.
* Deadlock (stuttering) and three liveness properties: from every state the
  tracker, the bypass agent and all channels can drain, and a started MOVE or
  WINDOW can finish.

Sizes and results
-----------------

Two cores and two lines share one filter set, which has one way except in
``llc_miss``. Line 1 is used by core 0 only, to force BIs of line 0 and to
give core 0 traffic in another line during a move. Core 0 keeps line 1 clean
there: it reads it with ReadUnique and never stores to it. The tracker has four
general entries, one traffic BI entry and one sweep BI entry per line, and
one entry key for the bypass piece. Each channel holds two messages, which no
legal run exceeds.

``make model`` runs the same source six times, with constants changed by the
run's sed expressions in ``model/Makefile.inc``:

* ``messages`` has the MOVE and no window. The bypass agent stays idle,
  because no window is active.
* ``window`` moves the window from line 1 to line 0, with the MOVE before or
  after it. Firmware writes WINDOW only once no core request into line 0 is
  outstanding, and the range is checked after the window is live, with bypass
  reads and writes into it. Both cores may use line 1 once it has left the
  window.
* ``window_queued`` is the same command with requests into line 0 queued or
  admitted when it starts. The range is checked as it goes live, and no
  bypass access enters the new window afterwards (see the counterexample
  below).
* ``window_open`` opens a window on line 0 with no window active before, and
  no MOVE. Core 0 keeps using line 1 during the command, so its misses evict
  line 0 and start traffic BIs in the range while the holds are on. The checks
  are those of ``window_queued``.
* ``llc_hit`` gives the slice two ways and holds both lines clean in it from
  the start, so every lookup hits. The filter keeps its one way, so every
  miss of the filter makes a traffic BI of a held line. There is no MOVE.
* ``llc_miss`` gives the filter two ways and the slice one, so an allocation
  of one line evicts the other, and any miss may also allocate nothing. The
  MOVE runs, so its sweep BIs meet line 0 both held and absent. This is the
  smallest size at which DR21 can happen: core 1 has line 0 in M and its
  WriteBack in flight while core 0's miss of line 1 evicts line 0's dirty
  way, and core 0 then reads line 0.

A hand run with one filter way and one slice way, no MOVE and optional
allocation reaches the lookup whose filter victim is the slice's only other
line. It found no error in 2,174,628 states, with the model as it was before
line 1 was kept clean. ``make model`` does not repeat it, because it is larger
than ``messages``.

=================  ==========  ============
run                states      checker time
=================  ==========  ============
``messages``          519,768         128 s
``window``            424,725         160 s
``window_queued``     262,045         111 s
``window_open``       359,174         103 s
``llc_hit``           362,849          66 s
``llc_miss``          208,134          92 s
=================  ==========  ============

The table is the ``make model`` run of this revision, two runs at a time,
each checker with two threads at low priority on the 8-core development
machine while other jobs kept its load average between 12 and 14. Every run
ended without error inside the five-minute limit that ``MODEL_TIMEOUT`` sets.
The time includes the liveness proof after the search, which runs on one
thread.

What it leaves out
------------------

* A third core, which was not run. With both lines open to both cores the run
  passed 35 million states without ending in five minutes, so line 1 is kept
  to core 0.
* Strict mode off. Domain masking is modelled, but with strict clear a line
  shared across domains is not kept coherent, so the run uses strict mode, in
  which an out-of-domain holder is snooped as well.
* Parking for a BI entry. With one way and two lines the only line that can
  miss is the one whose BI is running, and it parks on the hazard first. The
  model stops with an error if the case is reached. The pipeline model covers
  it.
* The priority of sweep BIs over new requests for a freed general entry. A run
  by hand with two general entries, in which requests and the sweep compete
  for entries, found no error in 1,373,993 states (47 s). ``make model`` does
  not repeat it.
* Data beats, error flags, the memory master's queues and the bypass unit's
  bursts. A memory read or write is one step at the node, which matches the
  memory master's rule that accesses to one line leave in arrival order. A
  bypass access is one line piece, one at a time, and a burst that misses
  every window (DECERR) is not issued, since it reaches neither memory nor
  the filter.
* Silent E to M is the only store, and repeated stores to an M line change
  nothing in the model.
* Dirty data of line 1 in every run but ``window``, where both cores use it.
  Core 0 never stores to it, so its WriteBacks, dirty snoop data and dirty
  victims are checked on line 0 only. With those stores ``messages`` took
  708,605 states and 289 s on the loaded machine, too close to the limit.
* The other seven windows and overlapping windows. The model has one window,
  so the copy of only the named window (DR14) is left to directed tests.
* MAINT, and a second WINDOW.
* The statuses that reach the reconfiguration engine one or two cycles late.
  Each wait in the model sees the tracker and the bypass agent as they are.
* In the slice: LLC MAINT and its revisits of pinned ways (DR23), the pLRU
  choice, tag and data errors (DR19, DR22), and the data unit's queues, entry
  places and pool (DR20). A hit read, a dirty-data write into a way and a
  victim write are single steps, so the order of data ops on one way is
  checked only as far as the steps of one line are ordered.
* The slice beside a window. The bypass piece reads through the slice and a
  write that hits pins its way and writes it, but no run has both.
* A lookup whose filter victim is the only other line held in the slice. The
  ``llc_hit`` run has a way for each line and ``llc_miss`` a filter way for
  each line, so only the hand run with one way in each reached it.

Each run leaves out more:

* ``messages``: the WINDOW and every bypass access.
* ``window``: core requests into line 0 that are outstanding when the command
  starts, and traffic BIs during the command, since line 1 is in the window
  until the copy and no lookup of it can evict line 0 before then.
* ``window_queued``: everything after the window goes live in line 0, because
  a held request is served then and caches the line.
* ``window_open``: the MOVE, an old window with a bypass access decoded under
  it, and every bypass access, since line 0 is the only window and nothing is
  checked after it goes live.
* ``llc_hit``: every miss of the slice and the MOVE, so sweep BIs. The BIs are
  those of the filter's victims.
* ``llc_miss``: traffic BIs, since the filter holds both lines.

The hazard rule for bypass pieces is in every window run, but no run depends
on it. The holds, the two drains and the wait for the old window's accesses
keep bypass pieces and core requests of one line apart, so a run in which the
piece skips the hazard rule still passes (see the model checks below). The
order of bypass and coherent accesses of one line is left to directed tests.

Decisions made for the model
----------------------------

* A sharer that is invalidated answers "no copy". A core in E may answer
  SnpInvalid with or without data, and both are explored.
* Core 0 reads line 1 with ReadUnique only, unless both cores use it. A
  ReadShared of a line that no other core uses always misses and is served
  exactly as a ReadUnique, so the run loses nothing.
* Fields that no later step reads are cleared, so that states differing only
  in them are checked once. The owner and its release-seen bit go once the
  owner has answered, and the release-seen bit is kept only for an owner whose
  answer is still to come. A request's type goes at its lookup, and its data
  and response type once the response is sent.
* A request's memory read takes the data at lookup, and a read after the
  owner answers takes it when the answer (or the release it waited for) is
  handled. A WriteBack reaches memory when its release op runs.
* A core has at most one request per line and never requests a line it holds
  in S or better, except CleanUnique from S.
* A core that sent CleanUnique and then lost its copy to a snoop waits for
  DataE, and a CompE in that state is an error.
* Firmware keeps the cores out of an active window. It stops their requests
  into the new range when it writes WINDOW, and a core may send a request
  into the old range while the command runs, which waits at admission until
  the window has moved.
* A bypass access is decoded under the old window when it was decoded before
  the command started. A burst into either range that arrives later waits
  at decode, and after the copy it either falls in the new window or gets
  DECERR.
* The REQ channel of a core stands for its ingress queue. A held request at
  its head holds the requests behind it, as a per-core bank queue does.
* "Holds a line" means a copy in S, E or M, or a request outstanding. A
  release still in flight when the window goes live (an Evict whose op has
  not run, or a WriteBack waiting for its RelComp) is allowed, because memory
  must already hold its data.
* The slice holds one value per line. A fill takes memory's value at the
  request's lookup and is written in a step of its own before the response,
  because it joins the way's queue ahead of that response.
* A dirty victim reaches memory at the lookup that chooses it, and a WriteBack
  that misses at its release's lookup. Memory is therefore always the last
  write that joined the line's order, which is the memory master's rule.
* An owner's clean answer to a request that hit is dropped. The way, already
  marked dirty, keeps its data, which is the owner's.
* A lookup that makes a BI of a held line pins that way before it allocates,
  so it never evicts the line it is back-invalidating.
* A MOVE and a WINDOW never run together. A MOVE can end while one of its
  sweep BIs still waits for a moving core's WriteBack (step 4 waits only for
  snoops), and the WINDOW's first drain then waits for that BI.

Counterexamples
---------------

**Release that hits nothing logged as a protocol error.** The tracker rule
logs a protocol error for a release whose bit is clear when no ACTIVE BI holds
the line. The model found it with this trace:

1. Core 0 gets line 0 in E with ReadUnique and sends Evict.
2. Core 1's ReadUnique of line 0 looks up first, clears core 0's bit and snoops
   core 0.
3. Core 0's Evict op finds its bit clear and no BI, and the error is logged.

Narrowing the check to "no ACTIVE entry of any kind" fails too. Core 1 holds
the line in S and sends Evict, a traffic BI snoops it, core 1 answers "release
pending", and the BI completes at once because a sharer needs no wait. The
Evict op then finds neither the bit nor an entry.

Resolution: a release whose bit is already clear is legal, because an
invalidation crossed it. The node clears nothing, notifies the ACTIVE entries
of the line as usual, sends RelComp and logs no error. The model runs with this
rule (``RELEASE_MISS_CHECK`` at 0). Setting it to 1 or 2 reproduces the two
traces.

**Queued request served after the window goes live.** With requests into the
new range still outstanding when WINDOW is written (``WINDOW_CORE_RULE`` at 0)
and the checks after the copy on, the model fails:

1. Core 0 sends ReadShared of line 0, which waits in its ingress queue.
2. WINDOW starts and holds it at admission. Nothing of the ranges is in the
   tracker or the filter, so the drains and the sweep pass at once.
3. The window goes live with no copy of line 0 anywhere, and the hold
   releases.
4. Core 0's ReadShared is admitted, misses and gets DataE.
5. A bypass write of line 0 reaches memory, and core 0's copy is now stale.

The hold does what the specification asks: the request is admitted after the
sweep, never between the drain and the copy. The line is clean at the moment
the window goes live and is cached right after it, which the specification
allows for a core that caches a line of an active window. Firmware that needs
the range to stay uncached must see every core access to it complete before
it writes WINDOW. The ``window`` run keeps that rule, and the
``window_queued`` and ``window_open`` runs check the range only as it goes
live.

**Slice runs.** ``llc_hit``, ``llc_miss`` and the hand run found no
counterexample. One rule was not stated and had to be settled for the model:
a BI pins its way in the lookup that makes it, ahead of that lookup's own
allocation, so a request never evicts the line it back-invalidates. With the
other choice the hand run fails (see the model checks below). The
specification's LLC allocation section now states the rule, and its meeting
table gives the crossing of a WriteBack and a BI on both paths, which follows
from the rules already there.

Model checks
------------

To confirm that the checks can fail, each of these changes was run once and
was caught. The three below were run again on ``messages`` as it is now cut,
with the same results.

==========================================================  ==============================
change                                                      result
==========================================================  ==============================
"release pending" from the owner always waits (no DR4 bit)   deadlock
response sent before every snoop response is in (no DR3)     two E/M holders
BI snoops while an ACTIVE request holds its line             inclusion fails
==========================================================  ==============================

The same was done for the window runs, each change on all three:

.. list-table::
   :header-rows: 1

   * - Change
     - ``window``
     - ``window_queued``
     - ``window_open``
   * - no hold at admission
     - stale copy
     - copy at the copy step
     - copy at the copy step
   * - no drain before the sweep
     - second sweep BI on a line
     - copy at the copy step
     - copy at the copy step
   * - no sweep
     - copy at the copy step
     - copy at the copy step
     - copy at the copy step
   * - sweep BI not told that the line is owned
     - unexpected data
     - unexpected data
     - unexpected data
   * - no drain after the sweep
     - copy at the copy step
     - copy at the copy step
     - copy at the copy step
   * - no wait for the old window's bypass access
     - stale copy
     - stale copy
     - passes (no old window)
   * - no hold at bypass decode
     - stale copy
     - stale copy
     - passes (no old window)
   * - bypass piece skips the hazard rule
     - passes
     - passes
     - passes

"Copy at the copy step" is the assertion that no core holds the line as the
window goes live. "Stale copy" is a core read of line 1, sent during the
command, that looks up ahead of a bypass write of line 1 decoded before the
copy and keeps the old value. With no drain before the sweep, the ``window`` run
fails on a sweep BI left by the MOVE, which the model keys once per line.
Hand runs of ``window_queued`` and ``window_open`` with one and two general
entries, in which the sweep BI, the bypass piece and requests compete for
entries, found no error (165,757 and 497,390 states, and 465,372 and 962,227).
The window changes and these hand runs were made on the model before line 1
was kept clean, and were not repeated.

The slice's rules were checked the same way, each change on one run. "Stale
store" is the check that memory and the slice hold the latest value when no
dirty copy exists. The crossing WriteBack and the dirty victim rows were run
again on ``llc_miss`` as it is now cut. The others are from the model before
line 1 was kept clean and were not repeated.

.. list-table::
   :header-rows: 1

   * - Change
     - Run
     - Result
   * - a WriteBack that misses takes its place in memory order when its data
       arrives, so a dirty victim of its line chosen before its lookup is
       written after it (DR21)
     - ``llc_miss``
     - stale store
   * - a crossing WriteBack that misses allocates although the request is
       ACTIVE
     - ``llc_miss``
     - DataS carries stale data
   * - a request that snoops an owner and hits does not pin the way
     - ``llc_miss``
     - read of a way that no longer holds its line
   * - a BI that hits does not pin the way
     - ``llc_miss``
     - dirty data for a way that no longer holds its line
   * - a fill does not pin the way
     - ``llc_miss``
     - victim whose fill is not written
   * - a dirty victim is dropped instead of written to memory
     - ``llc_miss``
     - stale store
   * - a request that snoops an owner and hits leaves the way clean
     - ``llc_hit``
     - stale store
   * - a BI's pin starts only when its snoops start, so the lookup that makes
       it can evict its line
     - the hand run
     - a pinned way that does not hold its line

Directed tests
--------------

``test_model_release_crossing_no_error`` follows the first counterexample.

1. Core 0 reads line A with ReadUnique and keeps it clean in E, or writes it
   to M.
2. Core 1 sends ReadUnique of A. Core 0 holds its SnpInvalid at the SNP port
   and then sends Evict or WriteBack of A, 0, 2 or 6 cycles later, so the
   release is looked up after core 1's lookup.
3. Core 0 answers RELEASE_PENDING after RelComp arrives in one run, and before
   it in another.
4. Every run must end with exactly one RELEASE_PENDING answer in the expected
   order against RelComp, one SnpInvalid to core 0, DataE to core 1 with core
   1 in E, and one memory read of A. A second part lets a sharer's Evict
   cross the SnpInvalid of a BI with answer delays of 0 to 8 cycles.
5. The protocol error counter must read zero at the end, so a release that
   crosses an invalidation is checked to log nothing.

``test_dr6_window_queued_requests`` follows the second counterexample. Cores
hold lines of a window's new range, some of them dirty, and 16 cores queue
ReadShared requests into the range two cycles before the WINDOW is written.
No core may hold a line of the range at CMD_DONE, the window must go live
with the staged base, limit and NC, memory must then hold the last written
value of every line of the range that no core holds in M, and every queued
request must complete afterwards.

``test_llc_wb_crossing_bi_hit`` and ``test_llc_wb_crossing_bi_miss`` take
the crossing of a WriteBack and a BI that the LLC runs check. Sixteen lines
fill one filter set, and the dirty ones, each with one holder, are held by the
slice in the first test and not in the second. A newcomer's BI takes a dirty
line while every dirty holder writes back with its SNP port held, in three
orders of RelComp and the snoop. A held line must get no AW before its
RelComp, and a line not held exactly one AW with the WriteBack's data. A later
read must get the WriteBack's data, with no AR when the line is held.

``test_llc_bi_victim_keeps_its_way`` takes the rule that the hand run settled.
The filter's victim is the only line of a full filter set with one sharer,
and it is held by the slice while fills held at R pin the seven other ways of
the slice's set. The newcomer whose BI takes it must allocate nothing, so the
victim must still hit afterwards and the newcomer's line must miss once.

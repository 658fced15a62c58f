Pipeline model
==============

The pipeline model (``model/rwz_pipeline.m``) steps the lookups of one set
cycle by cycle. The set's sub-array takes at most one op per cycle, from either
lane, so its stages hold the ops of both lanes in the order stage A took them.
Stage A takes a release, else a sweep pass, else the oldest replay that is
ready, else a new request when a general entry is free. S1 reads the tag RAM, which
returns the data from before a write in the same cycle. S2 applies the write
of the cycle before (the op three ahead) and then the write in S4 (the op two
ahead). S3 merges the S4 register of the op directly ahead, checks the hazard
and the BI entries, chooses a victim and decides. S4 writes the changed ways
and the pLRU bit and updates the tracker, and S3 sees that update in the same
cycle. A parked op writes nothing, so nothing of it is forwarded. The
forwarding sources are those of the sub-array, whichever lane the op ahead
took, which is how the RTL keys them.

A sweep pass is a second-lane op with a scope core. In S3 it takes the first
way whose presence vector holds that core, clears the core's bit and owned
(the entry goes invalid when no bit is left), and writes the way in S4, where
a sweep BI is born in a general entry and snoops that core. A pass that finds
no general entry free leaves the set alone, which stands for a revisit. The
walker's rule of at most one pass every two cycles is kept.

The tracker has WAITING, PARKED and ACTIVE request entries with their ages,
wake notes for ops in flight, replay of PARKED entries only, BI entries born
ACTIVE in S4, and sweep BIs that share the general entries with requests. Cores, snoops and memory are abstract. An ACTIVE request may
complete in any cycle once its owner has answered, which is at once if the
owner still holds the line and only after the owner's release op otherwise. A
BI may complete once no ACTIVE request holds its line, under the same owner
rule. A sweep BI completes the same way. A completion frees the entry, notes
the free in every op in flight that it concerns and wakes the oldest PARKED
entry of the line.

Checks
------

* In S3 the merged view of the set equals a golden per-line state, kept from
  the decisions of earlier ops. A tracked line must be in exactly one way with
  the same presence and owned bits, and no untracked line may appear. This
  catches a lost entry, a stale entry and a line in two ways.
* With the pipeline empty, the RAM holds every tracked line as the golden state
  says.
* Inclusion: every line a core holds has its presence bit, or an ACTIVE entry
  (or the op in S4) that invalidates that core.
* One ACTIVE request per line. Only PARKED entries are ready for replay, every
  request op in flight belongs to a WAITING entry, and no entry is in flight
  twice, so no op is replayed or answered twice.
* BI entries go out in age order: no lookup takes one while an older entry
  waits for one.
* Requests and sweep BIs never hold more than the general entries.
* Progress. Every PARKED entry that is not ready has a wake-up coming: an
  ACTIVE entry of its line, an older pending entry of its line, or, when it
  waits for a BI entry, a busy BI entry or an older waiter. With the deadlock
  check this shows that every op completes when the cores answer their snoops.
  Rumur's own liveness check was tried first, and after three minutes it had
  proved about one percent of its 3.9 million constraints.

Sizes and results
-----------------

The set has two ways and three lines, with two cores, two general entries and
one reserved BI entry. At that size no lookup can park for a BI entry, since
the only line that misses is the one whose BI is running. A second run uses one
way and four lines for that case. A third run adds the sweep pass with one way
and three lines. One pass at any cycle of a run multiplies the state space by
about eight, mostly because the scope core breaks the symmetry between the two
cores, so that run allows one pass (``SWEEP_PASSES``) and the other two allow
none. Cores and lines are scalarsets, so states that differ only by a renaming
of cores or lines are checked once.

=======================  ======  =====  ==========  ======  =======  ==========  ============
run                      ways    lines  entries     passes  overlap  states      checker time
=======================  ======  =====  ==========  ======  =======  ==========  ============
``pipeline``             2       3      2 + 1 BI    0       no       324,169     50 s
``pipeline_one_way``     1       4      2 + 1 BI    0       yes      274,836     56 s
``pipeline_sweep``       1       3      2 + 1 BI    1       no       440,338     52 s
=======================  ======  =====  ==========  ======  =======  ==========  ============

The overlap column says whether a core may have a request and a release
outstanding together. The states and times are those of the same
``make model`` run as the message model's, two runs at a time with two threads
each at low priority, while the load average stayed between 12 and 14. Every
run ended without error inside the five-minute limit.

What it leaves out
------------------

* The other sub-array, and with it stage A's choice between the lanes. A
  release is the same op in either lane, so the model does not say which lane
  took it, and two ops in one cycle are always on different sets.
* Sweep scopes other than clean-invalidate of one core (clean, ranges), more
  than one pass per run, more than one selected way per set, and the walker's
  revisit order.
* CleanUnique, domain masking, SECDED and bypass pieces. ReadShared and
  ReadUnique give every filter outcome that the pipeline has to forward.
* Ingress queues. A core offers a release or a request to stage A in the cycle
  it decides to, and each core has at most one request and one release
  outstanding. In ``pipeline`` and ``pipeline_sweep`` it has only one of the
  two (``OWN_OPS_OVERLAP`` clear), so a core's own release never crosses its
  own request there. Releases and requests of different cores still overlap
  in every order, and ``pipeline_one_way`` keeps the overlap within one core.
  With both allowed, the two-way run was stopped after 463 s on the loaded
  machine, at 2.4 million states with the search still going.
* Fewest-sharers replacement, which means nothing with one way per pLRU half.
* The order of two BIs of one line. Snoops are abstract, so a victim BI and a
  sweep BI of one line may both be ACTIVE and complete in either order. In the
  RTL the younger one snoops only after the older one has all its answers,
  and the directed tests of the test plan check that order.

Decisions made for the model
----------------------------

* The hazard and the BI check in S3 read the tracker after the S4 update of
  the same cycle. This is how the model reads "reflects every activation,
  creation and free after the CAM search", and the run below without it fails.
* A free is noted by every request op in S1 to S4 of its line, and a BI free by
  every request op in flight. A note on an op that proceeds is dropped.
* An op parks for a BI entry only after its hazard check passes, and records a
  claim (``wants_bi``) that lasts until its lookup proceeds.
* Replay picks the oldest ready entry.
* Only the order of WAITING and PARKED entries is ever compared, so an entry
  gives up its rank when its lookup proceeds and the younger entries close
  the gap. Its request type is dropped at the same point.
* A sweep pass checks for a free general entry in S3, after the S4 update and
  stage A of the same cycle. The entry it was promised is held, and no credit
  is given for it, until the sweep BI is born in S4. The run without this
  overruns the general entries.
* The hazard check of a request counts a sweep BI of its line like any other
  BI, including one born in S4 in the same cycle.

Counterexamples
---------------

All three are about the reserved BI entries and show up in the one-way run.
The constants named below select the rule as first written, and each trace
comes back when its constant is set to false.

**A BI free wakes nobody waiting for a BI entry** (``BI_FREE_WAKES_WAITER``).
The tracker's wake rule makes only the oldest PARKED entry of the freed entry's
line ready. A request parked for a BI entry is on another line, so it is never
woken once it has registered PARKED:

1. Line A is evicted and its BI waits for an ACTIVE request of A.
2. Core 1 requests line C, which needs a victim, finds the BI entry busy, and
   registers PARKED.
3. The request of A completes, then the BI of A completes. Nothing wakes C.

Resolution: a BI free also makes the oldest entry parked for a BI entry ready
to replay, which is what "a freed BI entry is kept for the oldest entry parked
for one" requires.

**A replaying waiter loses its BI entry to a younger op**
(``BI_KEPT_WHILE_REPLAYING``). The BI check passes when a free BI entry exists
and no older entry is PARKED for one. Once the oldest waiter is woken it is
WAITING, so a younger request already in S1 or S2 reaches S3 first and takes
the entry:

1. The BI of line A runs, and a request of core 1 for line C waits, PARKED,
   for the only BI entry.
2. Core 0 requests line A, and its op is still in flight when the BI of A
   frees.
3. Core 1's entry is made ready and is picked for replay in the cycle that
   core 0's op reaches S3.
4. Core 0's op needs a victim, sees no PARKED waiter and takes the BI entry.
   Core 1's request parks again, which can repeat without end (DR8).

Resolution: the check is "a free BI entry exists and no older entry holds a
claim", where a claim is set when an entry parks for a BI entry and cleared
when its lookup proceeds, whether it is PARKED or replaying.

**A claim that is not used is not passed on** (``BI_CLAIM_PASSES``). With
claims, a waiter whose replay no longer needs a victim proceeds without a BI
entry. A younger waiter stays PARKED with a BI entry free and nothing to wake
it:

1. Two requests wait, PARKED, for the only BI entry.
2. A release empties the one way.
3. The BI frees and the older waiter replays, allocates the empty way and takes
   no BI entry. The younger one is never woken.

Resolution: when an entry holding a claim proceeds without taking a BI entry,
the oldest remaining waiter is made ready.

Model checks
------------

To confirm that the checks can fail, each of these changes was run on the
two-way set unless the row names the sweep run, and was caught. Every row but
one was run again on the runs as they are now cut. The row marked "before the
cut" was not repeated, and its result is from the model with a core's request
and release overlapping.

===================================================  ======================================
change                                               result
===================================================  ======================================
S2 does not apply the write of the cycle before      S3 lost a tracked line
S2 does not apply the write in S4                    S3 lost a tracked line
S3 does not merge the S4 register                    S3 lost a tracked line
a parked op ignores its wake note (no DR2)           a parked entry has no wake-up coming
S3 reads the tracker before the S4 update            a BI is promised with no free entry
                                                     (before the cut)
the hazard check ignores sweep BIs (sweep run)       requester bit already set
a promised sweep BI entry is given as a credit       general entries overrun (sweep run)
===================================================  ======================================

Directed tests
--------------

These need a build with the reserved BI entries all busy. A BI stays busy while
an ACTIVE request of its line waits for a snoop response that the core model
holds back.

``test_model_bi_waiter_wake``

1. Fill every reserved BI entry with BIs whose lines have a held-back request.
2. Send a request that misses in that full set, so that it parks for a BI entry.
3. Release the held-back snoop responses one by one.
4. The parked request must replay and complete, with no other traffic to its
   line.

``test_model_bi_age_order``

1. Park a request from core 0 for a BI entry as above.
2. Keep core 1 sending misses to the same set, one per cycle.
3. Free one BI entry.
4. Core 0's request must take the next BI entry, and must complete before any
   of core 1's later misses does.

``test_model_bi_claim_passes``

1. Park two requests, from cores 0 and 1, for BI entries in one full set.
2. Send a WriteBack that empties a way of that set.
3. Free one BI entry, so that core 0's request replays into the empty way.
4. Core 1's request must still replay, take the BI entry and complete.

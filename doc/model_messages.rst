Message model
=============

The message model (``model/rwz_messages.m``) checks the coherence protocol of one
bank at the level of whole messages. Two cores, each with its own MESI state per
line, talk to the home node over the five core channels. Each channel is a FIFO
per core, and nothing orders one channel against another, so a snoop can overtake
a RelComp and a snoop response can overtake a WriteBack. The node holds a filter
of one set with one way, so a miss to one line evicts the other and starts a
back-invalidation (BI). Lookups, release ops and snoop-response handling are
atomic steps, taken in any order the rules allow.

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

Every message that a state does not expect stops the run with an error, on the
core side (a DataE with no request, a CompE after the copy was lost) and on the
node side (a snoop response that no entry expects, data from a core that is not
the owner).

Checks
------

* At most one core holds a line in E or M.
* Data. A store marks every other copy of the line stale (memory, caches, data
  in flight and line-data slots). Every DataE and DataS must carry the latest
  value, every valid copy must be latest, and memory must be latest whenever no
  core holds the line in M and no WriteBack or dirty snoop response is in
  flight.
* Inclusion: every valid copy has its presence bit, or an ACTIVE entry still
  awaits that core's snoop response.
* An owned filter entry has exactly one holder.
* One ACTIVE request per line, older than every other request of the line.
* Deadlock (stuttering) and two liveness properties: from every state the
  tracker and all channels can drain, and a started MOVE can finish.

Sizes and results
-----------------

Two cores and two lines share the one-way set. Line 1 is used by core 0 only,
to force BIs of line 0 and to give core 0 traffic in another line during a move.
The tracker has four general entries, one traffic BI entry and one sweep BI
entry per line. Each channel holds two messages, which no legal run exceeds.

================================  ==============  ==================
run                               states          time (8 threads)
================================  ==============  ==================
``make model``, messages          1,795,425       63 s to 84 s
================================  ==============  ==================

The time is the checker alone. Generating and compiling the C takes about
another 40 seconds.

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
* Data beats, error flags, bypass pieces and the memory master's queues. A
  memory read or write is one step at the node, which matches the memory
  master's rule that accesses to one line leave in arrival order.
* Silent E to M is the only store; repeated stores to an M line change nothing
  in the model.

Decisions made for the model
----------------------------

* A sharer that is invalidated answers "no copy". A core in E may answer
  SnpInvalid with or without data, and both are explored.
* A request's memory read takes the data at lookup, and a read after the
  owner answers takes it when the answer (or the release it waited for) is
  handled. A WriteBack reaches memory when its release op runs.
* A core has at most one request per line and never requests a line it holds
  in S or better, except CleanUnique from S.
* A core that sent CleanUnique and then lost its copy to a snoop waits for
  DataE, and a CompE in that state is an error.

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

Model checks
------------

To confirm that the checks can fail, each of these changes was run once and
was caught:

==========================================================  ==============================
change                                                      result
==========================================================  ==============================
"release pending" from the owner always waits (no DR4 bit)   deadlock
response sent before every snoop response is in (no DR3)     two E/M holders
BI snoops while an ACTIVE request holds its line             inclusion fails
==========================================================  ==============================

Directed tests
--------------

``test_model_release_crossing_no_error``

1. Core 0 reads line A with ReadUnique and takes DataE.
2. Core 0 sends Evict of A while core 1 sends ReadUnique of A, with core 0's
   REL delayed until core 1's lookup has passed S3.
3. Core 0 answers the SnpInvalid with "release pending" after RelComp arrives
   in one run, and before it in a second run.
4. Both runs end with core 1 in E, RelComp at core 0, and no protocol error in
   the error log or its counter.

Ruwenzori-SF architecture notes
===============================

The node is two identical banks behind a shared front end. A line belongs to
bank PA[6]. Each bank has its own snoop-filter pipeline, transaction tracker,
snoop engine and memory master, and owns one AXI4 master. Ingress, domain
decode, the response router and the sweep walker serve both banks. Everything
runs on one clock with one active-low asynchronous reset, synchronized once at
the top, and all widths derive from the build's configuration package.

::

   16 cores: REQ REL SRSP in, SNP RSP out        bypass AXI4 slave     APB
          |                                           |                  |
   rwz_ingress  <------------------------------ bypass unit      registers, irq,
   rwz_decode (domains, windows, holds)                           error log
          |                                                          |
   +--------------- rwz_bank (x2) --------------------+     reconfiguration
   | rwz_sf_pipe   stage A, S1..S4, tag/pLRU RAMs      |<--- rwz_sweep
   | rwz_trk       entries, hazard CAM, BI entries     |
   | rwz_snp_eng   multicast, answers, forwarding      |
   | rwz_mem_master read queue, line data, writeback --+--> memN AXI4
   +---------------------------------------------------+
          |
   rwz_rsp_router  RSP and SNP to the 16 cores

Status
------

The shared package, the three configuration packages, the port lists of all
units and the bank wiring are in the repository, and unit logic lands unit by
unit.
The bypass unit, the register block, the reconfiguration engine and the sweep
lane are later work. Until they land, the top level ties off the register
inputs of decode and holds its swap input low, so the reset masks stay active
and strict mode stays clear.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Unit
     - Per
     - Job
   * - ``rwz_ingress``
     - node
     - Core ports, per-core per-bank request queues, bank arbiters, release
       staging, snoop-answer routing
   * - ``rwz_decode``
     - node
     - Active and shadow domain masks, per-core domain, strict bit
   * - ``rwz_sf_pipe``
     - bank
     - Stage A select, tag and pLRU arrays, lookup, eager update, SECDED,
       replacement
   * - ``rwz_trk``
     - bank
     - Tracker entries, hazard CAM, replay, BI entries, completion
   * - ``rwz_snp_eng``
     - bank
     - Per-target snoop sends, answer collection, dirty-data forwarding,
       release-seen bits
   * - ``rwz_mem_master``
     - bank
     - Read queue, AXI IDs, line-data buffer, writeback buffer, per-line order
   * - ``rwz_rsp_router``
     - node
     - Responses and RelComp to the cores, SNP merge of the two banks
   * - ``rwz_sweep``
     - node
     - Init walk now, sweeps for reconfiguration and maintenance later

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

Each bank's pipeline takes one op per cycle in stage A and never stalls. The
stage numbers below are cycles for a request whose REQ transfer is in cycle 0.
The ingress queue head is a flop and feeds stage A directly, because the AR
path has no slack.

.. list-table::
   :header-rows: 1
   :widths: 8 8 84

   * - Stage
     - Cycle
     - Work
   * - A
     - 1
     - Pick one op (release over replay over new request, except that after
       two releases in a row a waiting replay or request goes next). A new request
       takes the tracker entry offered with the credit. Domain mask and strict
       bit are read here for new requests and replays.
   * - S1
     - 2
     - Tag and pLRU read address presented. CAM search sent to the tracker
       for every traffic op.
   * - S2
     - 3
     - Read data arrives. SECDED check and correction of all 16 ways.
       Forwarding of the ops two and three ahead on the same set.
   * - S3
     - 4
     - Merge of the op directly ahead. Tag compare, outcome, victim choice,
       domain masking, park decision. A clean miss loads the memory read.
   * - S4
     - 5
     - Write of changed and corrected ways and pLRU. One tracker update per
       op. RelComp for a release.

ARVALID rises in cycle 5 when the memory master's read queue is empty.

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
   * - 4 or more
     - before S1
     - none needed

Forwarding covers tag, presence, owned, sharer counts and pLRU, from the
traffic lane and the sweep lane. A parked op writes nothing, so it is never
forwarded. Only ops on the same sub-array and set take part.

Replacement
~~~~~~~~~~~

An invalid way is used first. Otherwise only the half of the set that the pLRU
root marks as older is considered. Within it the ways with the fewest sharers
are kept, and the pLRU subtree restricted to them picks one. A line filled by
the last miss sits in the younger half, so the next miss cannot evict it.
Lookups that hit or allocate make their way most recent. Releases and sweeps
leave pLRU alone.

SECDED
~~~~~~

S2 corrects single-bit errors in all 16 ways and flags double-bit ones. A
corrected way is written back in S4 even if the op does not change it. An
uncorrectable way is left out of the hit check, written invalid in S4 and
logged with bank, set and way. One error is logged per lookup, an
uncorrectable one first and then the lowest way. A set state taken from
forwarding is not checked again. Policy errors are logged the same way, one
per lookup, a domain violation ahead of a protocol error.

Tracker
-------

The last 4 entries of a bank (60 to 63 in the full build) are kept for
back-invalidations of traffic evictions, and the others are general. The
credit to stage A is "a general entry is free", and the offered entry is a
registered choice that changes after each allocation.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - FREE
     - Unused
   * - WAITING
     - Allocated at stage A, or replayed, with its lookup in flight
   * - PARKED
     - Lookup refused, registered at S4, waiting for a wake-up
   * - ACTIVE
     - Lookup done (request), or born at S4 (BI), until completion

Hazard decision
~~~~~~~~~~~~~~~

A request op in S3 parks when an ACTIVE entry holds its line, or an older
WAITING or PARKED entry of its line exists. It also parks when it needs a
victim and no BI entry may be given to it. The tracker answers for the op in
S3 in the same cycle. The answer must include all activations, allocations,
BI births and frees since the op's S1 search, so the tracker keeps a small
record per op in S1 to S3.

Wake notes
~~~~~~~~~~

An op in flight records each free of an entry of its line and each BI free
between its search and its S4. If it parks with such a record it is queued for
replay at once. Otherwise, when an entry frees, the oldest PARKED entry of that
line becomes ready. Only PARKED entries replay, so an op is never replayed
twice. A replay goes back to WAITING when stage A takes it.

BI entries
~~~~~~~~~~

An op that parks for want of a BI entry takes a claim, and keeps it through its
replay until its lookup proceeds. A BI entry may be given to an op in S3 only
when one is free and no older entry holds a claim, so a freed BI entry is kept
for the oldest claimant even while that claimant is being replayed, and BIs go
out in age order. While a BI entry is free, the oldest claimant that is parked
is queued for replay. This is a level rather than an event, so a claimant whose
replay no longer needs a victim (a release emptied a way meanwhile) drops its
claim on proceeding and the next claimant is woken. The pipeline model found
each of these three rules necessary (a lost wake-up, a younger op overtaking a
replaying claimant, and a claim left unused), as its notes describe. BIs depend only on snoop answers, releases
and writeback-buffer space, none of which waits for requests, so they always
finish and parked lookups always replay. Sweep BIs will use up to 8 general
entries per bank and take the next freed general entry ahead of new requests.

A BI is born ACTIVE at the S4 of the op that chose the victim, with the
victim's line, presence vector and owner. It starts its snoops only when no
ACTIVE request entry holds its line, so a requester always has its data before
it is invalidated. It completes when all answers and awaited releases are in
and dirty data is in the writeback buffer.

Completion
~~~~~~~~~~

A request is ready to respond when its snoops are done (or it had none), no
memory read is pending and, when it needs data, the data is in its line-data
slot. When the snoop finishes without data and no read left in S3, the tracker
issues the read itself. It offers the response to the router only for a core
whose output buffer can take it, and frees the entry when the core accepts the
last beat.

Snoop engine
------------

Per entry the engine holds the targets still to send, the answers still due,
opcode, line, owner, a release-seen bit per core, and whether data reached the
slot. Each target's SNP is offered on that core's port on its own and held
until taken. Answer beats come in by tag. Data for an entry that wants it goes
to the line-data slot, and dirty data also goes to the writeback buffer. A beat
is taken only when all its sinks can take it, and only the writeback buffer can
refuse.

An owner's answer without data ends its wait unless it is RELEASE_PENDING with
the owner's release-seen bit clear. That case waits for the release op, which
sets the bit. Answers that no entry expects are logged and dropped whole.

Memory master
-------------

Reads come from S3 (always taken, first priority) and from the tracker
(valid/ready) and share one read queue. An S3 read loads the AR register
directly when the queue is empty and AR is free. ARID is the tracker entry.
R beats pass through a small FIFO, so ``rready`` comes from flops. A beat is
written to its entry's slot at the index given by RLAST, so reads of different
IDs may interleave, and the last beat tells the tracker. A snoop write to the
The line-data buffer is two 64 x 256 arrays, one per beat, so a memory beat
and a snoop beat are written in the same cycle unless they carry the same beat.
Then the snoop beat goes first and the R beat waits in the FIFO for a cycle.
The router reads a whole line in one cycle, so each bank can hand the router
one response per cycle.

The writeback buffer takes release data and dirty snoop data, takes a slot on
beat 0, sends a full line as one AW and two W beats with AWID = slot, and frees
the slot on B. A read or write of a line waits for the B of any earlier write
of that line still in the buffer, so one line's accesses leave in arrival
order and different IDs need no ordering at the memory.

Ingress and router
------------------

Each core has a 4-deep request queue per bank. REQ ready is the room in the
queue of the bank that the offered address maps to. Each bank arbiter picks
round robin among the 16 queue heads, and the transfer to stage A is the grant.
A release is staged per core. WriteBack data is pushed into the bank's
writeback buffer first and the release is offered to stage A after it. Snoop
answers go to the bank named in their tag, and a two-beat answer keeps the
arbiter until its last beat.

The router holds one response per core. It reads the line data from the
bank's buffer when it accepts a response, sends the two beats with no other
response between them, and tells the bank when the last beat is taken.
RelComp comes from either pipeline and always enters a 4-deep FIFO per core
and bank. A core's SNP port alternates between
the two banks' offers, and keeps its choice until the core takes the snoop.

Unit interfaces
---------------

All handshakes are valid/ready with valid held and payload stable until the
transfer, unless the table says "always taken" (no ready).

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
     - Round-robin choice of the bank's queue heads. The transfer is the grant.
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
     - Entry, core, opcode, id and line of the admitted request
   * - ``trk_pipe_replay``
     - trk, pipe
     - valid/ready
     - One ready PARKED entry
   * - ``pipe_trk_search_s1``
     - pipe, trk
     - always taken
     - Kind, entry and line of each traffic op in S1
   * - ``trk_pipe_hazard_s3``, ``trk_pipe_bi_avail_s3``
     - trk, pipe
     - level
     - Hazard and BI-entry answer for the op in S3
   * - ``pipe_trk_update_s4``
     - pipe, trk
     - always taken
     - Exactly one per op that left S3. Park, outcome, victim, release hit.
   * - ``pipe_mem_rd_s3``
     - pipe, mem
     - always taken
     - Memory read of a clean miss or unsnooped hit
   * - ``pipe_rtr_relcomp_s4``
     - pipe, router
     - always taken
     - RelComp for a release
   * - ``trk_snp_alloc``
     - trk, snp
     - always taken
     - Clears the engine's state of an entry
   * - ``trk_snp_start``
     - trk, snp
     - always taken
     - Line, opcode, targets, owner, want-data, BI flag
   * - ``trk_snp_relseen``
     - trk, snp
     - always taken
     - Entries of a released line and the releasing core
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
     - Read data in the slot, with error flag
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
   * - ``swp_pipe_init_valid``, ``swp_pipe_init_row``
     - sweep, pipe
     - always taken
     - Row to write invalid in both sub-arrays
   * - ``swp_ing_init_done``
     - sweep, ingress
     - level
     - Init walk finished
   * - ``dec_pipe_core_dmask``, ``dec_pipe_strict``
     - decode, pipe
     - level
     - Domain mask per core and the strict bit

RAM organisation
----------------

Each array goes through ``rwz_ram_1r1w``, which tiles arrays above 4,096 bits
with 128x64 register-file macros and keeps smaller ones in flops. The tag
array of a sub-array is one wrapper with a row per set and 16 codewords per
row, so one way is written alone through the write mask. The pLRU array keeps
four sets per 60-bit word.

.. list-table::
   :header-rows: 1

   * - Array, per bank
     - Full build
     - Macros
     - Layout build
     - Macros
   * - tag, 2 sub-arrays
     - 512 x 768 each
     - 96
     - 128 x 800 each
     - 26
   * - pLRU, 2 sub-arrays
     - 128 x 60 each
     - 2
     - 32 x 60 each
     - flops
   * - line-data buffer, one array per beat
     - 64 x 256 each
     - 8
     - 64 x 256 each
     - 8
   * - writeback buffer
     - 128 x 256
     - 4
     - 128 x 256
     - 4
   * - total per bank
     -
     - 110
     -
     - 38

The full build has 220 macros. Each line-data array fills half of its macros'
words, which buys a whole-line read per cycle. In the formal build the tag and
pLRU arrays and the line-data buffer are flops, while the writeback buffer
still maps to 4 macros.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Budget
   * - 0.45 lines per cycle per bank
     - The AR channel carries at most 0.5. At steady state each fill ends in
       a release, so the lookup lane sees one release per request. A request
       lives about 95 cycles (5 to AR, 80 in memory, then data and response),
       so about 43 of the 60 general entries are busy. The plan counted
       0.45 requests and 0.45 releases per cycle, but about a fifth of the
       requests in random ReadShared/ReadUnique traffic take their data from
       an owner and issue no read. Reaching 0.45 reads per cycle then needs
       about 0.57 requests and 0.45 releases, or 1.02 lookups per cycle on a
       lane that takes one. Measured with ``make test``, stage A is busy 99.5%
       of cycles and the figure stays below the target (see the README). A
       second lane for releases on the idle sub-array, shared with the sweep,
       is the planned fix.
   * - ARVALID 5 cycles after REQ
     - REQ in cycle 0, stage A 1, S1 2, S2 3, S3 4, ARVALID 5. Nothing may be
       added between the queue head and stage A or between S3 and the AR
       register.
   * - MOVE within 6,000 cycles
     - Drain about 150 cycles with arbiter priority (about 700 without it).
       Sweep at one set per two cycles per bank, 2 x 1,024 cycles plus about
       2 x 110 for sets that need more than one pass. Settle about 50. About
       2,500 in all.
   * - Other cores at 85% during MOVE
     - The sweep lane reads the sub-array that traffic leaves idle, so it takes
       no lookup slots. Sweep BIs hold at most 8 general entries, leaving 52
       against the 43 needed. W carries about 0.23 lines per cycle of traffic
       and 0.13 of moved dirty data, under its 0.5.

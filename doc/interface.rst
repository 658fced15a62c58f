Ruwenzori-SF interface specification
====================================

Ruwenzori-SF is the home node of a 16-core DSP cluster. It keeps an inclusive
snoop filter of every line held in the cores' L1 caches, orders all traffic to
each line, and reads and writes memory through one AXI4 master per bank. Cores
talk to it over our own channel protocol. DMA engines and accelerators reach
memory through an AXI4 bypass slave, and firmware programs it over APB4.

This document is what the testbench, the transaction-level model and the
firmware driver are written from. It describes what is seen at the ports and
registers. The microarchitecture is covered in the architecture notes.

Geometry
--------

We use 40-bit physical addresses and 64-byte lines. A line address is
PA[39:6] (34 bits), and the core channels carry line addresses only. The
filter has two banks selected by PA[6]. Within a bank the set index is the
bits above PA[6] (PA[16:7] in the full build), and the tag is the bits above
the set index.

.. list-table::
   :header-rows: 1

   * - Build
     - Cores
     - Sets per bank
     - Set index
     - Tag
     - Codeword
     - Tracker entries per bank
     - Use
   * - full
     - 16
     - 1,024
     - PA[16:7]
     - PA[39:17]
     - 48 bits
     - 64
     - simulation and synthesis
   * - layout
     - 16
     - 256
     - PA[14:7]
     - PA[39:15]
     - 50 bits
     - 64
     - place and route of one bank
   * - formal
     - 4
     - 4
     - PA[8:7]
     - PA[39:9]
     - 44 bits
     - 16
     - SymbiYosys proofs

A bank has 16 ways per set in every build, so the full build tracks 32,768
lines. Four tracker entries of each bank are kept for back-invalidations, so
at most 60 requests and bypass pieces of a bank are admitted at once (12 in
the formal build), and fewer while a sweep's back-invalidations hold general
entries. Widths in this document are those of the full build unless a table
says otherwise.
The snoop tag is one bank bit and a tracker index, so it is 7 bits wide in the
full and layout builds and 5 bits in the formal build.

Filter codeword
~~~~~~~~~~~~~~~

Each way of the filter is stored as one SECDED codeword. The ECC injection
masks and the captured syndrome refer to these bits.

.. list-table::
   :header-rows: 1

   * - Field
     - full
     - layout
     - formal
   * - presence, bit n for core n
     - 15:0
     - 15:0
     - 3:0
   * - tag
     - 38:16
     - 40:16
     - 34:4
   * - owned
     - 39
     - 41
     - 35
   * - valid
     - 40
     - 42
     - 36
   * - Hamming check bits
     - 46:41
     - 48:43
     - 42:37
   * - overall parity
     - 47
     - 49
     - 43

The fields below the Hamming bits are the data bits. Data bit i takes the
i-th Hamming position that is not a power of two, counting from 3 (3, 5, 6,
7, 9 and so on). Hamming bit j is the XOR of the data bits whose position has
bit j set, and the overall parity bit is the XOR of all data and Hamming bits.

The syndrome of a read is 7 bits. Bit 6 is the XOR of the whole codeword as
read, and bits 5:0 are the stored Hamming bits XOR the ones recomputed from
the data read.

- Bit 6 set and bits 5:0 naming a position in use means one flipped bit,
  which is corrected. A data bit gives its position, Hamming bit j gives
  2^j and the parity bit gives 0.
- Bit 6 set with bits 5:0 naming no position in use, or bit 6 clear with
  bits 5:0 not zero, is an uncorrected error.
- A zero syndrome means no error.

One flipped bit is therefore always corrected, and two always give an
uncorrected error. The outcome for three or more flipped bits in one
codeword is not specified.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock. 360 MHz in the ASAP7 reference flow.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously. The node releases it
       internally two rising edges of ``clk`` after ``rst_n`` rises.

Reset rules are given under `Reset`_.

Core ports
----------

Each of the 16 cores has five valid/ready channels. The ports are packed arrays
indexed by core number, so ``core_node_req[5]`` is the REQ payload of core 5.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Channel
   * - ``core_node_req_valid[15:0]``
     - in
     - 1 bit per core
     - REQ
   * - ``node_core_req_ready[15:0]``
     - out
     - 1 bit per core
     - REQ
   * - ``core_node_req[15:0]``
     - in
     - ``core_req_t`` (40 bits)
     - REQ
   * - ``core_node_rel_valid[15:0]``
     - in
     - 1 bit per core
     - REL
   * - ``node_core_rel_ready[15:0]``
     - out
     - 1 bit per core
     - REL
   * - ``core_node_rel[15:0]``
     - in
     - ``core_rel_t`` (294 bits)
     - REL
   * - ``core_node_srsp_valid[15:0]``
     - in
     - 1 bit per core
     - SRSP
   * - ``node_core_srsp_ready[15:0]``
     - out
     - 1 bit per core
     - SRSP
   * - ``core_node_srsp[15:0]``
     - in
     - ``core_srsp_t`` (268 bits)
     - SRSP
   * - ``node_core_snp_valid[15:0]``
     - out
     - 1 bit per core
     - SNP
   * - ``core_node_snp_ready[15:0]``
     - in
     - 1 bit per core
     - SNP
   * - ``node_core_snp[15:0]``
     - out
     - ``core_snp_t`` (42 bits)
     - SNP
   * - ``node_core_rsp_valid[15:0]``
     - out
     - 1 bit per core
     - RSP
   * - ``core_node_rsp_ready[15:0]``
     - in
     - 1 bit per core
     - RSP
   * - ``node_core_rsp[15:0]``
     - out
     - ``core_rsp_t`` (264 bits)
     - RSP

Message layouts
~~~~~~~~~~~~~~~

The payloads are packed structs with the first field in the most significant
bits. Data beats are 256 bits. Beat 0 is the lower half of the line (PA[5] = 0)
and always goes first.

.. list-table:: REQ payload, ``core_req_t``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 39:38
     - ``opcode``
     - Request opcode
   * - 37:34
     - ``id``
     - Request id, chosen by the core and unique among its outstanding
       requests
   * - 33:0
     - ``addr``
     - Line address PA[39:6]

.. list-table:: REL payload, ``core_rel_t``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 293
     - ``opcode``
     - Release opcode
   * - 292:291
     - ``id``
     - Release id, unique among the core's outstanding releases
   * - 290:257
     - ``addr``
     - Line address
   * - 256
     - ``last``
     - Set on the last transfer of the message
   * - 255:0
     - ``data``
     - Data beat (WriteBack only)

.. list-table:: SRSP payload, ``core_srsp_t``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 267:265
     - ``kind``
     - Snoop answer
   * - 264
     - ``dirty``
     - Data is dirty (the line was in M)
   * - 263:257
     - ``tag``
     - Copied from the snoop
   * - 256
     - ``last``
     - Set on the last transfer of the message
   * - 255:0
     - ``data``
     - Data beat (data kinds only)

.. list-table:: SNP payload, ``core_snp_t``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 41
     - ``opcode``
     - Snoop opcode
   * - 40:34
     - ``tag``
     - Bank in bit 40, tracker entry in bits 39:34. Opaque to the core.
   * - 33:0
     - ``addr``
     - Line address

.. list-table:: RSP payload, ``core_rsp_t``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 263:262
     - ``opcode``
     - Response opcode
   * - 261:258
     - ``id``
     - Request id, or the release id zero-extended for RelComp
   * - 257
     - ``err``
     - Memory read error on the data of this response
   * - 256
     - ``last``
     - Set on the last transfer of the message
   * - 255:0
     - ``data``
     - Data beat (DataE and DataS only)

In the formal build the snoop tag is 5 bits, so ``core_srsp_t`` is 266 bits and
``core_snp_t`` is 40 bits, and the fields below the tag keep their positions.

Encodings
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Field
     - Value
     - Message
     - Transfers
   * - REQ
     - ``opcode``
     - 0
     - ReadShared
     - 1
   * - REQ
     - ``opcode``
     - 1
     - ReadUnique
     - 1
   * - REQ
     - ``opcode``
     - 2
     - CleanUnique
     - 1
   * - REQ
     - ``opcode``
     - 3
     - reserved (protocol error, served as ReadShared)
     - 1
   * - REL
     - ``opcode``
     - 0
     - WriteBack
     - 2
   * - REL
     - ``opcode``
     - 1
     - Evict
     - 1
   * - SRSP
     - ``kind``
     - 0
     - NO_COPY, the core holds no copy after the snoop
     - 1
   * - SRSP
     - ``kind``
     - 1
     - SHARED, the core keeps the line in S and gives no data
     - 1
   * - SRSP
     - ``kind``
     - 2
     - DATA_SHARED, data given and the line kept in S
     - 2
   * - SRSP
     - ``kind``
     - 3
     - DATA_INVALID, data given and the line invalidated
     - 2
   * - SRSP
     - ``kind``
     - 4
     - RELEASE_PENDING, the line is in an uncompleted release of this core
     - 1
   * - SNP
     - ``opcode``
     - 0
     - SnpShared
     - 1
   * - SNP
     - ``opcode``
     - 1
     - SnpInvalid
     - 1
   * - RSP
     - ``opcode``
     - 0
     - DataE, line granted in E
     - 2
   * - RSP
     - ``opcode``
     - 1
     - DataS, line granted in S
     - 2
   * - RSP
     - ``opcode``
     - 2
     - CompE, CleanUnique granted without data, the core's copy becomes E
     - 1
   * - RSP
     - ``opcode``
     - 3
     - RelComp, release completed
     - 1

SRSP kinds 5 to 7 are reserved. An answer with one of them is logged as a
protocol error (class 3) and handled as a one-transfer NO_COPY. When no entry
expects that answer either, it is also logged as an unexpected answer, so it
counts as two protocol errors. A message of two transfers carries beat 0 and
then beat 1 with ``last`` set on the second, and the opcode, id, tag and
address fields are the same on both. A message of one transfer has ``last``
set.

Channel protocol
----------------

A transfer happens in a cycle where valid and ready are both high. A sender
holds valid and the payload stable until the transfer, and its valid never
depends on the ready of the same channel. The two transfers of a message are
consecutive on their channel, with no transfer of another message between
them. Either side may leave idle cycles between the two beats, so a RelComp
never splits a data response but beat 1 can follow beat 0 after a gap.

A REL or SRSP message that breaks these beat rules (``last`` on the wrong
transfer, or fields that change between the beats) is outside the protocol.
The node's handling of it is not specified, and the tests do not send it.

Requests
~~~~~~~~

A core sends ReadShared or ReadUnique for a line that it does not hold, and
CleanUnique for a line that it holds in S and wants to write. The response
carries the request's id. A core can receive DataE for a CleanUnique, with
data, when another core's request or a back-invalidation invalidated its copy
first. The invalidating snoop always reaches the core before that DataE, and
the core fills the line from the response.

A core must keep these rules, and the L1 models check them:

- At most 16 requests and 4 releases are outstanding per core. A request is
  outstanding until the core accepts the last transfer of its response, and a
  release until its RelComp.
- At most one request per line is outstanding per core.
- No request for a line while the core's release of that line waits for
  RelComp, and no release of a line while the core has a request for it
  outstanding.
- WriteBack for a line in M, Evict for a line in E or S. A core never drops a
  line silently, so the filter stays exact.
- Each snoop is answered without waiting for the core's requests or releases
  to make progress.
- A snoop that finds the line in a release the core has sent, or has started
  to send, and whose RelComp has not arrived, is answered RELEASE_PENDING. The
  core then finishes sending that release without waiting for anything else.
- RSP and SNP are accepted whatever the state of the core's REQ, REL and SRSP
  channels. Their ready may be low for any finite time.
- Messages from RSP and SNP are applied in the order they were accepted. When
  both are accepted in one cycle the core may apply them in either order.

The node checks the release limit, not the request limit. It neither checks
nor relies on the request limit or on unique request ids, and it returns each
id as received. A core that breaks either rule is outside the protocol, and
the tests do not do it. A release whose
first transfer is taken while the core already has four releases outstanding
is logged as a protocol error, with the release's line, and served. A RelComp
that the core takes in the same cycle no longer counts. No RelComp is lost.

The node holds one release per core, so REL ready of the core is low in the
cycle after the last transfer of a release and stays low until that release
has been passed to the pipeline. A WriteBack first moves its two beats into
the writeback buffer. Beat 1 of a WriteBack is never held. At the first
transfer of a release, REL ready is also low unless in each bank the core's
queued RelComps, not counting one offered on RSP, plus its releases taken and
not yet looked up, plus one more, fit in that bank's RelComp queue of four for
the core. Both banks are counted because the bank of the next release is not
known when ready is set. A core within the limit never sees this second hold.

A RelComp carries only the release id. The releases of one core are looked
up in the order they were sent, and its RelComps from one bank come back in
that order. RelComps from the two banks come back in any order. Two releases
with one id can be outstanding only past the limit, and the model then
counts RelComps per id, one per release.

Snoop answers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Core state
     - Answer to SnpShared
     - Answer to SnpInvalid
   * - I
     - NO_COPY
     - NO_COPY
   * - S
     - SHARED
     - NO_COPY, line invalidated
   * - E
     - DATA_SHARED, ``dirty`` = 0, keeps S
     - NO_COPY or DATA_INVALID with ``dirty`` = 0, line invalidated
   * - M
     - DATA_SHARED, ``dirty`` = 1, keeps S
     - DATA_INVALID, ``dirty`` = 1, line invalidated
   * - in an uncompleted release
     - RELEASE_PENDING
     - RELEASE_PENDING

The node does not compare the answer with the snoop opcode. It uses only
whether the answer carries data, its ``dirty`` flag, and whether it is
RELEASE_PENDING.

A snoop tag is not sent again until every core that it snooped has answered,
so a core never holds two unanswered snoops with one tag. A core also holds
at most one unanswered snoop of a line, whatever the tags. An answer is
expected when its tag names a snoop that the core has taken and not yet
answered. Any other answer, such as one whose tag names a tracker entry that
did not snoop this core or a second answer to one snoop, is a protocol error.
It is taken in full and dropped.

Node guarantees on the core ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- REL and SRSP are always sunk. Their ready depends only on buffer space that
  drains to memory or to RSP, never on request traffic. For a core within its
  release limit, REL ready never depends on its RSP or SNP ready.
- The node sends no snoop for a line to a core before that core has accepted
  the last transfer of the data or CompE response that the node sent it for
  that line. A snoop can overtake a RelComp, and that case is the release
  crossing below.
- A core slow to take RSP or SNP delays only the requests and BIs that wait
  for it. Other requests are served while the bank has tracker entries.
- RelComp is never held back by a stream of data responses. Once a release's
  lookup is done, at most two data or CompE responses go to that core's RSP
  port before its RelComp. This holds for each RelComp, also when several wait
  for one core. No bound counted from the REL transfer is given, because the
  lookup waits for room in the writeback buffer, which drains to memory, and
  for the bank's other releases. Data responses to the core keep flowing
  meanwhile.
- A core's requests to one bank are admitted in the order it sent them.
  Responses to one core for different requests come back in any order and are
  matched by id.
- SnpShared goes only to the owner of a line. Unless a domain violation was
  logged for the line, a core that holds it in S never receives SnpShared.
- Every ready on a core port depends only on the node's registers, never on a
  valid or payload in the same cycle. REQ ready is itself a register. Each
  core has a queue of four requests per bank. REQ ready is high in cycle n+1
  only if each of the core's two queues holds fewer than four requests when
  every request accepted up to cycle n is counted and only the grants made
  before cycle n are taken off. So REQ ready is low in the cycle after a
  transfer that leaves either queue full, a full queue lets it rise no
  earlier than two cycles after the grant that frees a slot, and a request to
  one bank can wait while the core's queue for the other bank is full. A
  queued request leaves its queue when the bank arbiter grants it, and that
  cycle is free for the testbench to predict.

Transactions
------------

All filter changes that a request makes are written at its lookup, and nothing
later in the transaction touches the filter (eager update). The filter records,
per line, a presence vector and an owned bit. Owned means that the single
holder may have the line in E or M. With owned clear all holders have it in S.

Snoop targets are computed at the lookup. Let P be the presence vector, R the
requester and D the active domain mask of the requester's domain. The targets
are T = P and not R and D. A holder in P and not R and not D is out of domain.
With strict mode set it is added to T. With strict mode clear it is skipped
and keeps its presence bit.

A domain violation is logged by the lookup of a ReadShared, ReadUnique or
CleanUnique whose result stands, which means that it is not parked and its
filter write is not suppressed. It is logged when the lookup finds an
out-of-domain holder that the outcome table would snoop, in both modes. For
ReadShared that is an out-of-domain holder of an owned line, and for
ReadUnique and CleanUnique any out-of-domain holder. A ReadShared of a line
that is not owned snoops nobody and logs nothing. A parked lookup logs
nothing, and its replay logs if it then finds such a holder. Lookups take the
requester's domain mask and the mode when they enter the pipeline, so a replay
takes them again. Back-invalidations, bypass pieces, releases and sweep passes
never log. One lookup logs one event however many holders are out of domain,
and the violation counter counts events.

Snoop tags are free, so at the ports a back-invalidation that snoops an
out-of-domain holder ahead of a request's lookup cannot be told from that
request's own snoop. A model that counts from the snoops it sees therefore
gets two counts, one that takes every such snoop for a back-invalidation and
one that takes it for the request's own, and the counter lies between them.

Outcome table
~~~~~~~~~~~~~

"Owned by o" means that the owned bit is set and T is not empty. The owner o
is then the lowest-numbered core in T. Without a logged violation an owned line
has exactly one holder, so T is that holder alone. After a logged violation
T can hold several cores, and every core in T then gets the snoop of the
table, SnpShared included, while only o's data is forwarded. "Owner skipped"
means that the owned bit is set and T is empty. "Memory" means a memory read
issued at the lookup.

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 18 10 22

   * - Request
     - Filter at lookup
     - Snoops
     - Data for the requester
     - Response
     - Filter after
   * - ReadShared
     - miss
     - none
     - memory
     - DataE
     - new entry, P = {R}, owned
   * - ReadShared
     - hit, not owned
     - none
     - memory
     - DataS
     - P or R, not owned
   * - ReadShared
     - owned by o
     - SnpShared to T
     - o's data, or memory if o gives none
     - DataS
     - P or R (o keeps its bit), not owned
   * - ReadShared
     - owner skipped
     - none
     - memory
     - DataS
     - P or R, not owned
   * - ReadUnique
     - miss
     - none
     - memory
     - DataE
     - new entry, P = {R}, owned
   * - ReadUnique
     - hit, not owned
     - SnpInvalid to T
     - memory
     - DataE
     - R and the skipped holders, owned
   * - ReadUnique
     - owned by o
     - SnpInvalid to T
     - o's data, or memory if o gives none
     - DataE
     - R and the skipped holders, owned
   * - ReadUnique
     - owner skipped
     - none
     - memory
     - DataE
     - R and the skipped holders, owned
   * - CleanUnique
     - R in P
     - SnpInvalid to T
     - none
     - CompE
     - R and the skipped holders, owned
   * - CleanUnique
     - R not in P (miss or hit)
     - as ReadUnique
     - as ReadUnique
     - DataE
     - as ReadUnique
   * - WriteBack, Evict
     - any
     - none
     - WriteBack data goes to memory
     - RelComp
     - R cleared, entry invalid when P becomes empty (an owned line without
       a logged violation has one holder, so its release invalidates it)

A ReadShared or ReadUnique whose requester bit is already set is a protocol
error. It is logged and then served as if the bit were clear, so the requester
is never snooped. When the requester is the recorded owner and no other core
holds the line, the owned bit stays set with T empty, which is the "owner
skipped" row: ReadShared gets DataS and leaves the line not owned, and
ReadUnique gets DataE. A reserved REQ opcode is logged and served as
ReadShared.

When the skipped owner is another core (strict mode clear), it keeps its copy
in E or M and its presence bit, and the requester gets memory data, which is
stale if that copy is dirty. The line loses coherence from that lookup. The
model can still check the snoops, the response opcodes, the filter updates and
the logged violation, which follow the table. It cannot check the data of the
line, or that the line has a single owner, until every core that held it at
that lookup has released it or been invalidated.

A miss allocates a way in the set. When the set is full, a victim is chosen
and its line is back-invalidated (see `A back-invalidation`_). The victim
choice does not change the outcome of the request.

Dirty data forwarding
~~~~~~~~~~~~~~~~~~~~~

Data from a snooped owner goes into the requester's response. When it is
dirty it is also written to memory in the same transaction, so the requester
always receives a clean copy and DataS or DataE is correct for it. Data from a
snooped core that is not the owner of an owned line is not forwarded. If it is
dirty it is written to memory, otherwise it is dropped.

When the owner answers without data (NO_COPY, SHARED or RELEASE_PENDING), the
node reads memory for the requester. A RELEASE_PENDING answer from the owner
first waits for the owner's release to reach the pipeline, unless it already
has (see `A release crossing a snoop`_). A RELEASE_PENDING answer from a
holder that is not the owner needs no wait.

When a response is sent
~~~~~~~~~~~~~~~~~~~~~~~

A request sends its DataE, DataS or CompE only when all of these hold:

- every snoop it sent has been answered,
- every release it waits for has reached the pipeline,
- for DataE and DataS, the line data is in the node (from the owner or from
  memory).

The request is complete when the requester accepts the last transfer of that
response. A release gets RelComp as soon as its lookup is done. For a
WriteBack the data is already held in the node at that point, and later
accesses to the line reach memory after that write.

Memory errors
~~~~~~~~~~~~~

A read whose response is not OKAY on either beat sets ``err`` on both
transfers of the response, and the node logs it. The filter was already
updated, so the response state still applies and the core installs the line.
The data of such a response is undefined. A write whose response is not OKAY
is logged and has no other effect.

Where requests meet
-------------------

The node orders all requests to one line in a bank with its hazard CAM. Each
request takes a tracker entry at admission (stage A). A request may look the
filter up only when no other entry of its line is active and no older entry of
its line waits. Otherwise it parks and retries when an entry of its line
completes. A request is active from its lookup until it completes. Releases
take no entry and never wait.

Same line from two cores
~~~~~~~~~~~~~~~~~~~~~~~~

Requests for one line take effect one at a time, in the order they were
admitted at stage A. The second one looks the filter up only after the first
has completed, so it sees the first one's filter update and snoops the first
requester if needed. The order between cores at ingress is free, because each
bank arbitrates round robin over the cores.

A request and a release
~~~~~~~~~~~~~~~~~~~~~~~

A core does not have a request and a release for one line at the same time. A
release by core O and a request by core R for the same line meet as follows.
When the release's lookup comes first, it clears O's bit and the request does
not snoop O. When the request's lookup comes first and the outcome table
snoops O, the release crosses that snoop. Otherwise the two do not interact.

A release crossing a snoop
~~~~~~~~~~~~~~~~~~~~~~~~~~

The release's lookup marks the releasing core as "release seen" in each
active entry of the line. RelComp and the snoop travel on different channels,
so the core can see them in either order. For an owner O that releases the
line the outcomes are:

.. list-table::
   :header-rows: 1

   * - Order at the core
     - Core answers
     - Node does
   * - RelComp before the snoop
     - NO_COPY
     - The release was seen. The request reads memory at once.
   * - Snoop before RelComp, release lookup already done
     - RELEASE_PENDING
     - The release was seen. The request reads memory at once.
   * - Snoop before RelComp, release lookup not yet done
     - RELEASE_PENDING
     - The request waits until the release's lookup marks it, then reads
       memory.

In all three orders the memory read reaches memory after the WriteBack's
write, so the requester receives the written data and memory sees one write.
A release from a holder that is not the owner needs no wait in any order.

A release whose line is not in the filter, or whose releaser's bit is clear,
still gets RelComp. This happens whenever an invalidating snoop or a
back-invalidation crosses the release, so it is not logged as an error.

A back-invalidation
~~~~~~~~~~~~~~~~~~~

A back-invalidation (BI) removes a victim line from the filter. It snoops all
holders of the line with SnpInvalid, with no domain masking, and writes dirty
answers to memory. Clean answers are dropped. The filter entry is replaced at
the lookup that chose the victim.

The BI snoops the presence vector that the victim had at that lookup. Every
earlier lookup of the victim's line is already in that vector, and later
requests for the line wait for the BI. A core in the vector can still have
released the line since, and it then answers NO_COPY, or RELEASE_PENDING
while its RelComp is outstanding.

- A BI snoops only when no request entry of its line is active. When the
  victim's line has a request in flight, the BI waits until that requester has
  accepted its response, and then snoops the requester too.
- While a BI of a line is active, requests for that line wait for it. The
  request then misses in the filter and reads memory after the BI's dirty
  write.
- A clean, or a clean-invalidate by core or domain, leaves its line in the
  filter while its BI snoops, so a lookup can choose that line as a victim.
  The victim's BI then sends its snoops only after every answer of the
  sweep's BI is in.
- A WriteBack crossing a BI behaves as it does against a request. The BI waits
  for the release when the owner answers RELEASE_PENDING first, and the
  WriteBack's data reaches memory once.

At the ports a BI is active from the lookup of the miss that chose its victim.
On an idle node that lookup is the cycle in which the miss raises ARVALID. The
BI ends after the last transfer of its last snoop answer and, when it waits
for a release, after that release's lookup, which comes before the release's
RelComp. Its dirty data reaches memory ahead of any later read or write of the
line. Requests of the line that waited for it send their snoops and memory
reads only after it has ended.

A request for the victim's line that is accepted close to the lookup that
chose the victim can be looked up before or after that lookup, and the
testbench must accept both outcomes. On an otherwise idle bank, a request
accepted three or more cycles before the miss's REQ transfer is looked up
before it, and one accepted three or more cycles after it is looked up after.

- Looked up before, the request is served from the filter as usual, and the
  BI then snoops the requester as well once it has taken its response.
- Looked up after, the request waits for the BI and then misses, so it gets
  DataE from memory. A CleanUnique then gets DataE as in the "R not in P" row.

Only one entry of a line snoops at a time. The snoops of a line under one tag
are all answered before a snoop of that line under another tag is sent, for
every pair of requests, BIs and sweep BIs of the line.

Two banks snooping one core
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank sends each snoop target on its own, as soon as that core's SNP port
takes it. The two banks share a core's SNP port, which alternates between them
when both offer. A multicast never waits for all its targets to be free at
once. The order in which a core receives snoops from the two banks is free.

Ordering summary
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - two requests, one line
     - admission order, one at a time
   * - requests to different lines
     - free
   * - responses to one core
     - free, matched by id
   * - RelComp and a snoop of the same line
     - free, both orders handled
   * - snoops from the two banks at one core
     - free
   * - releases of one line by different cores
     - free
   * - snoop and an earlier data or CompE response of the same line
     - response first
   * - request and a back-invalidation of one line
     - the one active first finishes first, and a request accepted close to
       the victim choice may come before or after it
   * - two back-invalidations of one line
     - the older gets every answer before the younger snoops
   * - snoops of one line under two tags
     - every answer under the first tag before the first snoop under the
       second
   * - request and release of one line by two cores
     - lookup order free, see `A request and a release`_
   * - sweep pass and traffic in one set
     - a line held when the walker passes its set is handled, one fetched
       after the command write may or may not be (see `Maintenance`_)
   * - MOVE, WINDOW or MAINT and traffic
     - as given under `Reconfiguration and windows`_
   * - a command and reset
     - command abandoned without CMD_DONE (see `Commands`_)
   * - bypass piece and coherent access of one line
     - hazard order, except a WriteBack, whose order against a bypass write
       is free (see `Bypass port`_)
   * - memory accesses to one line in a bank
     - arrival order at the memory master
   * - RWZ_MODE write and requests
     - new mode from the second cycle after the write's access cycle, either
       mode before (see `Register map`_)
   * - WINDOW command write and bypass bursts
     - new window from the third cycle after the write's access cycle, either
       window before (see `A window change with DMA in flight`_)
   * - register write and an event of that register in one cycle
     - as listed under `Register map`_
   * - errors of several sources in one cycle
     - each counted, capture order as under `Errors`_
   * - command write while BUSY
     - PSLVERR, counted as a refused command, the running command goes on

Reconfiguration and windows
---------------------------

Firmware changes domains, windows and maintenance through the commands below.

Domains
~~~~~~~

There are 8 coherence domains. Each core belongs to exactly one domain, the one
whose active mask has the core's bit. At reset domain 0 holds all cores, and a
MOVE is refused unless the shadow masks give every core exactly one domain, so
the active masks never leave a core in no domain or in two. The domain mask of
a request is sampled at stage A, at admission and again at each retry.

A domain move (MOVE) moves each core whose domain differs between the shadow
and the active masks. The node runs it in five steps:

1. The moving cores' REQ ports close. Their REL and SRSP stay open.
2. The node waits until no queued or admitted request from a moving core is
   left. Their queued requests get arbiter priority meanwhile.
3. The sweep walker removes the moving cores' bits from all filter entries and
   snoops the moving cores with SnpInvalid for those lines. Other holders keep
   their copies, and an entry with no bit left becomes invalid.
4. The node waits until no snoop to a moving core is pending.
5. The shadow masks become active in one cycle, the epoch increments, the REQ
   ports reopen and the command completes.

Counted from the access cycle of the command write, the moving cores' REQ
ready is low from the fourth cycle. In step 5 the new masks (RWZ_DMASK), the
new epoch and BUSY clear become visible in one cycle. CMD_DONE and
``node_irq`` follow one cycle later, and the moving cores' REQ ready rises in
that cycle when their queues have room.

A MOVE whose shadow masks move no core skips steps 1 to 4. The masks become
active, the epoch increments and CMD_DONE is set within 8 cycles of the
command write.

Other domains run throughout.

A MOVE with a request in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request of a moving core that was accepted before the port closed completes
normally under the old masks, including one that waits for snoop answers.
Requests of other cores that snoop a moving core before the swap use the old
masks. After the swap no moving core holds a line, and no snoop reaches a core
outside the requester's active domain unless a domain violation was logged.

An uncorrected tag error found by the sweep drops the entry with all its bits,
and no snoop is sent for its line. The command still ends with CMD_DONE, but a
moving core can then hold that line after the swap, because the dropped line
has lost coherence. The same applies to the sweeps of WINDOW and MAINT.

Windows
~~~~~~~

There are 8 bypass windows. A window has a base, a limit and an NC bit, all at
4 KiB granularity. A window with NC set is active for the bypass port. A
window change (WINDOW) applies one staged window, the one it names. The old
range is the active window when its NC is set, and the new range is the staged
window when its NC is set.

- Core requests whose line lies in the old or new range are held at the bank
  arbiters, including requests already queued. A held request also holds the
  requests behind it in the core's queue for that bank, whatever their pages,
  and the core's REQ ready drops once that queue is full.
- Bypass bursts into either range are held at the bypass decode.
- Admitted entries in either range drain, and the new range is swept with
  clean-invalidate.
- Bypass bursts that the named window serves finish. A burst that another
  window serves is not waited for and keeps being served across the change.
  Admitted entries in either range, the sweep's back-invalidations included,
  drain again.
- The named window alone is copied from the shadow to the active set, the
  epoch increments and the holds release. The other seven active windows do
  not change, so a window that was staged but not named never goes live.

When neither range has NC set, nothing is held or swept.

A window change with DMA in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DMA burst decoded before the hold reaches the bypass decode completes under
the old window. When the named window serves it, the window changes after it
finishes. A burst has finished once its whole response is at the port's
output, so CMD_DONE can come before the master has taken its B or R beats. A
burst into either range whose address transfer comes three or more cycles
after the access cycle of the command write waits at decode and is decoded
under the new window. A burst accepted earlier can be decoded under either
window, because it may still wait in the port's address queue, and the
testbench must accept both. A burst outside both ranges is not affected,
apart from waiting behind a held burst on the same channel.

The node does not check core requests against the windows. A core that caches
a line inside an active NC window is served coherently as usual, but a bypass
access to that line does not see the core's copy.

Maintenance
~~~~~~~~~~~

MAINT runs clean or clean-invalidate in the background, with no holds. The
scope is an address range (4 KiB granularity), one core, or one domain's cores.

- Clean snoops every holder of each owned line in scope with SnpShared, so
  dirty data reaches memory. The line then stays in the filter with the same
  holders and is no longer owned. Without a logged violation the owner is the
  only holder and keeps S. An owner that has released the line meanwhile
  answers NO_COPY or RELEASE_PENDING, and the sweep waits for that release as
  a back-invalidation does.
- Clean-invalidate snoops with SnpInvalid and removes the bits. With a range
  scope all holders are invalidated. With a core or domain scope only the
  cores in scope lose their copies.

A domain scope uses that domain's active mask when the command starts, and an
empty mask completes at once with no sweep. Every set of both banks is passed
at least once, at most one set per two cycles per bank, so a sweep takes at
least 2,048 cycles in the full build (512 in the layout build, 8 in the formal
build). MAINT does not change the epoch.

Sweep rate
^^^^^^^^^^

The walker gives each bank one pass every two cycles, whatever the traffic.
A bank has an even and an odd cursor, and each is owed one pass in every four
cycles. A revisit counts as a pass. We count the lag of a cursor in cycles
owed, four to a pass:

- A cursor is owed one cycle for each cycle in which it has a pass to offer,
  or two while the other cursor of its bank has no row or revisit left.
- Each pass it gets pays four, down to zero. A cursor that is ahead of its
  share banks nothing.
- A cursor that has nothing to offer is owed nothing, and the lag it had is
  dropped, so it offers again from zero. This is the case while every slot of
  its revisit reserve is held by a pass in flight, while its only work left
  is revisits still in the pipeline, and while its only work left is
  revisits that wait for room for a sweep BI (below).

In a filter sweep a set that found no sweep BI entry would only come back
again, so a cursor offers a queued revisit only while its bank has room for
one more sweep BI. Room means fewer than 8 sweep BIs in the bank, counting
one more for each of the bank's passes that could still make one ahead of a
pass taken now, and no pass of the bank taken two cycles before, because the
entry after a BI's birth is not ready for a pass that close behind it. New
rows are offered whatever the room, since a row may need no BI, and a row
that finds no entry joins the revisit queue. A cursor whose revisits wait
for room still has sets left.

The lag limit is 3 passes (12 cycles owed). A cursor whose lag has reached the
limit is marked urgent, and a cursor owed less is never urgent. Passes take
the sub-array that the traffic lane leaves idle where they can, but an urgent
pass takes its own sub-array in the next cycle that the bank may issue a pass.
The request or replay for that sub-array then waits one cycle, and the traffic
lane may carry a release of the other sub-array instead. When both cursors are
urgent they alternate. No cursor with sets left is ever owed 16 cycles or
more.

The release bound still holds beside the sweep. A release is taken within 3
cycles of being offered, and at most two releases in a row take the traffic
lane while a request or replay waits.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Bound
   * - Passes per bank
     - at most one in two cycles
   * - Lag of a cursor with sets left
     - at most 3 passes (under 16 cycles owed)
   * - Sweep of P passes in one bank, neither cursor short of revisit slots
       nor waiting for room for a sweep BI
     - last pass issued within 2P + 12 cycles of the start
   * - Full build, no revisits
     - CMD_DONE within 2,112 cycles of the start
   * - Slots of a sub-array lost to the sweep while both cursors of its bank
       run
     - at most one in four
   * - Slots lost after the other cursor has finished
     - at most one in two, for the passes that the last cursor still owes

CMD_DONE of a MAINT is set once every set has been passed and every BI of the
sweep has all its answers in, including a BI that waited for a request of its
line. No snoop of the sweep is sent after CMD_DONE.

Each line is handled when the walker passes its set, and a core may fetch it
again afterwards. A line in scope that is held at the command write and still
held when the walker passes its set is handled. Whether a line fetched after
the command write is handled depends on whether its set was already passed, so
both outcomes are allowed. Sweep snoops are back-invalidations and meet
requests and releases as described under `A back-invalidation`_.

Commands
~~~~~~~~

One command runs at a time. While a command or the init walk runs, a write to
RWZ_RCFG_CMD answers PSLVERR and is logged as a refused command, and a write to
a shadow register answers PSLVERR. A command with bad arguments is refused and
logged. A MOVE whose shadow masks do not give each core exactly one domain is
refused. RWZ_STATUS.OP
shows the last command that the reconfiguration engine took, including one
that it refused for its arguments. A write refused because a command or the
init walk runs leaves OP unchanged. A command running when reset asserts is
abandoned without CMD_DONE, and masks, windows, epoch and OP take their reset
values.

Bypass port
-----------

The bypass port is an AXI4 slave with 256-bit data and 4-bit IDs. It accepts
nothing (``byp_awready``, ``byp_wready`` and ``byp_arready`` stay low) until
the init walk has finished.

.. list-table::
   :header-rows: 1

   * - Ports
     - Dir
     - Description
   * - ``byp_awid[3:0]``, ``byp_awaddr[39:0]``, ``byp_awlen[7:0]``,
       ``byp_awsize[2:0]``, ``byp_awburst[1:0]``, ``byp_awvalid``
     - in
     - write address
   * - ``byp_awready``
     - out
     - write address
   * - ``byp_wdata[255:0]``, ``byp_wstrb[31:0]``, ``byp_wlast``,
       ``byp_wvalid``
     - in
     - write data
   * - ``byp_wready``
     - out
     - write data
   * - ``byp_bid[3:0]``, ``byp_bresp[1:0]``, ``byp_bvalid``
     - out
     - write response
   * - ``byp_bready``
     - in
     - write response
   * - ``byp_arid[3:0]``, ``byp_araddr[39:0]``, ``byp_arlen[7:0]``,
       ``byp_arsize[2:0]``, ``byp_arburst[1:0]``, ``byp_arvalid``
     - in
     - read address
   * - ``byp_arready``
     - out
     - read address
   * - ``byp_rid[3:0]``, ``byp_rdata[255:0]``, ``byp_rresp[1:0]``,
       ``byp_rlast``, ``byp_rvalid``
     - out
     - read data
   * - ``byp_rready``
     - in
     - read data

Behaviour:

- A burst is served when its start page (PA[39:12]) lies in an active window
  with NC set, base and limit pages included. Windows are 4 KiB aligned and an
  AXI4 burst never crosses 4 KiB, so a legal burst lies wholly inside or wholly
  outside each window. When windows overlap, the lowest-numbered one serves
  the burst.
- Served bursts are INCR of 1 to 256 beats that do not cross 4 KiB, WRAP of 2,
  4, 8 or 16 beats from an address aligned to the size, and FIXED of up to 16
  beats, each with a size of up to 32 bytes. Unaligned INCR and FIXED starts,
  narrow transfers and any strobes are served. Beat addresses and byte lanes
  follow the AXI4 rules. A write changes only the strobed bytes inside each
  beat's lanes.
- Any other burst, burst type 3 included, gets DECERR, is logged as class 6
  with the line of its start address, and reaches neither memory nor the
  filter. A write burst still takes ``awlen`` + 1 W beats (the node counts
  them and does not look at ``byp_wlast``) and gets one B. A read burst returns
  ``arlen`` + 1 beats of zero data with ``byp_rlast`` on the last.
- Each burst is cut into line pieces, one for each run of beats in one line (a
  WRAP burst can visit a line twice). A FIXED burst is one piece, so a write
  keeps the last strobed value of each byte and every read beat returns the
  same data. Read data is valid on the beat's lanes, and the other lanes carry
  the same 32-byte half of the line.
- Each piece passes the hazard CAM of its bank but not the filter. A bypass
  access to a line is therefore ordered behind every earlier coherent access
  to that line that holds a tracker entry, and behind every WriteBack or dirty
  snoop data already in the node, and a later coherent request waits for an
  earlier bypass write. A WriteBack takes no tracker entry, so a WriteBack of
  the line that reaches the node after a bypass write can reach memory before
  or after it, and the final memory value is then free. This needs a core
  that caches a line inside an active NC window.
- A bypass read whose AR transfer comes after the B of a bypass write returns
  the bytes that write stored, unless another write of those bytes came in
  between.
- Pieces reach each bank in AW order for writes and AR order for reads, so
  overlapping bypass writes land in AW order. Reads and writes are not ordered
  against each other.
- Up to 8 bursts per direction are held from decode to response. B responses
  return in the order of their AW, and R bursts in the order of their AR,
  whatever their IDs, with no interleaving.
- Each address channel has a queue of two bursts in front of decode, so up to
  10 bursts per direction can be accepted before their responses reach the
  port's output. A write burst stops counting when its B is loaded into the
  output, and a read burst when its last beat enters the port's two-beat R
  queue, so responses that the master has not yet taken do not count.
  ``byp_awready`` and ``byp_arready`` are low while that queue is full, which
  happens when 8 bursts are held or when its head waits for a WINDOW hold.
- W beats are taken only after their burst's AW has been decoded and every
  earlier write burst has taken all its beats. In a served burst the first
  beat of each line piece also waits for a free piece slot in its bank.
- A memory error on any piece of a write gives SLVERR on its B. On a read it
  gives SLVERR on every beat of that piece, and the other beats are OKAY.
- A burst whose start page lies in a range held by a WINDOW command waits at
  decode, together with the bursts behind it on the same channel.
- The bypass port does not snoop the cores.
- Each bank arbiter serves the 16 core queues and the bypass unit in one round
  robin. While both sides wait, bypass pieces get at least one grant in every
  17 and each core at least one in every 17. Either side needs a tracker credit
  of the bank. During a MOVE drain the moving cores' queued requests are
  granted ahead of all others, pieces included.

Memory ports
------------

Each bank has one AXI4 master with 256-bit data and 6-bit IDs. ``mem0_*``
serves bank 0 (PA[6] = 0) and ``mem1_*`` serves bank 1. The two have the same
signals.

.. list-table::
   :header-rows: 1

   * - Ports (``mem0_`` shown)
     - Dir
     - Description
   * - ``mem0_awid[5:0]``, ``mem0_awaddr[39:0]``, ``mem0_awlen[7:0]``,
       ``mem0_awsize[2:0]``, ``mem0_awburst[1:0]``, ``mem0_awvalid``
     - out
     - write address
   * - ``mem0_awready``
     - in
     - write address
   * - ``mem0_wdata[255:0]``, ``mem0_wstrb[31:0]``, ``mem0_wlast``,
       ``mem0_wvalid``
     - out
     - write data
   * - ``mem0_wready``
     - in
     - write data
   * - ``mem0_bid[5:0]``, ``mem0_bresp[1:0]``, ``mem0_bvalid``
     - in
     - write response
   * - ``mem0_bready``
     - out
     - write response
   * - ``mem0_arid[5:0]``, ``mem0_araddr[39:0]``, ``mem0_arlen[7:0]``,
       ``mem0_arsize[2:0]``, ``mem0_arburst[1:0]``, ``mem0_arvalid``
     - out
     - read address
   * - ``mem0_arready``
     - in
     - read address
   * - ``mem0_rid[5:0]``, ``mem0_rdata[255:0]``, ``mem0_rresp[1:0]``,
       ``mem0_rlast``, ``mem0_rvalid``
     - in
     - read data
   * - ``mem0_rready``
     - out
     - read data

Each coherent access is one line:

.. list-table::
   :header-rows: 1

   * - Field
     - Reads
     - Writes
   * - ID
     - tracker entry of the request
     - writeback buffer slot
   * - address
     - line address with PA[5:0] = 0
     - line address with PA[5:0] = 0
   * - length, size, burst
     - 2 beats, 32 bytes, INCR
     - 2 beats, 32 bytes, INCR
   * - strobes
     -
     - all ones

Bypass pieces use the same ports and IDs, always as two-beat line accesses as
in the table. WriteBacks, snoop data and bypass writes use at most 62 of the
64 write IDs of a bank at a time. The other two are kept for the slice's dirty
victims and LLC maintenance writes. A piece write carries the strobes of its bypass beats, so a beat
that the piece does not cover has all strobes clear.

W beats follow the order of their AW. The node may hold ``rready`` and
``bready`` low for some cycles. They depend only on the node's own buffers,
which drain without waiting for the cores or the bypass master, and their
exact timing is free. It takes R beats of different IDs in any order,
interleaved or not. Accesses to one line leave a bank in the order they reached
its memory master, and a read or write of a line waits for the B of any earlier
write of that line, so the memory needs no ordering between IDs. Reads of a
line that had dirty snoop data or WriteBack data return that data.

APB port
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
   * - ``apb_pprot``
     - in
     - 3, ignored
   * - ``apb_paddr``
     - in
     - 12
   * - ``apb_pwdata``
     - in
     - 32
   * - ``apb_pstrb``
     - in
     - 4
   * - ``apb_pready``
     - out
     - 1
   * - ``apb_prdata``
     - out
     - 32
   * - ``apb_pslverr``
     - out
     - 1
   * - ``node_irq``
     - out
     - 1, level, active high

A transfer completes in its first access cycle. A read returns the register
state of its setup cycle, the cycle with ``apb_psel`` high and
``apb_penable`` low. Registers are 32-bit and word aligned. PSLVERR is returned, and nothing changes, for:

- an unmapped address,
- a write to a read-only register,
- a write with ``apb_pstrb`` other than all ones,
- a write to a shadow register or to RWZ_RCFG_CMD while RWZ_STATUS.BUSY is
  set (a command or the init walk runs). Such a command write is also logged
  as a refused command (class 7).

Unmapped reads return zero. ``node_irq`` is high while any bit is set in both
RWZ_IRQ_STATUS and RWZ_IRQ_ENABLE.

Register map
------------

The register block decodes the APB address as a byte offset of a 32-bit
register. An access whose ``apb_paddr[1:0]`` is not zero is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 12 24 10 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - RWZ_ID
     - RO
     - 0x525A0101
     - Block id and version
   * - 0x004
     - RWZ_BUILD
     - RO
     - per build
     - Build sizes: 0x08400A10 full, 0x08400810 layout, 0x08100204 formal
   * - 0x008
     - RWZ_MODE
     - RW
     - 0x00000000
     - Policy mode
   * - 0x00C
     - RWZ_STATUS
     - RO
     - see fields
     - Command and init state, epoch
   * - 0x010
     - RWZ_IRQ_STATUS
     - W1C
     - 0x00000000
     - Interrupt causes
   * - 0x014
     - RWZ_IRQ_ENABLE
     - RW
     - 0x00001502
     - Interrupt enables
   * - 0x020
     - RWZ_RCFG_CMD
     - RW, locked
     - 0x00000000
     - A write starts a command
   * - 0x024
     - RWZ_MAINT_BASE
     - RW, shadow
     - 0x00000000
     - First 4 KiB page of a MAINT range
   * - 0x028
     - RWZ_MAINT_LIMIT
     - RW, shadow
     - 0x00000000
     - Last 4 KiB page of a MAINT range
   * - 0x040
     - RWZ_ERR_INFO
     - W1C, bit 0
     - 0x00000000
     - First captured error
   * - 0x044
     - RWZ_ERR_ADDR_LO
     - RO
     - 0x00000000
     - PA[31:0] of the captured error
   * - 0x048
     - RWZ_ERR_ADDR_HI
     - RO
     - 0x00000000
     - PA[39:32] of the captured error in bits 7:0
   * - 0x050 + 4c
     - RWZ_CNT[c], c = 0..7
     - RW, write clears
     - 0x00000000
     - Errors of class c (see `Errors`_)
   * - 0x070
     - RWZ_ECC_INJ_CTRL
     - RW
     - 0x00000000
     - ECC injection control
   * - 0x074
     - RWZ_ECC_INJ_MASK_LO
     - RW
     - 0x00000000
     - Codeword bits 31:0 to flip
   * - 0x078
     - RWZ_ECC_INJ_MASK_HI
     - RW
     - 0x00000000
     - Codeword bits above 31 to flip
   * - 0x080
     - RWZ_LLC_CTRL
     - RW
     - 0x00000000
     - Slice control
   * - 0x084
     - RWZ_LLC_ERR_INFO
     - W1C, bit 0
     - 0x00000000
     - First captured LLC error
   * - 0x088
     - RWZ_LLC_ERR_ADDR_LO
     - RO
     - 0x00000000
     - PA[31:0] of the captured LLC error
   * - 0x08C
     - RWZ_LLC_ERR_ADDR_HI
     - RO
     - 0x00000000
     - PA[39:32] of the captured LLC error in bits 7:0
   * - 0x090 + 4(c - 8)
     - RWZ_CNT[c], c = 8..11
     - RW, write clears
     - 0x00000000
     - Errors of class c (see `LLC errors`_)
   * - 0x0A0 + 4b
     - RWZ_LLC_HIT[b], b = 0..1
     - RW, write clears
     - 0x00000000
     - Hits of bank b
   * - 0x0A8 + 4b
     - RWZ_LLC_MISS[b], b = 0..1
     - RW, write clears
     - 0x00000000
     - Misses of bank b
   * - 0x0B0 + 4b
     - RWZ_LLC_DIRTY_EVICT[b], b = 0..1
     - RW, write clears
     - 0x00000000
     - Dirty victims of bank b
   * - 0x0C0
     - RWZ_LLC_INJ_CTRL
     - RW
     - 0x00000000
     - LLC ECC injection control
   * - 0x0C4
     - RWZ_LLC_INJ_MASK_LO
     - RW
     - 0x00000000
     - Codeword bits 31:0 to flip
   * - 0x0C8
     - RWZ_LLC_INJ_MASK_MID
     - RW
     - 0x00000000
     - Codeword bits 63:32 to flip
   * - 0x0CC
     - RWZ_LLC_INJ_MASK_HI
     - RW
     - 0x00000000
     - Codeword bits 71:64 to flip, in bits 7:0
   * - 0x100 + 4d
     - RWZ_DMASK[d], d = 0..7
     - RO
     - all cores for d = 0, else 0
     - Active domain mask
   * - 0x120 + 4d
     - RWZ_SHADOW_DMASK[d]
     - RW, shadow
     - as RWZ_DMASK[d]
     - Shadow domain mask
   * - 0x200 + 16w
     - RWZ_WIN_BASE[w], w = 0..7
     - RO
     - 0x00000000
     - Active window base
   * - 0x204 + 16w
     - RWZ_WIN_LIMIT[w]
     - RO
     - 0x00000000
     - Active window limit
   * - 0x208 + 16w
     - RWZ_WIN_CTRL[w]
     - RO
     - 0x00000000
     - Active window control
   * - 0x300 + 16w
     - RWZ_SHADOW_WIN_BASE[w]
     - RW, shadow
     - 0x00000000
     - Staged window base
   * - 0x304 + 16w
     - RWZ_SHADOW_WIN_LIMIT[w]
     - RW, shadow
     - 0x00000000
     - Staged window limit
   * - 0x308 + 16w
     - RWZ_SHADOW_WIN_CTRL[w]
     - RW, shadow
     - 0x00000000
     - Staged window control

The counters are named after their classes, in class order: RWZ_CNT_ECC_CORR
(0x050), RWZ_CNT_ECC_UNCORR (0x054), RWZ_CNT_DOMAIN (0x058),
RWZ_CNT_PROTOCOL (0x05C), RWZ_CNT_MEM_RD (0x060), RWZ_CNT_MEM_WR (0x064),
RWZ_CNT_BYP_DECERR (0x068), RWZ_CNT_CMD_REFUSED (0x06C), RWZ_CNT_LLC_TAG_CORR
(0x090), RWZ_CNT_LLC_TAG_UNCORR (0x094), RWZ_CNT_LLC_DATA_CORR (0x098) and
RWZ_CNT_LLC_DATA_UNCORR (0x09C).

Unlisted bits read zero and ignore writes. A write to RWZ_ERR_INFO or
RWZ_LLC_ERR_INFO with bit 0 clear is accepted and changes nothing. Shadow and locked registers answer
a write with PSLVERR while RWZ_STATUS.BUSY is set, and a write to a read-only
register always does. A read of a mapped register never answers PSLVERR.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 22 10 18 50

   * - Register
     - Bits
     - Field
     - Description
   * - RWZ_ID
     - 31:16
     - ID
     - 0x525A
   * - RWZ_ID
     - 15:8
     - MAJOR
     - 1
   * - RWZ_ID
     - 7:0
     - MINOR
     - 1
   * - RWZ_BUILD
     - 7:0
     - CORES
     - Number of cores (16, or 4 in the formal build)
   * - RWZ_BUILD
     - 15:8
     - SET_BITS
     - log2 of the sets per bank
   * - RWZ_BUILD
     - 23:16
     - TRK_ENTRIES
     - Tracker entries per bank
   * - RWZ_BUILD
     - 31:24
     - LLC_WAYS
     - LLC ways per set (8, or 0 for a node without the slice). The slice
       has the filter's sets.
   * - RWZ_MODE
     - 0
     - STRICT
     - Snoop out-of-domain holders as well
   * - RWZ_STATUS
     - 0
     - BUSY
     - A command or the init walk runs
   * - RWZ_STATUS
     - 1
     - INIT
     - The init walk runs (set out of reset)
   * - RWZ_STATUS
     - 5:4
     - OP
     - Running command, or the last one when BUSY is clear. Encoded as
       RWZ_RCFG_CMD.OP.
   * - RWZ_STATUS
     - 31:16
     - EPOCH
     - Increments, wrapping, at each MOVE or WINDOW that completes, including
       a MOVE that moves no core. Zero after reset.
   * - RWZ_IRQ_STATUS, RWZ_IRQ_ENABLE
     - 7:0
     - ERR
     - One bit per error class, bit n for class n (see `Errors`_)
   * - RWZ_IRQ_STATUS, RWZ_IRQ_ENABLE
     - 8
     - CMD_DONE
     - A command finished. For MOVE and WINDOW the new masks or window are
       live.
   * - RWZ_IRQ_STATUS, RWZ_IRQ_ENABLE
     - 12:9
     - LLC_ERR
     - One bit per LLC error class, bit c + 1 for class c (see
       `LLC errors`_)
   * - RWZ_RCFG_CMD
     - 1:0
     - OP
     - 0 none (nothing happens), 1 MOVE, 2 WINDOW, 3 MAINT
   * - RWZ_RCFG_CMD
     - 6:4
     - WINDOW
     - Window index for WINDOW
   * - RWZ_RCFG_CMD
     - 8
     - MAINT_OP
     - 0 clean, 1 clean-invalidate
   * - RWZ_RCFG_CMD
     - 10:9
     - SCOPE
     - 0 range, 1 core, 2 domain, 3 reserved
   * - RWZ_RCFG_CMD
     - 11
     - TARGET
     - MAINT target, 0 filter, 1 LLC (see `LLC maintenance`_). Ignored
       unless OP is MAINT.
   * - RWZ_RCFG_CMD
     - 19:16
     - ARG
     - Core index for scope core, domain index for scope domain
   * - RWZ_MAINT_BASE, RWZ_MAINT_LIMIT
     - 27:0
     - PAGE
     - PA[39:12]. The limit page is included.
   * - RWZ_ERR_INFO
     - 0
     - VALID
     - An error is captured. Write 1 to clear it, OVERFLOW and the captured
       fields.
   * - RWZ_ERR_INFO
     - 1
     - OVERFLOW
     - An error was counted that the capture does not hold
   * - RWZ_ERR_INFO
     - 6:4
     - CLASS
     - Error class
   * - RWZ_ERR_INFO
     - 7
     - BANK
     - Bank that logged it
   * - RWZ_ERR_INFO
     - 11:8
     - CORE
     - Source core
   * - RWZ_ERR_INFO
     - 15:12
     - WAY
     - Filter way (tag errors)
   * - RWZ_ERR_INFO
     - 22:16
     - SYNDROME
     - SECDED syndrome (tag errors)
   * - RWZ_CNT[c]
     - 31:0
     - COUNT
     - Saturates at all ones. Any write clears it.
   * - RWZ_ECC_INJ_CTRL
     - 0
     - ARM
     - Flip the mask bits in the next request write of the chosen bank.
       Clears itself when used.
   * - RWZ_ECC_INJ_CTRL
     - 1
     - BANK
     - Bank to inject into
   * - RWZ_ECC_INJ_MASK_HI
     - 31:0
     - MASK
     - Codeword bits 32 and up. Bits at and above the codeword width less 32
       read zero.
   * - RWZ_LLC_CTRL
     - 0
     - ALLOC_DIS
     - No new allocation in either bank
   * - RWZ_LLC_ERR_INFO
     - 0
     - VALID
     - An LLC error is captured. Write 1 to clear it, OVERFLOW and the
       captured fields.
   * - RWZ_LLC_ERR_INFO
     - 1
     - OVERFLOW
     - An LLC error was counted that the capture does not hold
   * - RWZ_LLC_ERR_INFO
     - 7:4
     - CLASS
     - Error class, 8 to 11
   * - RWZ_LLC_ERR_INFO
     - 8
     - BANK
     - Bank that logged it
   * - RWZ_LLC_ERR_INFO
     - 14:12
     - WAY
     - LLC way
   * - RWZ_LLC_ERR_INFO
     - 18:16
     - WORD
     - Lowest uncorrectable word (class 11), else lowest corrected word
       (class 10)
   * - RWZ_LLC_ERR_INFO
     - 31:24
     - SYNDROME
     - Tag syndrome in bits 30:24 (classes 8 and 9), word syndrome
       (classes 10 and 11)
   * - RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT
     - 31:0
     - COUNT
     - Saturates at all ones. Any write clears it.
   * - RWZ_LLC_INJ_CTRL
     - 0
     - ARM
     - Flip the mask bits in the next write of the chosen array and bank.
       Clears itself when used.
   * - RWZ_LLC_INJ_CTRL
     - 1
     - BANK
     - Bank to inject into
   * - RWZ_LLC_INJ_CTRL
     - 2
     - ARRAY
     - 0 tag, 1 data
   * - RWZ_LLC_INJ_CTRL
     - 6:4
     - WORD
     - Data word to inject into (ARRAY = 1)
   * - RWZ_LLC_INJ_MASK_HI
     - 7:0
     - MASK
     - Codeword bits 71:64
   * - RWZ_DMASK, RWZ_SHADOW_DMASK
     - 15:0
     - CORES
     - One bit per core
   * - RWZ_WIN_BASE, RWZ_WIN_LIMIT (both sets)
     - 27:0
     - PAGE
     - PA[39:12]. The limit page is included.
   * - RWZ_WIN_CTRL (both sets)
     - 0
     - NC
     - The window is active for the bypass port

A write of RWZ_MODE applies to every request whose REQ transfer comes two or
more cycles after the access cycle of the write. An earlier request may be
looked up under either mode, because the mode is read when a request enters
the pipeline and again at each retry.

Only the interrupt enables for CMD_DONE, for uncorrected tag errors and for the
two uncorrected LLC classes (bits 10 and 12) are set at reset, so those causes
raise ``node_irq`` without setup. RWZ_STATUS reads
0x00000003 while the init walk runs and 0x00000000 after it.

A write of RWZ_RCFG_CMD while BUSY is clear starts the command. A write with
OP = 0 starts nothing, logs nothing and leaves BUSY and RWZ_STATUS.OP
unchanged. Every write of the register that is not answered with PSLVERR sets
its readback to the written value masked to the defined fields (0x000F0F73),
also one with OP = 0 and one refused later for its arguments. BUSY is set from
the cycle after the write, so the next transfer already sees it. A MAINT
takes its range from RWZ_MAINT_BASE and RWZ_MAINT_LIMIT as they are at the
command write. Whether a write is refused for BUSY is decided in the setup
cycle of its transfer.

Counted from the access cycle of the command write:

- a command refused for its arguments keeps BUSY set for two cycles and sets
  IRQ_STATUS bit 7 in the fifth cycle,
- a write refused because BUSY was set answers PSLVERR, adds one to
  RWZ_CNT_CMD_REFUSED whatever its OP, and sets bit 7 in the third cycle,
- BUSY clears one cycle before CMD_DONE is set, and two cycles before bit 7
  for a command refused for its arguments, so firmware waits for the
  interrupt bits and not for BUSY.

ECC injection applies to the codeword of the way that a request's lookup writes
for its own line (a hit or a new entry). Writes by releases, by the walker and
of victims do not use it. The mask is applied to the codeword as laid out under
`Filter codeword`_. Flipping one bit gives a corrected error and flipping two
an uncorrected one. The error is found by the next request lookup, release
lookup or sweep pass that reads the set, whichever line it is for, because each
of them checks all 16 ways. Bypass pieces and lookups that park check nothing.
A request, release or sweep pass on the same set that follows the injecting
request within three pipeline cycles takes its set state from the injecting
write, which is forwarded without the flip. When it rewrites the injected way
the flip is overwritten and never reported, and both outcomes are allowed. The
flip is certain to stay when no other op uses that set before the requester has
taken the injecting request's response. A write of RWZ_ECC_INJ_CTRL replaces
ARM and BANK, also in the cycle in which the armed flip is applied.

A WINDOW command applies only the shadow window it names. A WINDOW with NC set
and base above limit is refused. A MAINT is refused for SCOPE 3, for a range
scope with base above limit, for a core index at or above the number of cores
(only the formal build can reach this, because ARG is 4 bits), and for a
domain index above 7. After a MOVE swap the shadow masks equal the active ones.

When a register write meets an event of the same register in one cycle:

- a write of 1 to an RWZ_IRQ_STATUS bit whose cause arrives in that cycle
  leaves the bit set,
- a write that clears RWZ_ERR_INFO.VALID while an error arrives captures that
  error,
- a write to a counter clears it, and the errors of that cycle are counted
  after the clear.

Firmware calls
~~~~~~~~~~~~~~

Each call that writes a shadow register or a command first waits until
RWZ_STATUS.BUSY is clear, because those writes answer PSLVERR while a command
or the init walk runs. Just before the command write it clears CMD_DONE and
IRQ_STATUS bit 7 (a write of 0x180 to RWZ_IRQ_STATUS), so that a cause left
from an earlier command is not taken for this one. It then polls
RWZ_IRQ_STATUS, or waits for the interrupt, until bit 8 or bit 7 is set, and
writes those bits back to clear them. Bit 7 means that the command was
refused.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Call
     - Register accesses
   * - ``sf.domain_move(core, to)``
     - Poll RWZ_STATUS until BUSY is clear. Read RWZ_SHADOW_DMASK[0..7],
       clear the core's bit in all of them and set it in domain ``to``, and
       write all eight back in domain order. Clear the old causes, write
       RWZ_RCFG_CMD = 0x1 (OP = MOVE) and wait for the command to end.
   * - ``sf.window_set(w, base, limit, nc)``
     - Poll RWZ_STATUS until BUSY is clear. Write RWZ_SHADOW_WIN_BASE[w] =
       base >> 12, RWZ_SHADOW_WIN_LIMIT[w] = limit >> 12 and
       RWZ_SHADOW_WIN_CTRL[w] = nc. Clear the old causes, write RWZ_RCFG_CMD
       = 0x2 | w << 4 (OP = WINDOW) and wait for the command to end.
   * - ``sf.maint(op, scope, arg)``
     - Poll RWZ_STATUS until BUSY is clear. For a range scope write
       RWZ_MAINT_BASE = base >> 12 and RWZ_MAINT_LIMIT = limit >> 12. Clear
       the old causes, write RWZ_RCFG_CMD = 0x3 | MAINT_OP << 8 | SCOPE << 9
       | ARG << 16, with MAINT_OP 1 for clean-invalidate and ARG the core or
       domain index (zero for a range), and wait for the command to end.
   * - ``sf.mode(strict)``
     - Write RWZ_MODE = strict. The register is not locked, so the call does
       not wait.
   * - ``sf.status()``
     - Read RWZ_STATUS (BUSY, INIT, OP, EPOCH), RWZ_ERR_INFO, RWZ_ERR_ADDR_LO
       and RWZ_ERR_ADDR_HI, in that order.

A refused command sets IRQ_STATUS bit 7 instead of CMD_DONE. The driver checks
both.

Errors
------

An error is an event with a class. The unit that finds it reports it to the
register block with the number of errors that the report stands for. The
class's counter RWZ_CNT[c] adds that number, also when several units report
the class in one cycle, and the event sets its RWZ_IRQ_STATUS bit and is
offered to the capture register. The first event
while RWZ_ERR_INFO.VALID is clear is captured. OVERFLOW is set when an error
is counted that the capture does not hold: a later event while VALID is set,
another event in the cycle of the captured one, or a captured report that
stands for more than one error. The registers show an event from the second
cycle after the unit reports it.

When several events arrive in one cycle, an uncorrected tag error is captured
first, then the one with the lowest class number. Among events of one class,
bank 0 goes ahead of bank 1, and the banks ahead of ingress, the bypass port,
the reconfiguration engine and the register block, in that order. Which of
two events of one class from the same bank is captured is free.

.. list-table::
   :header-rows: 1
   :widths: 5 20 40 35

   * - Class
     - Name
     - Action
     - Captured fields
   * - 0
     - corrected tag error
     - Corrected and scrubbed by the lookup's write
     - bank, way, syndrome, line with the corrected tag
   * - 1
     - uncorrected tag error
     - Entry dropped (treated as invalid and written invalid). The lines it
       tracked lose coherence.
     - bank, way, syndrome, set and bank bits of the line (tag bits undefined)
   * - 2
     - domain violation
     - Out-of-domain holder snooped (strict) or skipped. Counted once per
       lookup.
     - bank, line, core = requester
   * - 3
     - protocol error from a core
     - Reserved REQ opcode served as ReadShared. ReadShared or ReadUnique with
       the requester's bit set served as if clear. A snoop answer that no
       entry expects is taken in full and dropped. A release taken while the
       core already had four outstanding is served.
     - bank, core = sender, and the line when the message carries one
   * - 4
     - memory read error
     - ``err`` set in the requester's response
     - bank, line
   * - 5
     - memory write error
     - Logged only
     - bank, line
   * - 6
     - bypass decode error
     - DECERR to the bypass master
     - line of the burst's start address
   * - 7
     - command refused
     - Command not started. Logged by the register block for a write of
       RWZ_RCFG_CMD while BUSY is set (with PSLVERR), and by the
       reconfiguration engine for bad arguments.
     - none

A lookup that reads several bad ways counts each of them in its class. Its
report of a class carries the fields of the lowest bad way of that class, so
an uncorrected way is captured ahead of a corrected one of the same lookup.
All bad ways that it reads are corrected or dropped. A lookup also logs at
most one of a domain violation and a protocol error, the domain violation
first. An uncorrected tag error found by the sweep walker is handled as one
found by a lookup.

Fields that a class does not use read zero:

- RWZ_ERR_ADDR_LO bits 5:0 always read zero, and class 7 captures no address.
- BANK is captured for classes 0 to 5 and reads zero for classes 6 and 7.
- CORE is captured for classes 2 and 3 only, and WAY and SYNDROME for classes
  0 and 1 only.

A protocol error found at a core's REL or SRSP port carries the bank of the
release's line, or the bank bit of the answer's tag. Its line is the release's
line, and zero for a snoop answer, except that the line captured for an answer
that no entry expects is not specified. Every protocol error at these ports is
counted, also several from one core in one cycle. A burst of them reaches the
registers in reports that each stand for up to 31 errors and carry the fields
of one of the port errors found so far, so which of them is captured is free.
Memory errors of bypass pieces are logged as classes 4 and 5 by the bank's
memory master, with the piece's line and bank.

When an error is counted
~~~~~~~~~~~~~~~~~~~~~~~~

An error shows in RWZ_CNT, RWZ_ERR_INFO and RWZ_IRQ_STATUS from the second
cycle after its unit reports it. A register shows a value in a cycle when a
read whose setup cycle is that cycle returns it, and ``node_irq`` rises in the
same cycle when the error's interrupt is enabled. The table gives the first cycle in which the
registers show it, counted from the port event named. Where a unit queues the
event first, the figure holds when nothing is queued ahead of it, and the
event is later by the time it waits.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Error
     - Counted from
     - Waits for
   * - found by a request's lookup (classes 0 to 3)
     - the second cycle after the lookup. For a request looked up at once
       that is the seventh cycle after its REQ transfer, and the second
       after the cycle in which a memory read issued at the lookup raises
       ARVALID.
     - its turn at the bank arbiter, other entries of the line, a BI entry
   * - tag error found by a release lookup or a sweep pass
     - the second cycle after that lookup
     - the release's or the pass's turn in the pipeline
   * - reserved SRSP kind
     - the fourth cycle after the answer's transfer
     - other port errors found before it, of which 31 are reported per
       cycle
   * - release taken past the limit
     - the fifth cycle after the release's first transfer
     - as above
   * - snoop answer that no entry expects
     - the fifth cycle after its last transfer
     - the bank's earlier answers from every core, and room in the
       writeback buffer
   * - memory read error
     - the fifth cycle after the last R transfer of the read, and no later
       than the first transfer of the response that carries ``err``
     - none
   * - memory write error
     - the fourth cycle after the B transfer
     - none
   * - bypass decode error
     - the third cycle after the burst is decoded, which is no later than
       the second cycle after the burst's first W transfer, or than its
       first R transfer
     - the bursts ahead of it and WINDOW holds
   * - command refused
     - as given under `Register map`_
     - none

These figures follow from the RTL. ``test_spec_error_latency`` checks the
figures of every source on an idle node, from the port event named. The waits
of the third column, and tag errors found by a release lookup or a sweep pass,
are not timed by a test.

Reset
-----

The node has one clock and one reset domain. The SoC asserts the node's reset
together with the reset of the 16 cores, the two memory slaves and the bypass
master, and the testbench does the same. Resetting the node alone is not
supported, because transactions in flight at the peers would then see
responses and IDs that the node has forgotten.

- During reset no port drives valid or ready high, and ``apb_pready`` and
  ``node_irq`` are low.
- Transactions in flight and the filter contents are lost, and the registers
  take their reset values.
- The node leaves reset two rising edges of ``clk`` after ``rst_n`` rises.
  From then the APB port works. An APB transfer started earlier waits with
  ``apb_pready`` low, is decoded in the first cycle out of reset, and
  completes with ``apb_pready`` high from the third rising edge after
  ``rst_n`` rises.
- The init walk then writes all filter entries invalid, one row of each
  sub-array per cycle in both banks. It takes 512 cycles in the full build,
  128 in the layout build and 2 in the formal build.
- Core and bypass ports are not ready until the init walk has finished.
  Counting rising edges of ``clk`` after ``rst_n`` rises, the walk ends at
  edge 3 + N, with N the walk's cycles above (edge 515 in the full build).
  REL, SRSP, AW and AR ready rise at that edge and REQ ready one edge later.
  W ready waits for a decoded write burst. RWZ_STATUS reads zero from that
  edge. A core or DMA master may raise valid in the first cycle after reset
  and holds it until ready. The first request is then served as on an idle
  node.
- A command written during the init walk is refused.

Ordering rules of the pipeline
------------------------------

These rules are visible at the ports, so the tests can check them.

- At most one request or bypass piece per line and bank is ACTIVE at a time.
  A back-invalidation of the line can be ACTIVE beside it, but it sends no
  snoop until that request has completed, and two back-invalidations of one
  line snoop one after the other. So only one entry of a line snoops at a
  time.
- An entry is WAITING from admission until its lookup. A request that cannot
  look up becomes PARKED. WAITING and PARKED entries of a line look up in the
  order they were admitted, and a back-invalidation of the line goes ahead of
  them.
- A parked request retries once the entry that blocked it completes, or once a
  back-invalidation entry frees when it waited for one. No request is lost or
  served twice.
- A back-invalidation snoops only after each active request of its line has
  delivered its response.
- The pipeline does not stall on a set. Ops on the same set directly behind a
  lookup see its update.
- An unloaded ReadShared or ReadUnique miss with no snoop raises ARVALID no
  later than 5 cycles after the REQ transfer. Any memory read issued at a
  lookup has the same timing on an idle node.

Last-level cache slice
----------------------

Each bank has one slice of a shared, memory-side last-level cache (LLC)
between its tracker and its memory port. The slice caches memory, not the
cores. It keeps no presence and takes no part in snooping, and the filter
does not see it, so the outcome table, the snoops and the invariants stay as
specified above. Every memory read and write that the sections above give,
coherent or bypass, passes through the slice, and `Outcomes in the slice`_
says which of them reach the memory port. The slice is write-back and
allocates on a read miss of a core request and on a WriteBack. Snoop data and
bypass pieces never allocate.

The slice has the filter's sets, indexed by the same address bits, with 8 ways
per set and 64-byte lines.

.. list-table::
   :header-rows: 1

   * - Build
     - Sets per bank
     - Ways
     - Size per bank
     - Tag codeword
   * - full
     - 1,024
     - 8
     - 512 KiB
     - 32 bits
   * - layout
     - 256
     - 8
     - 128 KiB
     - 34 bits
   * - formal
     - 4
     - 8
     - 2 KiB
     - 40 bits

A line is held in the slice when one way of its set is valid with its tag. A
held line is clean or dirty. The slice changes state only as listed here:

- A line enters the slice when a request's read misses and is allocated a way
  (clean, filled with the R data), or when a WriteBack misses and is allocated
  a way (dirty).
- A held line becomes dirty on a WriteBack, on a bypass write, on the lookup
  of a request that snoops an owner and on the lookup that creates a BI of it.
  The last two mark it dirty whatever the snooped cores answer.
- A dirty line becomes clean when an LLC clean writes it to memory.
- A line leaves the slice as the victim of an allocation in its set, by an
  LLC clean-invalidate, by an uncorrected tag error and by reset. A dirty line
  that leaves as a victim or by a clean-invalidate is written to memory, and
  one that leaves by an error or a reset is lost.

Codewords
~~~~~~~~~

Each way's tag entry is one SECDED codeword built as the filter codeword is,
with the fields below and six Hamming bits in every build. Its syndrome is 7
bits, as the filter's.

.. list-table::
   :header-rows: 1

   * - Field
     - full
     - layout
     - formal
   * - tag
     - 22:0
     - 24:0
     - 30:0
   * - dirty
     - 23
     - 25
     - 31
   * - valid
     - 24
     - 26
     - 32
   * - Hamming check bits
     - 30:25
     - 32:27
     - 38:33
   * - overall parity
     - 31
     - 33
     - 39

A line is stored as eight 64-bit words, word i holding bytes 8i to 8i + 7
(PA[5:3] = i), so beat 0 holds words 0 to 3. Each word is a (72,64) SECDED
codeword with the data in bits 63:0, seven Hamming bits in 70:64 and the
overall parity in bit 71, built by the same rule. Its syndrome is 8 bits, bit 7
for the overall parity and bits 6:0 for the Hamming bits.

Outcomes in the slice
~~~~~~~~~~~~~~~~~~~~~

Every op looks the slice up at its lookup, in pipeline order, beside the
filter. "Hit" means that the op's line is held at that lookup. The table gives
what the cores, the bypass port and the memory port see. Responses, snoops and
filter changes follow the outcome table above in every row, and RelComp goes
out as before.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Op
     - LLC hit
     - LLC miss
   * - ReadShared, ReadUnique or CleanUnique with data, no owner to snoop
       (filter miss, not owned, or owner skipped)
     - No AR. The response carries the held line.
     - AR at the lookup, as before, and the response carries the R data. The
       line is allocated and filled with that data unless no way can be
       allocated (see `LLC allocation`_). No AW.
   * - Request that snoops an owner
     - The owner's data goes to the requester as before. Dirty data is kept
       in the slice and no AW is made. When the owner gives no data, there is
       no AR and the response carries the held line.
     - Dirty data is written to memory (AW and W) and an answer without data
       is followed by an AR, as before. Nothing is allocated.
   * - CleanUnique granted CompE
     - Nothing
     - Nothing
   * - WriteBack
     - The data is kept in the slice. No AW.
     - The line is allocated and its data kept, with no AW. When a request,
       bypass piece or BI of the line is active at the release's lookup, or
       no way can be allocated, the data is written to memory (AW and W) as
       before. Whether a bypass write piece that missed counts as active
       until its B is left free, since the final memory value is free in
       either case (`Bypass port`_).
   * - Evict
     - Nothing
     - Nothing
   * - BI, of a victim or of a sweep
     - Dirty data is kept in the slice. No AW.
     - Dirty data is written to memory as before.
   * - Bypass read piece
     - No AR. The R beats carry the held line.
     - AR, and the R beats carry the R data. Nothing is allocated.
   * - Bypass write piece, partial (not all 64 bytes strobed)
     - The strobed bytes are merged into the held line. No AW. The piece's B
       is sent once its data is in the slice.
     - AW and W with the piece's strobes, as before. Nothing is allocated.
   * - Bypass write piece, full (all 64 bytes strobed)
     - The held line is replaced. No AW. The piece's B is sent once its data
       is in the slice.
     - AW and W with all strobes set, as before. Nothing is allocated.
   * - LLC maintenance pass, line in range
     - A clean writes a dirty line to memory (AW and W) and keeps it, clean.
       A clean-invalidate writes a dirty line and removes it, and removes a
       clean line with no AW.
     - Nothing

Apart from data errors, whether an op hits changes neither the response nor
the data at any port, only which AR and AW transfers appear. The data of a
hit is the data of the last write to the line that was looked up before it,
from a WriteBack, a dirty snoop answer, a bypass write or a fill. A miss of a
line that was evicted dirty reads memory only after the B of the victim's
write, so it returns the same data.

Memory writes therefore no longer match WriteBacks and dirty answers one to
one. A WriteBack can reach memory never, once, or inside a later victim
write, and a line that was never changed can be written back with its own
data. The testbench checks the data of each write and the memory contents
under `Memory contents`_, not the number of writes. A test that compares
memory at its end first runs an LLC clean over the lines that it used. Lines
that lost coherence through a logged violation are outside these rules, as
under `Outcome table`_.

LLC allocation
~~~~~~~~~~~~~~

A request read that misses, and a WriteBack that misses with no active entry
of its line, allocate a way. The way is an invalid one that is not pinned
when the set has any, and otherwise the pLRU choice among the ways that are
not pinned. An invalid way can still be pinned when an uncorrected tag error
dropped it while an op depended on it, and it is skipped until the pin ends.
Which valid way is chosen is free. No way is allocated when:

- every way of the set is pinned,
- RWZ_LLC_CTRL.ALLOC_DIS is set,
- the victim is dirty and the writeback buffer has no free slot.

The request then reads memory and its data goes only to the requester, and
the WriteBack goes to memory. A dirty victim is written to memory, one AW and
W of the victim's line with all strobes set, after the allocating lookup. A
clean victim leaves with no write.

Allocation disabled stops new allocations only. Held lines still hit, take
writes and stay dirty until an LLC clean writes them or a clean-invalidate
removes them.

A way is pinned while an op that depends on it is in flight, and a pinned way
is never a victim and never changed by a maintenance pass. At the ports this
means that a held line is not evicted while:

- the request whose miss allocated it has not completed (its fill is pending),
- a request that snooped an owner of it is active,
- a BI of it is active,
- a bypass write piece that hit it has not completed.

A BI pins its line's way in the lookup that makes it, before that lookup
allocates. A request whose filter victim is held in the slice therefore never
takes the victim's way for its own line, and allocates nothing when every
other way is pinned.

A release of the line itself still writes a pinned way. Because the victim
choice is free, a line held before another allocation in its set may or may
not be held after it. A line is certain to be held while no allocation,
clean-invalidate or tag error has touched its set since it entered the slice.
The way last hit or allocated by a request, WriteBack or bypass piece is never
chosen as a victim while another way can be.

Where requests meet in the slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice applies the ops of one line in the order of their lookups, and the
hazard CAM already orders every request and bypass piece of a line. The
memory port keeps its rule that accesses to one line leave in the order they
reach the memory master and wait for the B of an earlier write of the line. A
dirty victim takes its place in that order at the lookup that chooses it, and
a WriteBack at its release's lookup, not when its data arrives.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Meeting
     - Outcome
     - Order
   * - A miss fills line X into a set while another miss of the set evicts
       a line
     - The way being filled is pinned, so the second miss never takes it. A
       request for X waits for the filling request and then hits, getting
       the filled data. The AR of X and the AW of the other victim are for
       different lines and their order is free.
     - fixed, AR and AW order free
   * - A miss evicts dirty line Z, then an access of Z
     - Z's write leaves after the allocating lookup. An access of Z looked up
       after it misses, and its AR or AW waits for the B of Z's write, so it
       reads the evicted data. An access looked up before it hits and is
       served first, and a hit read returns the line even when the way is
       evicted right behind it.
     - fixed by lookup order
   * - WriteBack of the owner crossing a request's snoop, LLC hit
     - The request pinned the way and marked it dirty. In every order of the
       table under `A release crossing a snoop`_, the WriteBack's data is
       written into the way, the requester's read after an answer without
       data comes after that write, and the requester gets the WriteBack's
       data. No AR and no AW appear.
     - fixed
   * - WriteBack of the owner crossing a request's snoop, LLC miss
     - The request allocated nothing. The release finds the request active,
       so the WriteBack is written to memory once, and the request's AR
       comes after the B of that write. The requester gets the WriteBack's
       data, and the line is not allocated.
     - fixed
   * - WriteBack of the owner looked up before the request
     - The WriteBack is kept in the slice (hit or allocated), the request
       does not snoop the owner and hits, getting the WriteBack's data.
     - fixed
   * - WriteBack of a holder crossing a BI of its line
     - On a hit the BI pinned the way and marked it dirty, and the
       WriteBack's data is written into the way in either order of its
       RelComp and the BI's SnpInvalid. On a miss the release finds the BI
       active, so the WriteBack is written to memory once and nothing is
       allocated. A later read of the line gets the WriteBack's data.
     - fixed
   * - Bypass partial write of line X and an eviction of X
     - Looked up first, the piece pins X's way until it completes, so a later
       eviction writes the merged line. Evicted first, X's old line is
       written, the piece misses and its strobed write follows the B of that
       write. Either way the line ends as the old line with the piece's
       bytes.
     - lookup order free, data fixed
   * - Z dirty in the slice, core A holds a newer Z in M. A's WriteBack data
       waits in the node while a miss evicts Z, and B's ReadShared of Z then
       snoops A
     - The victim write of Z joins Z's order at the evicting lookup and A's
       WriteBack only at its release's lookup, behind it. Until that lookup
       the filter lists A, so B snoops A and waits for the release. B misses
       the slice, so A's WriteBack goes to memory after the old Z, and B's
       AR follows both. Memory ends with A's data, which B receives. When A's
       release is looked up before the eviction, A's data is kept in the
       slice and the victim write carries it.
     - order free, data fixed
   * - LLC maintenance pass and a pinned way in range
     - The pass leaves the way alone and revisits the set until the pin
       ends (see `LLC maintenance`_).
     - fixed
   * - Bypass access and a WriteBack of one line
     - A WriteBack counts as reaching the node for the bypass order at its
       release's lookup, not when its data is taken. A bypass access looked
       up before the release is ordered ahead of it, and the final value
       stays free as under `Bypass port`_.
     - free

Memory contents
~~~~~~~~~~~~~~~

With the slice, memory is certain to hold the last data written to a line
only after an LLC clean or clean-invalidate (MAINT with TARGET = LLC) over a
range that holds the line has set CMD_DONE. Until then memory may hold any
value that the line had earlier, because a dirty line can stay in the slice
indefinitely.

Data reaches the node for this rule at a WriteBack's RelComp, at the last
transfer of a dirty snoop answer and at a bypass write's B. At the CMD_DONE
of an LLC MAINT over a range, memory holds for each line of the range the
last data that reached the node for it before the command write, provided
that no WriteBack, dirty answer or bypass write of the line reached the node
from the command write on. A line written after the command write may hold
either value. A line that a core holds in M is not in the node, so firmware that
needs memory up to date runs a filter clean of the range first and an LLC
clean after it.

A filter MAINT, a WINDOW and a MOVE work on the filter alone. Their BIs keep
dirty data in the slice whenever the line is held there, as the outcome table
above says, so they leave memory stale for those lines and leave the slice's
contents otherwise unchanged. The bypass port reads through the slice, so a
window goes live without an LLC clean. Only agents that reach memory without
the node need one.

LLC maintenance
~~~~~~~~~~~~~~~

MAINT takes a target in RWZ_RCFG_CMD.TARGET: 0 for the filter, which runs as
under `Maintenance`_, and 1 for the slice. An LLC MAINT takes its range from
RWZ_MAINT_BASE and RWZ_MAINT_LIMIT and only a range scope. One with SCOPE not
0 is refused and logged as a refused command (class 7). It runs in the
background with no holds, snoops no core and leaves the filter alone.

- Clean writes each dirty line of the range to memory and keeps it, clean.
- Clean-invalidate writes each dirty line of the range to memory and removes
  it, and removes each clean line of the range with no write.

The sweep walker passes every set of both banks at least once, at most one
set per two cycles per bank, so an LLC MAINT also takes at least 2,048 cycles
in the full build. A pass that is due also waits for room in its sub-array's
LLC data pool, so the lag limit of `Sweep rate`_ holds for a filter MAINT
only. An LLC MAINT makes no BI, so its revisits never wait for room for a
sweep BI. A pass writes at most one dirty line. It revisits the set
when more lines of the range remain to be written, when the writeback buffer
has no free slot, and when it finds a pinned way in the range that it must
handle: dirty for clean, dirty or clean for clean-invalidate. Every pin ends
when the op behind it completes, so the revisits are bounded.

CMD_DONE of an LLC MAINT is set once every set has been passed with nothing
left and every write of the sweep has its B, together with every write of a
range line that was already on its way to memory when the walk ended. The
memory rule of `Memory contents`_ then holds. No AW of the sweep leaves after
CMD_DONE.

A line of the range held at the command write, and not written from then on,
is handled. A line allocated after the command write may or may not be,
depending on whether its set was already passed.

LLC errors
~~~~~~~~~~

Every lookup whose result stands (it does not park) checks all 8 tag
codewords of its set: requests, bypass pieces, releases and sweep passes.
Every read of a line from the data arrays checks its 8 words: hit reads for a
request or bypass read, merges, victim reads and maintenance reads. The slice
logs four error classes, 8 to 11.

.. list-table::
   :header-rows: 1
   :widths: 5 18 47 30

   * - Class
     - Name
     - Action
     - Captured fields
   * - 8
     - LLC tag corrected
     - Corrected and scrubbed by the lookup's write
     - bank, way, syndrome, line with the corrected tag
   * - 9
     - LLC tag uncorrected
     - Way dropped (treated as invalid and written invalid). A dirty line's
       data is lost and memory keeps its older value. The line misses from
       then on.
     - bank, way, syndrome, set and bank bits of the line (tag bits
       undefined)
   * - 10
     - LLC data corrected
     - The corrected line is used. A hit read that finds no uncorrectable
       word writes the corrected line back (a scrub), unless a write of that
       way queued right behind the read replaces the line first. A merge
       stores the corrected words with its own write. A victim read and a
       maintenance read (clean or clean-invalidate) never scrub. An LLC
       clean writes the corrected line to memory and leaves the line in the
       slice with its stored error, which the next hit read corrects, counts
       again and scrubs.
     - bank, way, word, syndrome, line
   * - 11
     - LLC data uncorrected
     - The requester gets the line with ``err`` set on both transfers, as
       for a memory read error, and a bypass read gets SLVERR on every beat
       of the piece. The line stays as it is, so each later read flags it
       again, until a full write replaces it or it leaves.
     - bank, way, word, syndrome, line

A lookup that reads several bad tag ways counts each of them, and its report
of a class carries the fields of the lowest bad way. A data read reports one
event whatever the number of bad words. When any word is uncorrectable it is
class 11 with the fields of the lowest uncorrectable word, and words
corrected in the same read are not counted. Otherwise it is class 10 with the
fields of the lowest corrected word.

These cases follow from the rules above:

- A fill from an R that is not OKAY gives the requester ``err`` and logs a
  memory read error (class 4) as before. The line is allocated with check bits
  that are uncorrectable in every word, so every later read of the line from
  the slice, for any core or the bypass port, flags the error and counts as
  class 11. As a clean victim it leaves with no write.
- A dirty victim, or a line that an LLC clean writes, with a corrected error
  is written to memory corrected and counts class 10.
- A dirty victim, or a line that an LLC clean writes, with an uncorrectable
  word is still written to memory as one full line with all strobes set and
  an OKAY outcome expected. Correct and corrected words carry their data and
  the uncorrectable words are undefined. Class 11 is counted and captured
  with the victim's line, way, lowest bad word and syndrome, and raises the
  interrupt. We write the line rather than drop it because the AXI port
  carries no poison, so either choice loses the bad words, and a full write
  keeps every other word up to date.
- A bypass partial write that merges into a line reports only the bad words
  that it does not strobe in full. When one of them is uncorrectable it
  counts class 11 and answers SLVERR on its B. Words that the piece strobes
  in full take the new data with good check bits, and the others keep their
  uncorrectable check bits.
- A memory write error on a victim or clean write is logged as class 5 with
  the line, as before.

The LLC classes are counted in RWZ_CNT[8] to RWZ_CNT[11] and raise their
interrupt bits. They are captured in RWZ_LLC_ERR_INFO, RWZ_LLC_ERR_ADDR_LO and
RWZ_LLC_ERR_ADDR_HI, which work as RWZ_ERR_INFO and its address registers but
only for classes 8 to 11, so an LLC event never hides a filter or port error
in RWZ_ERR_INFO. When several LLC events arrive in one cycle, the capture
takes class 9, then 11, then 8, then 10, and bank 0 ahead of bank 1. The
firmware driver's status call also reads these three registers, after the
others.

A tag error found by a lookup shows in the registers from the second cycle
after the lookup, as a filter tag error does. A data error shows no later than
the second cycle after the first port transfer that carries the line read or
follows from it: the first RSP transfer or bypass R beat of the data, the
first W beat of a victim or clean write, or the B of a merged bypass write.
A scrub is not visible at the ports.

ECC injection reaches the slice through its own registers. With
RWZ_LLC_INJ_CTRL.ARRAY = 0 the mask flips bits of the tag codeword that the
next allocation of the chosen bank writes, by a request or a WriteBack. As in
the filter, a same-set op within three pipeline cycles that rewrites that way
writes the codeword without the flip, and both outcomes are allowed. With
ARRAY = 1 the mask flips bits of word WORD in the next write to the chosen
bank's data arrays, whichever op makes it, scrubs and merges included. When
a line of an even set and one of an odd set are written in the same cycle,
the even set's write takes the flip. One flipped bit gives a
corrected error and two an uncorrected one when the codeword is next read.
ARM clears itself when the flip is applied.

LLC registers
~~~~~~~~~~~~~

The slice's registers are listed under `Register map`_, at offsets 0x080 to
0x0CC, with their fields. The slice also adds TARGET to RWZ_RCFG_CMD, interrupt
bits 9 to 12 for classes 8 to 11 (their reset enables give RWZ_IRQ_ENABLE
0x00001502), and LLC_WAYS to RWZ_BUILD. RWZ_ID reads release 1.1 (MINOR 1).

RWZ_LLC_ERR_INFO, RWZ_LLC_ERR_ADDR_LO and RWZ_LLC_ERR_ADDR_HI capture classes 8
to 11 as RWZ_ERR_INFO and its address registers capture the others, with the
capture order given under `LLC errors`_. The set of a captured error is given
by the set index bits of its line address (PA[16:7] in the full build), and
fields that a class does not use read zero. RWZ_LLC_ERR_INFO reads zero while
VALID is clear.

A hit or a miss is counted for each lookup that stands of a request that
needs data, a WriteBack and a bypass piece. Evicts, CleanUnique granted CompE,
BIs and sweep passes are not counted, so the hits and misses of a bank add up
to those lookups. A dirty eviction is counted for each dirty victim of an
allocation, which is one AW of the victim's line. Writes of an LLC MAINT are
not counted. The two lanes of a bank can each count an event in one cycle.
An event shows in its counter from the second cycle after the lookup, and a
write to a counter in the cycle of an event clears it and then counts the
event, as for RWZ_CNT.

RWZ_LLC_CTRL.ALLOC_DIS applies to every request whose REQ transfer comes two or
more cycles after the access cycle of the write, as RWZ_MODE does. An earlier
request, and a release or bypass piece in flight at the write, may be looked
up under either value. The register is not locked while a command runs.

The injection mask holds one 72-bit codeword. With ARRAY = 0 its low bits
flip the tag codeword as laid out under `Codewords`_, and mask bits above the
tag codeword's width are ignored. With ARRAY = 1 bits 63:0 flip the data bits
of word WORD and bits 71:64 its check bits. ARM stays set until the armed
array of the chosen bank applies the flip, and a write of RWZ_LLC_INJ_CTRL
replaces ARM, BANK, ARRAY and WORD, also in the cycle in which an armed flip is
applied. The filter's RWZ_ECC_INJ_CTRL is independent of it.

Performance targets
~~~~~~~~~~~~~~~~~~~

The slice has these targets, each measured by a test of the test plan.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Target
   * - Unloaded ReadShared or ReadUnique that hits the slice with no snoop,
       REQ transfer to the first RSP transfer, RSP ready high
     - 12 cycles or fewer
   * - Random ReadShared and ReadUnique from 16 cores on a footprint that the
       slice holds, DataE and DataS responses per cycle per bank served
       without an AR
     - 0.6 or more
   * - Random ReadShared and ReadUnique from 16 cores against 80-cycle
       memory on a footprint far larger than the slice, AR lines per cycle
       per bank
     - 0.45 or more, as without the slice
   * - Unloaded read that misses the filter and the slice, REQ transfer to
       ARVALID
     - 5 cycles or fewer, as without the slice

LLC reset
~~~~~~~~~

The slice is reset with the node and has no port of its own, so no port
accepts a transfer while it is in reset, as under `Reset`_. Its contents are
lost, dirty lines included, and memory keeps whatever older value each line
had. A test that resets in mid-traffic therefore accepts for each line any
value that it had before the reset.

The init walk writes every LLC tag invalid in the same rows and cycles as the
filter entries, so it takes no longer and the ports become ready at the edges
given under `Reset`_. The data arrays are never read before they are written,
because a way is read only while it is valid and every allocation writes its
way before any read of it. A request accepted in the first cycle after the
walk misses the slice and is served as on an idle node.

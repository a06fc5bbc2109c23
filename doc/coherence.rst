Flagler-LSU coherence protocol
==============================

Flagler-LSU keeps its L1 data cache coherent with the cluster's shared L2
through a directory-based MESI protocol. The L2 holds a directory entry for
every line that an L1 may cache and serializes the transactions on each line.
The L1 asks for lines on the request channel, receives data and grants on the
response channel, and answers the L2's snoops on the snoop response channel.
Lines are 64 bytes and move in two 256-bit beats. Beat 0 carries bytes 0 to 31
of the line and beat 1 bytes 32 to 63.

This document is written for you as the designer of an L2 or of an L2 model
that connects to the block. The ports are listed in the interface
specification. The opcodes are those of the package ``flg_pkg``.

Channels
--------

Every channel is a valid/ready channel. A transfer happens in a cycle in which
valid and ready are both high, and the sender keeps the payload stable while
valid is high and ready is low. A message of two beats is sent as two
transfers, beat 0 first, and no other message is sent on that channel between
them. Idle cycles between the two beats are allowed. A message of one beat is
sent as beat 0.

.. list-table::
   :header-rows: 1

   * - Channel
     - Direction
     - Ports
     - Who must accept
   * - Request
     - L1 to L2
     - ``creq_*``
     - The L2 may stall it for any time
   * - Response
     - L2 to L1
     - ``cresp_*``
     - The L1 keeps ``cresp_ready`` high except while its fill buffer is full
   * - Snoop
     - L2 to L1
     - ``snp_*``
     - The L1 may hold ``snp_ready`` low only for a bounded time
   * - Snoop response
     - L1 to L2
     - ``srsp_*``
     - The L2 must always accept it (``srsp_ready`` may drop only for a bounded time)

Because the L1 always makes progress on responses and snoops, and the L2 always
accepts snoop responses, a stalled request channel can never deadlock the
protocol.

Requests
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``creq_opcode``
     - Code
     - ``creq_id``
     - ``creq_addr``
     - Beats
     - Meaning
   * - ``REQ_GET_S``
     - 0
     - MSHR, 0 to 15
     - Line address
     - 1, no data
     - Read a line. The L2 grants S or E
   * - ``REQ_GET_M``
     - 1
     - MSHR, 0 to 15
     - Line address
     - 1, no data
     - Obtain a line in M, either as a miss or as an upgrade from S
   * - ``REQ_PUT_M``
     - 2
     - Writeback entry, 16 to 23
     - Line address
     - 2, data in ``creq_data``
     - Write back a dirty victim
   * - ``REQ_UNCACHED_READ``
     - 3
     - 24
     - Byte address
     - 1, no data
     - Read the bytes selected by ``creq_mask``
   * - ``REQ_UNCACHED_WRITE``
     - 4
     - 24
     - Byte address
     - 1, data in ``creq_data``
     - Write the bytes selected by ``creq_mask``

A line address has bits 5:0 clear. An uncached access lies within one aligned
32-byte block, and ``creq_data`` and ``creq_mask`` place its bytes at their
positions in that block (byte ``addr[4:0]`` is lane ``addr[4:0]``). The beat
field has a meaning only on a PutM. Up to 16 Gets, 8 PutMs and one uncached
access can be outstanding from one L1.

An id is in use from its request until its response, and for a Get until its
grant acknowledgement has been transferred on the snoop response channel. The
L1 never sends a request with an id that is in use. Note that the request and
snoop response channels are independent, so an MSHR that is freed before its
acknowledgement has been accepted could send a new Get that overtakes it.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``cresp_opcode``
     - Code
     - Beats
     - Answers
     - Meaning
   * - ``RESP_DATA_S``
     - 0
     - 2
     - GetS
     - Line data, granted in S
   * - ``RESP_DATA_E``
     - 1
     - 2
     - GetS
     - Line data, granted in E (no other L1 holds the line)
   * - ``RESP_DATA_M``
     - 2
     - 2
     - GetM
     - Line data, granted in M
   * - ``RESP_UPGRADE``
     - 3
     - 1
     - GetM
     - Grant of M without data, for an L1 that still holds the line in S
   * - ``RESP_PUT_ACK``
     - 4
     - 1
     - PutM
     - The writeback is complete and the writeback entry can be freed
   * - ``RESP_UNCACHED_DATA``
     - 5
     - 1
     - Uncached read
     - The aligned 32-byte block that contains the address
   * - ``RESP_UNCACHED_ACK``
     - 6
     - 1
     - Uncached write
     - The write is complete

``cresp_id`` echoes the id of the request. ``cresp_error`` is set on every beat
of a response to a request that failed (see Errors). Responses to different
requests can come in any order.

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``snp_opcode``
     - Code
     - L1 line state after
     - Meaning
   * - ``SNOOP_INVALIDATE``
     - 0
     - I
     - Give up the line
   * - ``SNOOP_DOWNGRADE``
     - 1
     - S, or I if absent
     - Give up ownership and keep a shared copy

``snp_addr`` is a line address.

.. list-table::
   :header-rows: 1

   * - ``srsp_opcode``
     - Code
     - Beats
     - Sent for
   * - ``SRESP_ACK``
     - 0
     - 1
     - A snoop to a line held in I, S or E, or absent
   * - ``SRESP_ACK_DATA``
     - 1
     - 2
     - A snoop to a line held in M, or found in a writeback entry
   * - ``SRESP_GRANT_ACK``
     - 2
     - 1
     - The grant acknowledgement of MSHR ``srsp_id``

``srsp_addr`` carries the line address of a snoop response and
``srsp_id`` the MSHR of a grant acknowledgement. Each field has no meaning on
the other kind of message. The L1 processes snoops in order and answers them in the
order received, so the L2 matches each snoop response with its oldest
unanswered snoop to that L1.

Normal operation
----------------

Reads and ownership
~~~~~~~~~~~~~~~~~~~

A load miss sends ``REQ_GET_S``. A store-buffer entry or an atomic that needs a
line held in S or absent sends ``REQ_GET_M``. The L2 serializes each line. If
another L1 owns the line, a GetS sends it a downgrade and a GetM an
invalidation. A GetM also invalidates every other sharer. Once every snoop is
answered, with the line written to memory when an answer carries data, the L2
sends the grant. A GetS is granted in E when no other L1 holds the line and in
S otherwise. A GetM is granted in M.

MSHR allocation
~~~~~~~~~~~~~~~

Loads and the store buffer share every MSHR, and none is kept for either. A
load that misses takes a free MSHR, so loads may hold all of them, and the
store buffer may have a GetM in flight for every line it waits on. While the
store buffer (or an atomic) asks for an MSHR, it goes ahead of the loads that
miss in the same cycle, so the next MSHR to free is its own. Only a load already
accepted for the direct hand-over, which took a free MSHR before the store
buffer asked, goes first.

The rule cannot deadlock, because an MSHR that serves a load finishes on the
L2's answer alone. It waits for a victim way, which fills, merges and store
writes release within their bounds, for a writeback entry or a Put
acknowledgement, which the L2 sends, and for its data. It holds the grant
acknowledgement for at most 64 cycles. Every busy MSHR therefore frees within a
bound that does not depend on the store buffer, and a waiting GetM gets the
first one that does.

A GetM is not taken while a busy MSHR holds its line, so no second Get is sent
for a line. A store-buffer entry whose tag probe finds the line absent after
the fill's last beat but before its install therefore sends its GetM only once
that MSHR has freed. The GetM's own MSHR probes first. If the line was
installed in E or M in the meantime, the MSHR gives it to the store buffer
without a request, and if it was installed in S, the MSHR sends the upgrade.

The grant acknowledgement
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every grant (``RESP_DATA_S``, ``RESP_DATA_E``, ``RESP_DATA_M`` or
``RESP_UPGRADE``) is answered with exactly one ``SRESP_GRANT_ACK`` that names
the MSHR. The L2 must send no snoop for the line to that L1 between the grant
and its acknowledgement. This window lets the oldest operation use the line
before a competing L1 takes it away, so that it completes under contention.

The L1 holds back the acknowledgement only while one of these waits for the
line:

- the ROB-oldest load, LR, SC or AMO, or
- the store-buffer entry whose GetM the MSHR carries, when that entry could
  drain in the cycle before the GetM was taken (the first entry for its line in
  the oldest fence epoch).

An LR, SC or AMO counts only once the store buffer is empty, and an LR or AMO
only for a grant of E or M, because neither can use the line before that. A
store-buffer entry is judged once, when its GetM is taken, and only for that
GetM. A load's GetS granted in E is not held for an entry that waits for the
line, and an entry that may drain only after its GetM was taken holds nothing
(interface specification, Miss and drain bounds). Otherwise two harts that
each have a store waiting in the
store buffer and then an LR to the line of the other hart's store could each
hold the line that the other needs.

The L1 releases the acknowledgement once that operation has used the line, and
at the latest 64 cycles after the fill is written (for an upgrade grant, after
the grant). Every other grant is acknowledged as soon as the fill is written.
This includes a grant whose waiting loads were all flushed and a grant with an
error. A released acknowledgement then waits only for the snoop response
channel. Until the acknowledgement is sent, the line is kept out of victim
selection. Every grant must be acknowledged within 128 cycles of its last beat,
the limit that the L2 model checks (``grant_ack_limit``), so the fill must be
written promptly as well. A cycle in which the L2 holds ``srsp_ready`` low while
a snoop response waits is not counted, because only the L2 can end it.

Fill writes
~~~~~~~~~~~

The fill buffer offers one fill beat at a time to the L1 data banks, and the
MSHRs take turns in round-robin order. A beat needs the four banks of its half
of the line for one cycle, and the second beat of a line follows the first
directly when it has arrived. A fill beat normally gives way to the load pipes.
The fill port counts the cycles in which its offered beat is not written, from
the cycle it last stood empty, and after 8 such cycles it turns urgent. It
stays urgent until it has no beat to offer. While it is urgent, its beats go
ahead of the load pipes and no merge read is taken, except an urgent merge read
of the line that an atomic holds. From the first cycle in
which an urgent beat is not written until the port empties, no new load is
granted a data bank either, so that no merge write or re-read after a way
mispredict can take the banks of a queued beat two cycles later.

A merge read of a held line is taken while the port is urgent when the urgent
beat does not need its bank. An atomic writes its result in a later cycle of its
own, so its merge read costs the port nothing and waits only for the beats that
need its bank. A store-buffer merge read of a held line writes in the slot
reserved two cycles later, which can cost the port one cycle. Once such a slot
has been written in an urgent spell, no merge read is taken until the port
empties.

With these rules the fill port loses at most 4 cycles while it is urgent,
however many beats are queued, so it loses at most 12 cycles in one busy spell
and every fill beat is written at most 12 cycles after it is offered. Snoop
data reads are left out of these figures. Each snoop read beat that takes a
bank of a waiting fill beat adds one cycle. The snoop unit handles one snoop at
a time and reads the two beats of a line in consecutive cycles at the earliest,
so the first read beat of a snoop comes at least 10 cycles after the first read
beat of the snoop before it. A snoop that reads no data takes at least 4 cycles
from its tag probe to the next snoop's, and a snoop that finds its line locked
probes again every second cycle.

The L1 write gate keeps a lane write off a set pair in the answer cycle of a
snoop's tag probe of that pair, and off a line in the cycle of a state write
that takes the line out of E or M. It keeps a merge read off the pair in the
answer cycle and in the cycle after, in which the snoop writes the line state.
A probe answer gives the line state after the writes of the probe's own cycle,
so a write taken in that cycle is answered as M. A merge write in its reserved
slot is never held off, and neither is a write or merge read of the line that
an atomic holds, because a probe answer reports both lines as locked and the
snoop probes again. With the spacing above, a lane write to a set pair is held
off in at most every second cycle.

A grant's last beat therefore reaches its data banks within 2M + 14 cycles,
where M is the number of MSHRs: a cycle to raise the MSHR's fill request, a
cycle to load the offer, at most 2(M - 1) beats of the other MSHRs, the two
beats of its own and the 12 lost cycles. With the 64 cycles to the release of
the acknowledgement, the sum stays under the 128-cycle limit at every MSHR
count, and the rest is left for the snoop response channel.

.. list-table:: Grant acknowledgement budget without snoops
   :header-rows: 1

   * - MSHRs
     - Last beat to fill written
     - Fill written to release
     - Sum
     - Left for the channel
   * - 4
     - 22
     - 64
     - 86
     - 42
   * - 8
     - 30
     - 64
     - 94
     - 34
   * - 12
     - 38
     - 64
     - 102
     - 26
   * - 16
     - 46
     - 64
     - 110
     - 18

Snoops lengthen the first column by their read beats. At 16 MSHRs at most 12
snoop read beats fit into the 58 cycles that result, so the sum with snoops
stays at or under 122 cycles.

Writebacks
~~~~~~~~~~

A clean victim (S or E) is dropped without a message, so the directory can
record an L1 as a holder of a line that it no longer has. A dirty victim moves
to one of the 8 writeback entries, which sends ``REQ_PUT_M`` with the line and
is freed by ``RESP_PUT_ACK``. While a PutM for a line is pending, the L1 sends
no Get for that line. It sends the Get after the Put acknowledgement.

Uncached accesses
~~~~~~~~~~~~~~~~~

Uncached reads and writes bypass the directory and go straight to memory or
the device. They are used for non-cacheable memory and non-idempotent I/O. An
L1 has at most one outstanding, so its uncached accesses reach the L2 one at a
time and in program order, each write after the acknowledgement of the one
before. The L2 must perform each one exactly once. ``creq_addr`` names the first
byte, and ``creq_mask`` has that byte and the following bytes of the access
set. Every uncached address lies in a non-cacheable or I/O region of the PMA
map, and no Get or PutM names a line outside cacheable memory.

Directory
---------

The L2 keeps for each line either one owner or a set of sharers. It cannot
tell E from M, because an L1 writes an E line without a message, so an owner
is treated as possibly dirty.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - I
     - No L1 holds the line
   * - S
     - One or more L1s may hold the line in S
   * - EM
     - One L1 may hold the line in E or M
   * - Snooping
     - A transaction waits for snoop responses
   * - Granted
     - The grant was sent and its acknowledgement has not arrived

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Action
     - Next state
   * - I
     - GetS from A
     - Grant E to A
     - Granted, then EM (A)
   * - I
     - GetM from A
     - Grant M to A
     - Granted, then EM (A)
   * - S
     - GetS from A
     - Grant S to A
     - Granted, then S (sharers and A)
   * - S
     - GetM from A
     - Invalidate every sharer other than A
     - Snooping, then Granted, then EM (A)
   * - EM (B)
     - GetS from A
     - Downgrade B. Write memory if B answers with data
     - Snooping, then Granted, then S (A and B)
   * - EM (B)
     - GetM from A
     - Invalidate B. Write memory if B answers with data
     - Snooping, then Granted, then EM (A)
   * - EM (A)
     - PutM from A
     - Write memory, send the Put acknowledgement
     - I
   * - Any
     - PutM from an L1 that is not the owner
     - Send the Put acknowledgement and discard the data (see Races)
     - Unchanged
   * - S or EM
     - Get from A that the directory records as a holder
     - Remove A first (A dropped a clean copy), then as above
     - As above
   * - Snooping
     - Last snoop response
     - Send the grant
     - Granted
   * - Granted
     - Grant acknowledgement
     - Accept the next transaction for the line
     - S or EM
   * - Snooping or Granted
     - Any request for the line
     - Wait
     - Unchanged

Another agent of the cluster (another core, a DMA engine) can take a line from
the block at any time outside the Granted state, with the same invalidations
and downgrades.

Races and special cases
-----------------------

Dropped clean copies
~~~~~~~~~~~~~~~~~~~~

A Get from an L1 that the directory records as the owner or a sharer means that
the L1 dropped a clean copy. The L2 removes that L1 from the entry and serves
the Get as if it held nothing. This is also why a GetM from a recorded sharer
is answered with ``RESP_DATA_M`` and full data: the L2 cannot tell an upgrade
from a GetM sent after the S copy was dropped. ``RESP_UPGRADE`` is therefore
sent only by an L2 that knows the line is still present. The testbench L2 model
sends it only under its ``upgrade_percent`` knob, with that knowledge given by
the testbench.

Upgrades overtaken by an invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An L1 that holds a line in S and sends GetM can receive an invalidation for the
line before its grant, because another L1's GetM was serialized first. The
upgrade MSHR therefore accepts either ``RESP_UPGRADE`` or full data, and
installs the data when it comes. The upgrade MSHR marks its own way
fill-pending when it is allocated, so the way cannot be chosen as a victim
after the invalidation has made it invalid.

Snoops that meet a writeback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop that finds the line in a writeback entry is answered from it with
``SRESP_ACK_DATA``, and the entry stays until its Put acknowledgement. The L2
has already written that data to memory, so the PutM that arrives afterwards
comes from an L1 that is no longer the owner. You must acknowledge it and
discard its data, because by then a new owner can hold newer data that a later
PutM has already written to memory. A PutM is legal only from the recorded
owner, or from an L1 that gave up ownership to a snoop with data and has sent
no Get for the line since.

The writeback entry answers every snoop with data until the Put
acknowledgement reaches it. After a downgrade the L1 is still recorded as a
sharer, so a later invalidation is answered with data again, and the same
happens when the L2 has already processed the PutM but the acknowledgement is
still on its way. The L2 must accept this data and write memory only with data
from the recorded owner. Data from an L1 that is not the owner is legal when
that L1 has sent a PutM for the line, or answered a snoop with data as the
owner, since its last Get for the line.

Snoops to absent lines
~~~~~~~~~~~~~~~~~~~~~~

A snoop for a line that the L1 does not hold gets ``SRESP_ACK``. This is the
normal answer after a clean line was dropped.

Errors
~~~~~~

``cresp_error`` reports a request that failed, for example an address with no
memory behind it. An error on a Get is sent as ``RESP_DATA_S`` with two beats
and the error set on both. The data has no meaning, the L1 installs nothing and
the loads waiting on the MSHR take an access fault. The way that the MSHR took
for the fill is left invalid. For an upgrade that way is the fill-pending S
way, so the hart keeps no copy that the directory does not record. The grant
acknowledgement
is still sent, as soon as the response is complete. The directory records no
holder for a Get that failed. An error on an uncached read gives the load an
access fault. An error on an uncached write or a PutM is reported on
``evt_store_error``, because the store has already committed.

Reset
~~~~~

The block has one reset, and it discards every line and transaction the L1
holds, dirty lines included. The L2 must drop every transaction with the block
in the same reset: queued requests, responses not yet sent, snoops not yet
answered and grants not yet acknowledged. It must also remove the block from
every directory entry. A snoop that was waiting for the block's answer is
treated as answered without data, and a dirty line that the block held is lost.
In the first cycle after reset the block accepts responses and snoops, and the
L2 can accept its requests.

Model checking
--------------

Two Murphi models of the protocol are checked with rumur (``make model``, which
runs ``models/run_models.sh``). A third model, of two harts with their load
queues, store buffers and L1s, checks the RVWMO litmus outcomes and is
described in the Flagler-LSU memory ordering model. Each model is run
single-threaded at the smallest size at which requests collide and finishes in
under five minutes. The two protocol models check the single-writer,
multiple-reader invariant, the value of every copy and every read, store order
and progress. Progress is a liveness property (from every reachable state, a
state in which every store has drained can be reached), and a state with no
enabled rule is a deadlock. A message that arrives in a state that does not
expect it is an error.

.. list-table::
   :header-rows: 1

   * - Model
     - Contents
     - States
     - Result
     - Time
   * - ``flg_coherence.m``
     - Two L1s, the directory, four channels per L1, two lines
     - 1,237,634
     - No error
     - 55 to 118 s
   * - ``flg_l1_pipeline.m``
     - One L1 with its tables, an L2 and a second agent, two lines in one way
     - 15,354
     - No error
     - under 1 s

The script also runs one variant of a model for each rule that the models
show to be needed. Each variant drops the rule and must produce its
counterexample, so the checks are known to be able to fail.

The message model
~~~~~~~~~~~~~~~~~

Each L1 has one MSHR per line, one writeback entry per line and a store buffer
of two entries in two fence epochs. Hart 0 runs ``sd A; fence w,w; sd B`` and
hart 1 runs ``sd B; fence w,w; sd A``. Every store asks for its line when it
enters the buffer, and a store that has lost its line asks again only when it
may drain. Each hart also issues one load to either line, which can be flushed
while its miss is outstanding. The L2 fails at most one GetS with an error.
Clean lines and dirty lines are evicted at any time outside the held window.
The final values must not be hart 0's store to A and hart 1's store to B, the
outcome that the fences forbid.

Each line is named after the hart that writes it first, and each value after
its place among the stores to its line (first or second). Swapping the two
harts together with their lines then maps the model onto itself, and rumur's
symmetry reduction explores one state of each mirrored pair. The ghost flags
that let a hart answer a snoop with data are cleared as soon as no writeback
or data answer for the line is left, so that stale flags do not split states.

The pipeline model
~~~~~~~~~~~~~~~~~~

The pipeline model contains one L1 with one set of one way, so every fill of
the other line evicts. It keeps the line state, tag, data, line lock and
unacknowledged flag of the way, two MSHRs (the second kept for the store
buffer), one writeback entry and a store buffer with a byte store and a word
store to line A in two epochs. The byte store merges (read, then write) and the
word store writes its lane directly. A load to either line can be flushed. The
L2 serves the L1 and a second agent that asks for lines in S or M, writes a
new value once per line and drops lines at any time.

Each rule is one cycle of one unit, and the pipeline registers between cycles
are explicit: the tag probe is sent in one rule and its result used in a later
one, the merge read and the merge write are separate rules, and a fill is
received and written in separate rules. The units are interleaved rather than
stepped by a common clock, so every relative timing of the units is explored
and no race is ruled out by a cycle count. The model checks that a store is
written only into a line held in M or E, that the line does not change between
a merge read and its write, that every store is applied exactly once and in
program order, and that a fill lands in the way it reserved.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Data beats. A data message is one transfer, and the beat order is checked by
  the L2 model in simulation.
- Uncached accesses, Put errors and reset.
- Alias sets, more than one way per set, tag port and data bank arbitration.
- AMOs. LR, SC, the lock-out window and the load queue's ordering marks are
  in the memory ordering model.
- The 64-cycle bound on a held acknowledgement. A variant in which a held
  acknowledgement can be released at any time (``HOLD_TIMEOUT``) is available,
  but the checked models do without it, so progress never depends on the
  bound. With it, the ``HOLD_ANY_WAITER`` variant does not deadlock, because
  the bound breaks the cycle, at the cost of 64 cycles each time. With loads
  on both harts that combination runs well past five minutes, so it is not
  part of ``make model``.
- ``RESP_UPGRADE``, which the L2 sends only under a testbench knob (see Races
  and special cases).

What the models found
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Rule that prevents it
     - Variant that shows it
   * - Hart 0 holds the acknowledgement of B for its second-epoch store while
       its first-epoch store waits for A, and hart 1 does the same with A. Both
       L2 transactions wait for an acknowledgement and neither hart can drain.
     - Only a store that may drain now holds an acknowledgement
     - ``HOLD_ANY_WAITER``
   * - A store's tag probe finds A in E. The clean line is dropped before the
       probe result is used, the store marks itself owned and its merge reads
       a line that is no longer held.
     - An eviction or snoop clears the owned flag of a matching store and
       also cancels a probe result still in flight for that line
     - ``PROBE_FILTER``
   * - A byte store reads its lane, the line is dropped, and the merge write
       lands in a line that is not held.
     - The merge read locks the line until the merge write. Snoops wait and
       victim selection skips it
     - ``MERGE_LOCK``
   * - A store's GetM for a line held in S leaves the S copy readable. An
       invalidation overtakes the upgrade, a load miss takes the now invalid
       way for the other line, and the upgrade's fill lands in it.
     - An upgrade MSHR marks its own way fill-pending
     - ``UPGRADE_FILL_PENDING``
   * - After a downgrade answered from a writeback entry, the next invalidation
       is answered with data again.
     - The L2 accepts data from a writeback entry and keeps only the owner's
       (see Snoops that meet a writeback)
     - None, the L2 rule is part of the model
   * - The word store waits for the MSHR of its line to free before probing,
       while that MSHR holds the acknowledgement for the oldest store to the
       line, which is this store.
     - A store probe waits only for an MSHR that is still waiting for data, and
       a line whose acknowledgement is held can be probed and written
     - None, the rule is part of the model

At the top level, the ``race_*`` tests reach the overtaken upgrade, the
repeated answer from a writeback entry and a store to a line whose
acknowledgement is held, each a stated number of times, and also an MSHR id
taken again soon after an acknowledgement that waited for ``srsp_ready``.

Decisions
~~~~~~~~~

Where the protocol leaves the behavior open, the models and the L2 model make
these choices:

- The L2 answers every GetM with data, because it cannot tell an upgrade from a
  GetM sent after a clean copy was dropped. The testbench L2 model can send
  ``RESP_UPGRADE`` under a knob (see Testbench L2 model).
- An upgrade MSHR marks its way fill-pending, so the S copy stops serving loads
  until the grant.
- A load that is waiting on a line holds the acknowledgement, because it is the
  ROB-oldest operation in the model. A flushed load releases it at once.
- The L2 serves requests for different lines in any order and requests of one
  L1 for one line in order.

Testbench L2 model
------------------

``dv/models/flg_l2_model.sv`` is a directory-based MESI L2 with memory for the
testbenches. It follows the directory table above, serves any number of
outstanding requests per L1 and keeps one transaction per line. Memory is
sparse, and a line that was never written reads as a pattern of its own
address (``default_line``). The tasks ``backdoor_write_line``,
``backdoor_read_line``, ``backdoor_write_word`` and ``backdoor_read_word`` give
the reference model and the tests direct access.

The ``NUM_HARTS`` parameter sets the number of L1s. Every port of the block's
coherence interface becomes an array with one element per L1, and ``rst`` is a
vector with one reset per L1. A reset drops that L1's queued requests,
responses, snoops and grants, answers its open snoops without data and removes
it from every directory entry.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``latency``
     - 40 (``LATENCY``)
     - Cycles from a request to its first response beat when no snoop is needed
   * - ``creq_stall_percent``
     - 0
     - Chance that ``creq_ready`` is low in a cycle
   * - ``resp_gap_percent``, ``snoop_gap_percent``
     - 0
     - Chance of an idle cycle before a response beat or a snoop
   * - ``agent_per_mille``
     - 0
     - Chance per cycle that another agent reads or writes a line
   * - ``agent_write_percent``
     - 50
     - Share of agent transactions that invalidate and write the line
   * - ``agent_base``, ``agent_lines``
     - 0, 0
     - Lines the agent chooses from
   * - ``agent_target``
     - -1
     - When 0 or more, the agent acts only on lines held by that L1
   * - ``error_base``, ``error_limit``
     - 0, 0
     - Requests to addresses in this range get an error response
   * - ``put_error_percent``
     - 0
     - Chance that a PutM acknowledgement carries an error. Memory is still
       written, so the final memory check holds
   * - ``upgrade_percent``
     - 0
     - Chance that a GetM from a recorded sharer is answered with
       ``RESP_UPGRADE`` and no data, when ``upgrade_held`` says that the L1
       still holds the line
   * - ``agent_put_percent``
     - 0
     - Chance that the agent picks a line whose PutM is pending instead of a
       random line
   * - ``upgrade_held[hart][id]``
     - 0
     - Set by the testbench for each Get id whose L1 still holds its line in S
       (for the block, an MSHR that has marked its S line for an upgrade)
   * - ``get_hold_until[line]``
     - none
     - A Get for the line is not served before this cycle, so its grant comes
       late while Gets for other lines are answered
   * - ``grant_ack_limit``
     - 128
     - Cycles from the last grant beat to the acknowledgement (see The grant
       acknowledgement for the cycles left out)
   * - ``srsp_stalled[hart]``
     - 0
     - Set by a testbench that closes the snoop response channel outside the
       model, in each cycle in which it holds back an offered snoop response,
       so the model leaves that cycle out of the acknowledgement count
   * - ``stall_limit``
     - 256
     - Cycles a response or a snoop may wait for ready

Every agent write is appended to ``agent_log`` with its cycle, line, byte mask
and the new line data, so a reference model can follow memory changes made
outside the block. Every time memory takes a line from its owner, with a
snoop response or a PutM, the line is appended to ``owner_log`` with its cycle
and the owner's number. The order of that log is the L2's serialization of the
line, from which the multi-hart tests rebuild the coherence order of every
location. ``+seed=N`` sets the random seed.

The model takes the block's PMA map as the parameters ``PMA_BASE``,
``PMA_LIMIT`` and ``PMA_CLASS``, with the same defaults. It serves uncached
accesses to both uncached classes from its memory, without side effects, so a
read returns what the last write left. Each uncached access to an I/O region is
a device access. It is appended to ``device_log`` when the model performs it,
with its cycle, hart, direction (``write``), address, byte mask and, for a
write, the data in its 32-byte block, and it is counted in ``device_reads`` or
``device_writes``. A test compares the log with the I/O accesses that its
program commits, which catches a wrong-path, repeated or reordered access.

The checker reports each forbidden message with ``$error`` and counts it in
``protocol_errors``, which every test must read. Run the simulation with
``+verilator+error+limit+N`` to continue past the first one.

.. list-table::
   :header-rows: 1

   * - Check
     - Flagged when
   * - Request ids
     - A Get id outside 0 to 15, a PutM id outside 16 to 23, an uncached id
       other than 24, or an id already in use
   * - Request order
     - A second Get for a line with a Get open, or a Get for a line whose PutM
       is not yet acknowledged
   * - Addresses
     - A Get or PutM address that is not line-aligned
   * - Regions
     - A Get or PutM outside cacheable memory, an uncached access outside
       non-cacheable memory and I/O, or an uncached byte mask whose lowest set
       byte is not the one that the address names
   * - Ownership
     - A PutM from an L1 that is neither the owner nor permitted (see Snoops
       that meet a writeback), or snoop data from an L1 that was not the owner
       and has no writeback permission
   * - Beats
     - A PutM, snoop response or grant acknowledgement that starts with beat 1,
       or a PutM or snoop response that misses beat 1 or carries another message
       between its beats
   * - Snoop responses
     - A response with no snoop outstanding, or for a line other than the
       oldest open snoop
   * - Grant acknowledgements
     - An acknowledgement with no grant, or later than ``grant_ack_limit``
   * - Handshakes
     - A request that changes or drops while stalled, or a response or snoop
       waiting longer than ``stall_limit``

``dv/models/flg_l2_model_tb.sv`` tests the model with two behavioral L1s.
It runs random coherent traffic with backpressure and the agent, a reset of
one L1 under traffic, a streaming phase at the 40-cycle latency, uncached
writes and reads to I/O and non-cacheable memory checked against the device
log, and each forbidden message above once, and checks every fill and the
final memory against a golden copy. With an L1 that has no limits of its own,
the streaming phase keeps 15.2 misses outstanding on average (``make test``,
suite ``l2_model``).

.. code-block:: sh

   verilator --binary --timing -Wno-fatal rtl/flg_pkg.sv \
       dv/models/flg_l2_model.sv dv/models/flg_l2_model_tb.sv \
       --top-module flg_l2_model_tb -Mdir build/l2_model -o l2_model_tb
   build/l2_model/l2_model_tb +seed=1 +verilator+error+limit+100

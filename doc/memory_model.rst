Flagler-LSU memory ordering model
=================================

The block keeps RVWMO order between harts with three mechanisms. Loads execute
out of order and speculatively, and the load queue repairs any order that
another hart could observe. Stores leave the store buffer only into a line held
in M, in fence epochs. LR and SC hold their line with a reservation and a
lock-out window. The rules are given in the Memory ordering and Atomics
sections of the interface specification. The Murphi model
``models/flg_ordering.m`` checks them, except those for AMOs, with two harts
and a directory on the litmus shapes whose outcomes RVWMO forbids. The
coherence messages and the L1 pipeline have models of their own, described in
the Flagler-LSU coherence protocol under Model checking.

This document is written for you as a designer or verifier of the load queue,
the store buffer or the atomics, and for the writer of the multi-hart litmus
tests.

The model
---------

Each hart has a ROB of up to four operations, a load queue entry for each
load, a store buffer of two entries and an L1 with one MSHR and one writeback
entry per line. There are two lines, x and y, each starting at 0. The
directory and the L1s exchange the messages of the Flagler-LSU coherence
protocol, with the grant acknowledgement held for the oldest operation and the
dropped-clean-copy and writeback races of that protocol. Every channel holds at
most one message per line, so messages for different lines can pass each other.

A load reads the L1 in one rule and completes in a later one, so a snoop or an
eviction can come between. Loads issue in any order and at any time before
they commit. Lines are evicted at any time unless held by an MSHR or the
lock-out window. The lock-out window is a counter of ``LOCKOUT`` (2) steps that
counts down in a rule of its own, so it can close at any point relative to the
harts.

.. list-table::
   :header-rows: 1

   * - Shape
     - Hart 0
     - Hart 1
     - Forbidden outcome
   * - MP
     - sd x=1; fence w,w; sd y=1
     - ld y; fence r,r; ld x
     - y = 1 and x = 0
   * - CoRR
     - sd x=1; fence w,w; sd x=2
     - ld y; ld x; ld x
     - the second ld x older in coherence order than the first
   * - SB
     - sd x=1; fence w,r; ld y
     - sd y=1; fence w,r; ld x
     - both loads 0
   * - LR/SC
     - lr x; sc x (x+1), retried until it succeeds
     - the same
     - x other than 2 once both SCs succeed
   * - MP with aq
     - sd x=1; fence w,w; sd y=1
     - lr.aq y; ld x
     - y = 1 and x = 0
   * - CoRR on an own line
     - sd x=2
     - sd x=1; ld y; ld x; ld x
     - the second ld x older in coherence order than the first
   * - MP with FENCE.TSO
     - sd x=1; fence.tso; sd y=1
     - ld y; fence.tso; ld x
     - y = 1 and x = 0

In every shape the model also checks that a line held in M or E by one hart is
invalid in the other (single writer, multiple readers), that every valid copy
and every fill holds the latest value, that an SC that succeeds follows no
other hart's write to its line since its LR, and that an SC executed while its
window is open succeeds. A state with no enabled rule is a deadlock, and from
every reachable state a state in which both harts have finished must be
reachable.

The CoRR readers put a load of y ahead of the loads of x for a reason. When the
first load of x is the oldest in the ROB, the grant acknowledgement is held
until that load has read the line, so no invalidation can come between it and
the younger load, and the load queue is never needed. The load of y keeps the
first load of x from being the oldest, so the flush rule is exercised. A
litmus test of CoRR needs the same older operation.

A load with an older store of its own hart to its line that has not drained
takes that store's value, as forwarding does. It is marked like any other load,
and the CoRR shape on an own line shows that it must be: a load that forwarded
can still return a value older in coherence order than an older load of the
same line.

Results
~~~~~~~

``make model`` runs each shape as its own copy of the model (the ``SHAPE``
constant), single-threaded. The times are those of ``make model`` on a
shared eight-core machine under load, where the whole target takes 3.5 to 5.5
minutes.

.. list-table::
   :header-rows: 1

   * - Shape
     - States
     - Rules fired
     - Time
     - Result
   * - MP
     - 85,711
     - 363,559
     - 4 s
     - No error
   * - CoRR
     - 116,812
     - 540,872
     - 8 s
     - No error
   * - SB
     - 136,634
     - 651,476
     - 8 s
     - No error
   * - LR/SC
     - 535
     - 1,348
     - under 1 s
     - No error
   * - MP with aq
     - 45,497
     - 179,959
     - 2 s
     - No error
   * - CoRR on an own line
     - 65,566
     - 280,723
     - 4 s
     - No error
   * - MP with FENCE.TSO
     - 85,711
     - 363,559
     - 4 s
     - No error

Each variant below drops one rule and must reach the forbidden outcome, so
every check is known to be able to fail. The case in each row is the
counterexample that the model printed.

.. list-table::
   :header-rows: 1

   * - Rule dropped
     - Shape
     - Counterexample
   * - A completing load flushes from the oldest marked younger load to its
       line (``LOAD_ORDER``)
     - CoRR
     - Hart 1's second ld x reads 0 and completes. Hart 0's GetM invalidates
       x in hart 1 and marks it. Hart 0 drains x=1, and hart 1's first ld x
       misses and reads 1. Without the flush, the loads return 1 then 0.
   * - A load between its data read and its completion is marked
       (``PIPE_MARKS``)
     - CoRR
     - As above, but the invalidation arrives after the second ld x has read 0
       and before it completes, so it completes unmarked.
   * - A completing load flushes from the oldest marked younger load to its
       line (``LOAD_ORDER``)
     - CoRR on an own line
     - Hart 1's second ld x forwards 1 from sd x=1 while the store is still in
       the store queue, and completes. The store drains. Hart 0's GetM
       invalidates x in hart 1 and marks the load, and hart 0 drains x=2.
       Hart 1's first ld x misses and reads 2. Without the flush, the loads
       return 2 then 1.
   * - An eviction marks the loads of the line (``EVICTION_MARKS``)
     - CoRR on an own line
     - Hart 1's second ld x forwards 1 and completes. The store drains, and x
       is evicted dirty with a PutM, which removes hart 1 from the directory.
       Hart 0 obtains x with no snoop to hart 1 and drains x=2. Hart 1's first
       ld x misses and reads 2. Without a mark, the loads return 2 then 1.
   * - A fence with R in its successor set flushes from the oldest marked
       younger load (``FENCE_ORDER``)
     - MP
     - Hart 1's ld x reads 0 early and is marked by hart 0's invalidation.
       Hart 0 drains x=1 then y=1, hart 1's ld y reads 1, and the fence
       completes without a flush.
   * - A fence w,w starts an epoch (``FENCE_EPOCHS``)
     - MP
     - Hart 0's GetM for y is granted first and y=1 drains before x=1. Hart 1
       reads y = 1 and then x = 0.
   * - An aq LR flushes from the oldest marked younger load
       (``ACQUIRE_ORDER``)
     - MP with aq
     - Hart 1's ld x reads 0 early and is marked by hart 0's invalidation. The
       LR of y reads 1 and completes without a flush.
   * - A fence w,r waits for an empty store buffer (``FENCE_DRAIN``)
     - SB
     - Both fences complete with the store still in the store buffer, and both
       loads read 0.
   * - Snoops wait for the lock-out window (``LOCKOUT_WAIT``)
     - LR/SC
     - Hart 0's LR obtains x and opens its window. Hart 1's GetM invalidates
       x in hart 0 at once, and hart 0's SC fails inside its window.

A snoop invalidation to a line that is absent from the L1 need not search the
load queue. Any load that read the line was marked when the line was evicted,
and the model passes MP, CoRR and CoRR on an own line with those marks dropped
(``ABSENT_SNOOP_MARKS``). The eviction mark is the one that cannot go, because
a dirty victim's PutM removes the hart from the directory and no invalidation
follows.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The store-address ordering check, because every address is known at
  dispatch, and byte granularity, because a line holds one value.
- AMOs, FENCE.I, I/O accesses and misaligned splits.
- Errors, reset, alias sets, MSHR and writeback limits and bank and tag-port
  arbitration. The coherence models cover errors, the pipeline and the
  message order.
- The in-order processing of snoops. A waiting snoop holds up only its own
  line in the model.
- Progress under real timing. The window counter can close at any step, so the
  model shows that an SC inside its window succeeds and that success is always
  reachable, but not that a constrained LR/SC loop succeeds every time.
  Likewise the rule that a waiting snoop is served before another window opens
  is in the model, but starvation is not checked.

Decisions
~~~~~~~~~

Where the specification leaves the behavior open, the model makes these
choices:

- An eviction marks the loads of its line, and a snoop invalidation marks them
  whether or not the line is present. The second is not needed (see above), so
  the load queue's search may be skipped for a snoop that misses in both alias
  sets, provided that every eviction, a fill's replacement included, marks the
  completed loads and the loads in the pipe.
- A grant acknowledgement is held only for an operation that can use the
  grant, as the Flagler-LSU coherence protocol states under The grant
  acknowledgement. The two-hart case given there is argued and not checked,
  because the model sends an LR's GetM only once the store buffer is empty.
- An LR does not open a window while a snoop to its line waits. This is how
  the model serves a waiting snoop before another window opens. The block
  decides earlier, when the LR starts: an LR or AMO does not start while a
  snoop that a held line turned away waits, and an LR that has started opens
  its window even when its own hold turns a snoop away before that (interface
  specification, Atomics).

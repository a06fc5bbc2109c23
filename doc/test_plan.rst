Test plan
=========

The block is verified at the top level by a behavioral core, a transaction-level
reference model, an L2 TLB and page-walker model and a directory-based MESI L2
model, all written from the interface and coherence specifications. The L1 data
cache and the miss handling also have a unit testbench of their own. Every test
runs on a fixed seed from random initial state with assertions on, and
``make test`` prints one line per test and a closing count. The test list is
``dv/tests/cases/top_tests.txt``, and a test that fails on the design is listed
with its reason in ``dv/tests/known_failures.txt`` and in the known issues.
A listing also gives, in double quotes, the texts of the failure it stands for.
The runner counts a failed test as known only when every error line of its run
contains one of those texts, so that a listing never hides another failure.

The bound checkers in ``rtl/checkers/`` run in every test. Among their
assertions, a line filter of the load queue or the store buffer must never skip
a search that the full compare would match, and must hold the lookup operand
of its comparators in every cycle whose lookup it skips (for a resolving
store, its word offset, byte mask and SQ position too), and a queue entry's payload must
hold in every cycle after one without its write enable, and an MSHR allocation
announced to the load queue must name a busy MSHR that holds the announced line,
and the L1 reserves a bank for a merge write only two cycles after taking its
merge read.
At the end of a run each line filter prints its lookups, full searches, true
matches and the cycles in which its comparators' lookup operand changed. The
single-hart testbench counts the same operand changes for each of the three
comparator banks (the LQ's loss and store-address lookups and the store
buffer's loss lookup) beside their full searches and the changes of the lookup
line itself, prints them, and fails the test when an operand changes in a
cycle whose lookup the filter skipped. A single-hart test also fails if it counted more full LQ searches
(``evt_lq_full_search``) than accepted snoops (``evt_snoop``). After a run of
the whole list, the test runner adds the full LQ searches and the snoops of
every single-hart test that saw a snoop, prints each test's share and the sum,
and fails the check ``figure_snoop_sum`` when the sum is over 25% of the
snoops or a test's counts cannot be read. A run of part of the list prints
the sum without the check. The multi-hart tops do not count the LQ's searches
and are left out.

In every single-hart test the L2 model checks each snoop answer of a line that
the hart owns against the line's dirtiness, as the snoop response table of the
coherence protocol gives it. A line granted in M must be answered with
``SRESP_ACK_DATA``. A line granted in E must be answered with ``SRESP_ACK``
unless it is in a writeback entry or a committed store, an SC or an AMO in
flight may have written it since its grant, because only then can the L1 hold
it in M. The testbench tells the L2 model which lines may have been written.
The multi-hart top does not, so it checks neither rule. In the sums of
``evt_store_error``, a GetM error is counted as a store error unless an LR or
AMO whose older operations are all done waits for that line, because an
atomic's GetM error faults the atomic instead.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - What they show
   * - ``load_*``, ``split_alias``, ``inval_done_loads``
     - Loads of every size and alignment over Sv39, Sv48 and bare mappings,
       three-wide dispatch, out-of-order issue, random flushes, faults with their
       cause and tval, aliases (VA bit 12), resets in mid-traffic, and
       backpressure on the L2 TLB and coherence channels, on the default,
       minimum and maximum builds. In ``load_reset``, ``store_reset`` and
       ``pmp_reset`` the first cycle after a reset carries only CSR accesses,
       because the core model writes the PMP before it dispatches, and in the
       bare M-mode reset tests an operation may be dispatched in that cycle but
       nothing checks that it is. The ``reset_first_*`` tests below check it.
       ``split_alias`` makes 40% of the alias workload misaligned, and
       ``inval_done_loads`` puts full dispatch on 6 lines that another agent
       often takes.
   * - ``reset_first_*``
     - Four resets in mid-traffic in bare M mode. After each, the core model
       puts a load, a doubleword store, an LR or AMO (alternating), or an I/O
       load or store (alternating) first, dispatches it in the first cycle after
       the reset and issues it in the second. The CSR port is read in that
       first cycle too. Every dispatch and issue must happen in those cycles,
       every load, LR and AMO result must match the reference model (which
       computes AMOs from the A extension), and the stored words are read back
       at the end. The load case also runs on the minimum build.
   * - ``latency``, ``bank_pairs``
     - Issue-to-writeback latency of a predicted hit (target 4), a way
       mispredict (target 5) and a forwarded load (target 4), and of two loads
       to one bank. ``latency`` fails unless every load of each of the three
       kinds takes exactly its target. ``bank_pairs`` has 6 pairs of loads to
       one bank in different sets and 6 pairs of loads to one address, and
       fails when fewer than 4 pairs of either kind issue in one cycle. It also
       fails when the pipe-1 load of a pair that lost its bank conflict takes
       4 cycles or fewer, or when any other load of a pair takes longer than 4.
   * - ``mispredict_forward``, ``mispredict_fault``
     - A way mispredict followed on the same pipe by a fully forwarded or a
       faulting load.
   * - ``mispredict_bank*``
     - A lead load takes the mispredict path. Two, three or four cycles after
       its issue, a pair of loads to its bank in two other sets issues on both
       pipes in one cycle, so pipe 1 loses the bank, or in every fourth step a
       lone load of the bank issues on the other pipe two cycles after the
       lead. ``mispredict_bank`` clears ``lsuctrl.WAYPRED_EN``, so every hit
       takes the mispredict path. ``mispredict_bank_predicted`` leaves the
       predictor on and alternates the lead between two lines of one set whose
       partial tags collide (those of ``latency``), so one of them mispredicts,
       and its lone load reads its bank in the TLB stage in the cycle of the
       lead's second read. A mispredicted lead must write back in exactly t+5
       and a lead that hits in its predicted way in t+4, every value must
       match the reference model, and ``evt_way_mispredict`` and
       ``evt_bank_conflict`` must both be counted in one cycle in at least a
       quarter of the rounds.
   * - ``sfence_*``
     - A page remapped through its PTE, then SFENCE.VMA, with a younger load
       issued before the fence, with a DTLB miss outstanding across it, with
       the L2 TLB answering from a stale entry before it acknowledges the
       fence, and with the fence and walk ports of the L2 TLB model often not
       ready (``sfence_backpressure``).
   * - ``store_*``
     - Stores of every size and alignment mixed with loads, partial overlaps,
       forwarding with missing data, fences, flushes, faults, resets, snoops and
       evictions, and a flush that keeps a full store queue.
   * - ``stl_distance_*``
     - A store address and a younger load to the same bytes issued from -2 to +4
       cycles apart on both pipes, with and without the store data. From -1 on
       the load is still in its pipe when the store address resolves, and no
       ordering flush may name it. The ``stl_flush_*`` tests also flush the
       younger loads in the cycle that the store address completes, and at
       least 20 overlapping loads must be discarded that way.
   * - ``mshr_handover_*``, ``miss_flush_*``
     - Many loads to few lines with stores between, and loads flushed right
       after their miss leaves the block, at 4 and 16 MSHRs. Every grant must be
       acknowledged and every MSHR free at the end. ``alias_handover_*`` maps
       pages under two names that differ in VA bit 12 and loads more lines
       than there are MSHRs in bursts through both names, and at least one
       hand-over must take a load whose alias flip is set.
   * - ``fault_flush_*``
     - A slow load holds the LQ head while a younger load walks to a page
       whose walk faults. The core flushes the younger load when the walk
       answers or, chosen half the time, once the load has claimed its fault
       (Sv39, and Sv48 on the minimum build). At least one flushed load must
       have claimed its fault, some page must be walked again after a flush,
       and every re-fetched load must trap.
   * - ``evict_mix_min``
     - Eight lines swept through each of two sets with stores to two of them.
       At least 20 clean evictions and 5 PutMs must occur.
   * - ``fence_drain_*``
     - Rounds of stores to a few lines and a fence, over eight groups of four
       lines, each round after the ROB is empty. When the fence completes,
       another agent reads every line stored before it, and each line in the
       L2 must match the reference model. At least 10 fences must meet a
       store that is still draining.
   * - ``sb_snoop_*``, ``store_probe_loss*``
     - Invalidations and conflicting fills aimed at lines that the store buffer
       holds, with byte and halfword stores. The final L2 memory is compared with
       the reference model.
   * - ``store_miss_flood*``, ``store_upgrade*``, ``sb_snoop_upgrade*``, ``store_put_error*``, ``store_errors_getm_put_min``
     - Store and load misses that compete for every MSHR, under a bound on how
       long a GetM may wait. Upgrades from S answered without data
       (``upgrade_pct``), and PutM acknowledgements with an error
       (``put_error_pct``). ``store_errors_getm_put_min`` adds stores to the
       error page in bare mode, so that store GetM errors and PutM errors
       come back in batches. Every test checks that ``evt_store_error`` counts
       each PutM or store GetM that met an error once.
   * - ``race_*``
     - The races that the Murphi models found, each reached a stated number of
       times: an upgrade overtaken by an invalidation, a second snoop answered
       from one writeback entry, a store to a line whose grant acknowledgement
       is held for another operation, and an MSHR id taken again soon after an
       acknowledgement that waited for ``srsp_ready``.
       In ``race_overtaken_upgrade`` the other agent downgrades 60% of the
       lines it takes and invalidates the rest (``agent_write_pct=40``), so a
       store often upgrades a shared line and is sometimes overtaken. The test
       needs at least 5 overtaken upgrades and 2 upgrades answered without
       data. ``race_store_ack_held`` dispatches in every cycle that it can and
       issues each operation as soon as its operands and data are ready, with
       the snoop response channel closed in about half of the cycles (at most
       8 in a row), and needs at least 2 stores to
       lines whose acknowledgement is held.
   * - ``inval_window``
     - Two loads of one resident doubleword, the younger issued first, are
       kept from committing by an older miss (L2 latency 80). Another agent
       invalidates their line, without changing a byte, at a time swept from 0
       to 15 cycles after the younger load's writeback. Every value must match
       the reference model. When the invalidation is accepted after both loads
       wrote back, ``evt_lq_mark`` must pulse and no flush request may name
       either load, because nothing older exposes them. When the younger load
       wrote back before the invalidation and the older one writes back at
       least three cycles after the snoop answer, a flush request must name
       the younger load no later than that writeback. At least 4 rounds of
       the first kind and 2 of the second must occur.
   * - ``flush_race_*``
     - Each round sets up one case and has the core model flush at a swept
       cycle. In ``violation`` a load reads a doubleword before the address of
       an older store to it resolves. In ``exposed`` the younger of two loads
       of one doubleword completes, another agent invalidates the line, and
       only then does the older load issue. In ``forward`` a load takes every
       byte from an older store that a slow load keeps from committing. In
       ``miss``, ``mispredict`` (``lsuctrl.WAYPRED_EN`` clear) and ``bank``
       (two loads of one bank in two sets, issued together) the named load's
       cancel or retry is due. The flush starts at the named load (its tail
       just older than the load), at the operation after it (just younger), or,
       in three of the cases, at the older store or load. It falls from two
       cycles before to two cycles after the store's completion or the older
       load's writeback, or one to six cycles after the named load's issue, and
       each cycle and side recurs in the sweep. After every flush the core
       model skips ahead 48 ROB ids, so a late output for a discarded operation
       cannot pass for the same operation dispatched again. The ``violation``
       and ``miss`` cases also run on the minimum build. From the flush cycle
       on, no writeback, wakeup, store completion or flush request may name a
       discarded operation, and a cancel may do so only in the flush cycle. A
       flush request for a violation must come by the store's completion, and
       one for an exposed load by the older load's writeback, unless a flush
       discarded the load by then, and the core model fails a load that it
       commits while such a request was due. Every value matches the reference
       model. Each flush point on each side (the cycle of the event and the two
       after it) must be reached at least three times, and at least three
       quarters of the loads that the flush kept must show their case: a flush
       request, a writeback in t+4 for the forwarded load or in t+5 after a
       mispredict or a lost bank, or a cancel in t+3 for a miss.
   * - ``sb_drain_race_*``
     - Rounds of 24 stores to 20 lines (every fifth store to the line of the
       one before, every fourth a byte), on the minimum and default builds,
       and in ``sb_drain_race_flush_min`` with random flushes on the minimum
       build. Rounds go in pairs: the first stores to a page that no earlier operation
       used, so every line needs a GetM, and the second stores to the same
       lines, which the hart then holds in M. Each round is closed by an AMO
       (aq, rl or both), a fence rw,rw or a fence w,r, and each kind closes
       rounds of both sorts. The L2 model answers a Get in 6 cycles. As each
       store commits, another agent is asked, half the time, to read or take
       its line up to 8 cycles later, so that lines are snooped while their
       stores wait in the store buffer. The time from the last store's commit
       to the fence's completion, or to ``nonspec_busy`` for the AMO, must stay
       within 800 cycles for each line and for each snoop to one of them before
       the round closes. The 800 cycles are one round of the drain in the Miss
       and drain bounds section of the interface specification: a tag probe and
       its answer (5 cycles), the MSHR bound of 667 cycles and 16 lane writes
       of 2 cycles. That section gives figures only at 2 MSHRs and without
       snoops, so the bound only catches a hang or a livelock, and the test
       prints the longest drain and its share of the bound. At least as many
       snoops as rounds must meet a buffered line. Values and the final memory
       match the reference model, and when a fence completes, another agent
       reads every line stored before it, which must match as in
       ``fence_drain_*``.
   * - ``program_*``
     - Freestanding RV64GC programs in C and assembly: copies, overlapping
       moves and fills of odd sizes and alignments, string length and
       comparison, a sorted linked list with inserts, three sorts, a hash table
       with deletes, deep recursion, column walks over rows one L1 set apart
       that evict dirty lines, byte and halfword packing, misaligned
       accesses, LR/SC and AMO loops, and rounds of stores to more new lines
       than the store buffer holds, each closed by an acquire AMO. The core
       model replays each program's memory operations in bare M mode, out of
       order with random delays, also on the minimum and maximum builds, under
       backpressure, snoops, flushes and resets. Every committed load, LR, SC
       and AMO result must match the trace, and so must the final memory of
       the data region. The traces come from Spike's commit log, except for
       the misaligned program, which Spike cannot run (see Program traces).
   * - ``figure_*``
     - Printed figures: data-way reads per load (target at most 1.15), loads per
       cycle on the L1-resident trace (target at least 1.8), misses outstanding
       on the streaming workload (target at least 14), full LQ searches per
       snoop (target at most 0.25), store misses outstanding on a memset, and
       replays per load behind a slow store. A test fails when its figure misses
       the target of the requirements: ``figure_way_reads`` on data-way reads,
       ``figure_resident`` on loads per cycle and on its data-way reads,
       ``figure_slow_producer`` and ``figure_slow_producer_mdp_off`` on their
       data-way reads, ``figure_streaming`` on misses outstanding, and ``figure_snoop_filter``
       and ``figure_snoop_filter_dropped`` on full searches. The L1 unit bench
       fails its streaming phase under 14 misses outstanding at 16 MSHRs.
       Every draw of the L1-resident trace also fails on a way mispredict or
       on a dispatch cycle held by a full SQ in its timed window, and
       ``figure_page_offsets`` fails when more than 2% of its loads replay
       for the early store match at equal page offsets.
       The L1-resident trace of ``figure_resident`` runs over 256 lines
       (16 KiB, four whole data pages). Its first 3,000 operations warm the
       lines and are not timed, and the next 6,000 are timed. It issues
       8-byte loads to random lines and banks, with an 8-byte store to a
       random line of the set as every fifth operation. The core model
       dispatches three operations a cycle, commits up to three loads and
       three stores a cycle and issues the oldest ready load first. Beside loads per cycle, the test prints its working
       set and warm-up, way mispredicts per load and the cycles in which
       dispatch waits for a full SQ. The same trace runs as further draws,
       each held to 1.8 loads per cycle on its own: ``figure_resident_seed2``
       to ``figure_resident_seed8`` on other seeds, and
       ``figure_resident_bare_seed1`` to ``figure_resident_bare_seed8`` in
       bare mode on 256 lines packed upward from 128 MiB, with line i moved up
       by (i mod 3) MiB so that every L1 set holds two lines, over 3,000
       untimed and 9,000 timed operations.
       Figures without a target (store misses outstanding, replays and
       ordering flushes) are only printed.

Corner cases
------------

Each corner case that the Flagler-LSU requirements name has a test that checks
the block against the reference model or the allowed litmus outcomes, and fails
when the case is not reached.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Case
     - Tests
     - Reached when
   * - A misaligned load across a page whose second half faults
     - ``split_page_fault*``, ``pmp_mprv_sv39_split``
     - A split load is compared with a fault of its second part
   * - An invalidation after a load's data and before its commit, with a
       younger load of the same address already done
     - ``inval_window``
     - The invalidation is accepted after both loads wrote back, or after the
       younger one and before the older one
   * - An SC whose reserved line is evicted by a conflicting fill
     - ``sc_evict``
     - A PutM of the reserved line comes before the SC
   * - An aq/rl AMO behind a full store buffer
     - ``amo_full_sb``, ``sb_drain_race_*``
     - The AMO is the oldest operation while 16 committed stores wait for
       their lines
   * - A way mispredict in the same cycle as a bank conflict
     - ``mispredict_bank*``
     - Both events are counted in one cycle

Split, memory attribute, PMP and predictor tests
------------------------------------------------

The reference model splits an access that crosses a doubleword into the two
parts of the interface specification and checks each part against the
translation, the default PMA map and a model of the 16 PMP entries, which
follows the RISC-V privileged specification. The core model writes the PMP
registers and ``lsuctrl`` through the CSR port after every reset (an entry that
opens all of memory when the test runs below M) and, for CSR instructions placed
in a workload, when the instruction is the oldest. It then flushes every younger
operation. Each access of the workload carries a fixed PC, and a loop repeats
its PCs. A monitor on the request channel checks every uncached read and write
against the ROB and the committed stores.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Tests
     - What they cover
     - Pass criterion
   * - ``split_random_*``
     - Loads and stores of every size and offset across words, lines and pages
       (the last data page crosses into an unmapped page), Sv39, Sv48 and bare,
       in U mode on the minimum build with flushes.
     - Every value, cause and tval matches the model. A split pipe is not ready
       in the cycle after the issue, a split load writes back once and not
       before t+5, a split store does not complete before t+4.
   * - ``split_page_fault*``, ``pmp_mprv_sv39_split``
     - Loads and stores that straddle a page boundary whose second page is
       unmapped, has A clear, is denied by the PMP, is I/O or is read-only, or
       whose first page is unmapped, in S and U mode and in M mode with MPRV.
     - Cause and tval of the faulting part, and no Get for the lines that only
       faulting accesses name. At least one split load must be compared with
       a fault of its second part.
   * - ``split_banks*``
     - Lone split hits, a split load meeting a load of the same bank in another
       set on the other pipe in the cycle of either part, a split load over two
       stores, and a slow split store or store with a younger load of either
       part.
     - Values match, at least one split hit writes back in t+5, and at least
       half of the pairs and of the younger loads meet their case.
   * - ``split_forward*``
     - Split stores across a word, a line and a page, held in the SQ behind a
       slow load, and younger loads issued once their address is known: a
       split load of the same bytes, a doubleword load of each part's word and
       a load at the second part's page offset in the next page. The store data
       is present, comes 20 cycles late, or the bytes are also written by an
       older split store whose address comes 25 cycles late. Default and
       minimum builds, and Sv48 in U mode.
     - Values match. At least three quarters of the loads with the data
       present write back in t+4 (t+5 for the split load) and of those without
       it replay, and no load whose bytes all came from the younger store is
       named by an ordering flush.
   * - ``io_mix_*``, ``io_errors``, ``io_errors_flush_backpressure_min``, ``io_split_sv39``
     - I/O and non-cacheable loads and stores among cacheable traffic, fences
       (FENCE.TSO among them) and flushes, with error responses in
       ``io_errors`` and ``io_errors_flush_backpressure_min``, the second on
       the minimum build with flushes and backpressure on every channel. Only
       ``io_split_sv39`` adds accesses that cross a doubleword, which fault
       outside cacheable memory.
     - An uncached read comes only for the oldest load, once, with its address
       and mask. Uncached writes come in commit order, one per store, with
       their data. ``nonspec_busy`` is high while an I/O load waits. The L2
       model's count of I/O accesses agrees. ``evt_store_error`` counts the
       stores that met an error.
   * - ``store_errors_both``
     - Uncached stores to the error page beside dirty evictions whose PutM
       acknowledgements all carry an error, so that both the store buffer and
       the uncached path report errors. The L2 model holds its responses until
       six have gathered or the oldest has waited 64 cycles, then sends them
       back to back (``resp_batch``).
     - The sum of ``evt_store_error`` equals the uncached stores that met an
       error plus the PutM and store GetM errors the L2 model sent. At least 20 error
       acknowledgements follow one of the other kind in the next cycle.
   * - ``pma_map_*``, ``pma_split_bare``
     - Accesses to holes of the map and above it, and in ``pma_split_bare``
       splits across every region boundary.
     - Access faults as the model predicts, and no Get for a hole.
   * - ``atomic_pma_*``
     - LR, SC and AMO to I/O, non-cacheable memory and a hole of the map, and
       misaligned in cacheable memory, among loads and stores. LRs to
       cacheable memory are the control.
     - Cause and tval as the model predicts, no uncached request and no Get
       for the hole.
   * - ``pmp_modes_*``, ``pmp_mprv_*``, ``pmp_m_shadow``, ``pmp_reset``
     - OFF, TOR (entry 0 and after a NAPOT entry), NA4 and NAPOT entries,
       locked and unlocked, partial matches and edges of every range, in U, S
       and M, and in M with MPRV. ``pmp_m_shadow`` keeps only accesses where an
       unlocked entry matches ahead of a locked one in M mode.
     - Every cause, tval and value matches the model.
   * - ``pmp_rewrite*``, ``pmp_warl``
     - PMP registers rewritten by CSR instructions between groups of accesses,
       including writes that a lock ignores, and the WARL and lock rules read
       back through the CSR port.
     - Every CSR answer and access matches the model, and some younger access
       is in flight at a rewrite.
   * - ``figure_mdp_*``, ``figure_slow_producer*``
     - A store whose address and data come late and a load of its bytes in a
       loop, with the predictor on and off (``lsuctrl.MDP_EN``). The
       ``figure_slow_producer`` loop runs 400 rounds, because the loads
       dispatched before the first training takes effect must be a small share
       of it.
     - Values match. Replays per load and ordering flushes per 1,000 loads are
       printed. With the predictor off no load may be tied (``evt_mdp_wait``
       stays 0). With it on some load of the loop must be tied. The loads of
       ``figure_slow_producer`` issue beside their store's address and replay
       in their pipe, so they normally cause no flush, and their in-pipe
       replays train the predictor.
   * - ``figure_page_offsets``
     - Copies of 8 to 16 doublewords between page-aligned buffers in six
       pages, alternating with a stack frame of eight doublewords saved,
       copied to a page-aligned heap buffer and restored, so that loads follow
       older stores at their page offsets in other pages. Random issue delays
       up to 3 cycles.
     - Values match. A load that the core issued in the cycle before an older
       store's address, and whose bytes meet the store's at the page offset
       in another page, is in its WB stage when the store resolves and must
       not write back in t+4. The test prints those loads per completed load,
       and fails when no load came within two cycles of such a meeting.
   * - ``figure_slow_producer_ratio``
     - Not a simulation of its own. The test runner reads the replays per load
       of ``figure_slow_producer`` and ``figure_slow_producer_mdp_off`` when
       both have run.
     - Replays per load with the predictor on must be at most a tenth of the
       figure with it off.
   * - ``mdp_train*``, ``mdp_merge``, ``mdp_write_clear``, ``mdp_periodic_clear``, ``mdp_model_*``
     - Rounds of a slow store and a load of its bytes with fixed PCs, one round
       at a time, with two independent loads after each. ``mdp_merge`` cycles
       through rounds with store A, with store B, and with A late and B's
       address early and data late, so that A, B and the load end in one set.
       ``mdp_train_off`` runs with ``MDP_EN`` clear, ``mdp_write_clear``
       rewrites ``lsuctrl`` halfway, and ``mdp_periodic_clear`` sets
       ``MDP_CLEAR`` to 1. The ``mdp_model_*`` tests run the predictor model
       on the two figure loops.
     - A predictor model follows the specification: the SSIT indexed by the PC
       hash, the LFST of pending stores, training on every ordering flush and
       on every in-pipe replay that the core's issue cycles of the load and the
       store predict (new set, join, smaller number), and clears at reset, at an ``lsuctrl``
       write and every ``MDP_CLEAR`` times 1,024 cycles. ``evt_mdp_wait`` must
       equal the model's ties in every cycle whose dispatches are not within a
       few cycles of a clear, a training or a flush (the specification does not
       fix those cycles to the cycle). Near a training only loads and stores
       whose PC has a set or is being trained are left undecided, because any
       other finds no set either way. A training whose store or load has an
       undecided set, or one near a clear, leaves its PCs undecided and the set
       numbers unknown until the next clear. An in-pipe training is undecided
       when one of its loads has an undecided tie, because a parked load does
       not train. An undecided training of a load and a store that already
       share a set keeps them in one set under an unknown number, and a load
       tied to a store dispatched before that renumbering is left undecided. A tied load must never be flushed by its
       own store, and one issued early must not write back before the fifth
       cycle after its store's third address cycle and data issue. An untied
       round load that wrote back before its store's address issued must get an
       ordering flush, so each clear gives exactly one flush before the pair is
       tied again. Every store completes in its fourth cycle, so a store is
       never held behind an older store of its set. Values match.
   * - ``mdp_two_pairs``
     - Pair A (store and load of one word) and pair B (of another word) are
       trained one after the other. Each later round dispatches store B with
       its address and data at once and lets it commit, then store A with
       late address and data, load A and load B.
     - The checks of the ``mdp_*`` row above. Load A is tied to store A and
       load B is not tied, because the last store of its set has its address
       and data, so a predictor that puts both pairs in one set counts two
       waits where the model counts one. At least half the rounds must compare
       an untied load of a trained set.
   * - ``mdp_clear_wait``
     - Pair A is trained into the first set, then one of its stores waits
       1,300 cycles for its address with ``MDP_CLEAR`` at 1, one dispatch a
       cycle. Behind it runs a chain of rounds, each with a store of one fixed
       PC, a load of its own PC that runs ahead and is flushed when the store's
       address arrives, four loads of a word no store writes, and a load with
       pair A's load PC. The chain loads join the chain store's set, so the
       chain takes one new set per clear, the first set after the clear.
     - The checks of the ``mdp_*`` row above. A load with pair A's PC that
       runs ahead of the old store after the clear joins that store's set from
       before the clear, which has the number of the chain's new set, so later
       loads with pair A's PC wait for the chain store. At least one such tie
       must be compared.
   * - ``mdp_clear``
     - The same loop run one round at a time, trained, then cleared by an
       ``lsuctrl`` write, then cleared every 1,024 cycles.
     - Loads wait after training and ordering flushes stop. No load waits
       between the write and the next ordering flush. The periodic phase
       retrains at least once per clear period less one.
   * - ``figure_snoop_filter``
     - Random loads and stores over 500 picks of lines at 16 offsets of 32
       pages (about 256 lines in 32 sets, so clean lines are evicted), while
       another agent reads or invalidates one of these lines, held or dropped,
       about once every 10 cycles.
     - Values match, at least 100 snoops arrive, and full LQ searches per
       snoop stay at or under the target of 0.25. The share of snoops to a line
       that a load in flight reads is printed beside the figure, and so are the
       operand changes of each comparator bank beside its full searches. No
       operand changes in a cycle whose lookup the filter skipped.
   * - ``figure_snoop_filter_dropped``
     - Loads over 300 lines at one line offset of the data pages (two L1 sets),
       so nearly every line has been dropped when the other agent takes it,
       about once every 5 cycles. The agent takes only a line that no load in
       the ROB reads, issued or not (``snoop_idle_lines=1``), and tries up to
       eight lines a cycle before it gives up for that cycle. A load
       dispatched while the request travels can still read the line when the
       snoop arrives.
     - Values match and full LQ searches stay at or under 25% of snoops, the
       target of the requirements.
   * - ``figure_sb_filter``
     - Random loads over 300 lines at 16 offsets of the data pages, and stores
       (30% of operations) to 12 of these lines only, so the store buffer holds
       no other line. The other agent reads or takes one of the other lines
       about once every 7 cycles.
     - Values match, at least 100 snoops go to lines that no store writes, and
       the full store buffer searches (``evt_sb_full_search``) are no more than
       the snoops to stored lines plus the snoops to lines that share the
       12-bit tag of a stored line. The ratio of the two to all snoops is
       printed as the figure and its bound, and the operand changes of each
       comparator bank are printed beside their full searches.
   * - ``sb_filter_held``
     - As ``figure_sb_filter``, with 30% of the agent's requests to the stored
       lines, so that snoops meet lines that store buffer entries hold.
     - The checks of ``figure_sb_filter``, and at least one full search.
       Values and the final memory match the model, and the bound checkers
       assert that stores write only lines held in E or M, which a search
       skipped for a line that an entry holds would break.
   * - ``filter_races*``
     - Loads, stores and split loads over 4 lines with flushes and full
       dispatch, while the other agent reads or takes these lines about once
       every 4 cycles.
     - Every load value and the final memory match the model, and at least 20
       snoops and 20 store addresses to a line that an issued load reads fall
       in a cycle with a dispatch and 20 in a cycle with a load commit. The
       bound checkers assert that no filter skips a matching search. The
       comparator banks' operand changes are printed beside their full
       searches, the store-address bank's among them, and none falls in a
       cycle whose lookup the filter skipped.
   * - ``split_alias_first*``
     - Split loads that cross from line k to line k+1 of a page mapped at two
       names that differ in VA bit 12. Line k was loaded through the other
       name (the miss of the first part finds the line at the other name),
       or line k+1 was (the second part's miss does), or line k was never
       loaded (the first part waits for its fill while the second part hits).
       Default and minimum builds, and Sv48 in U mode.
     - Values match, and every line of the rounds is requested from the L2
       exactly once, so no alias replay sends a request.
   * - ``lq_sweep``, ``lq_sweep_min``, ``lq_sweep_max``, ``lq_sweep_snoops``
     - Rounds of loads on every LQ index of the default, minimum and maximum
       builds, which replay for a cold or secondary miss (the L2 answers in 30
       cycles), a bank conflict between the two pipes, store data issued 10 to
       16 cycles late, or an ordering violation. The core model issues 70% of
       the rounds in the cycle after dispatch and the rest one to three cycles
       later, on both pipes. A load takes the next LQ entry in program order,
       so a violation round is placed on the last two entries and the first.
       The lines are chosen so that no set holds more lines than the minimum
       build has ways, so nothing is evicted. About one cycle in a thousand,
       and in one cycle in twenty while the youngest live load sits on the
       first or last LQ index, the core model flushes from the youngest live
       load. In
       ``lq_sweep_snoops`` another agent reads or takes a line that the loads
       use about once every 70 cycles. ``lq_sweep`` and ``lq_sweep_snoops``
       take their new lines from 14 pages instead of 6, which still fits the
       default build's ways, and close
       with two ordering violations, the first with its first load on the
       last LQ index and the second on index 0 behind an older live load,
       and then with four wraps of the LQ in which every load misses, two to
       each new line. The loads of the first and third closing wraps issue in
       the cycle after dispatch, each pair once the ROB has emptied, and those
       of the second and fourth one to three cycles after dispatch, in groups
       of eight. The closing part draws no random numbers, so the stimulus
       before it is the same as without it, and the core model does not flush
       from its loads.
     - Values match the reference model. Each non-faulting writeback has an
       uncancelled wakeup on its pipe two cycles before, and each wakeup
       follows a pass of that load on its pipe two cycles before (the core's
       issue of exactly that load, or a cycle with ``ld_issue_ready`` low after
       its issue), or its own wakeup a cycle before. Every pass is counted on
       ``evt_load_issue`` a cycle later, and the count needs an issue or a low
       ready. A re-execute request must name a load that an older overlapping
       store resolved over after the load's issue, or whose line was snooped
       after it. Every LQ index must see a load written back after a later
       pass, and one that was also issued in the cycle after its dispatch.
       Requests must name a load at index 0, at the last index and past the
       wrap from the oldest live load. Replays must take both pipes in one
       cycle and one pipe in consecutive cycles, a commit must take the last
       and first LQ entries together, and a flush from the youngest load must
       meet an end of the LQ.
   * - ``lq_sweep_oldest_flush``
     - 100 rounds of ``lq_sweep`` at full dispatch width, on a fixed seed, with
       the flushes taken from the oldest live load instead. The core model
       flushes whenever the live entries wrap past the end of the LQ or the
       oldest sits at an end, once for each load, and in 20 cycles in a
       thousand otherwise, so the warm-up loads are flushed while their
       misses are in flight. It closes as ``lq_sweep_snoops`` does, because
       each flush discards the loads that were waiting to replay.
     - As ``lq_sweep``. The L2 model fails a grant that is not acknowledged
       within 128 cycles.
   * - ``lq_sweep_late_data``
     - ``lq_sweep`` without flushes. Its store rounds away from the ends of
       the LQ take turns at store data issued 10 to 16 cycles late, store
       data issued in the load's TLB stage and a store address resolving in
       the load's AG stage. The ordering-violation rounds are kept at the ends
       of the LQ. Near the end of the LQ the rounds are padded with misses to
       one new line, so that the violation's first load takes the last index
       after one wrap and index 0 after the next. It closes as
       ``lq_sweep_snoops`` does.
     - As ``lq_sweep``, failing each writeback without a wakeup. The other
       sweeps count, and do not fail, a writeback without a wakeup when an
       older store to the load's bytes had its address issued one to three
       cycles before the load's last pass or its data issued from one cycle
       before to one cycle after it.
   * - ``sq_sweep``, ``sq_sweep_min``, ``sq_sweep_max``
     - 16 rounds on the default, minimum and maximum builds. In each round a
       load that issues late keeps the round's stores from committing while
       the SQ fills, so that dispatch stops on ``sq_free_count`` of 0. The
       round has the SQ size less 0 to 6 doubleword stores, so the oldest and
       youngest stores move through the SQ indices from round to round. Each
       line takes two or three stores, and a load follows every fourth store
       and reads its doubleword, with four more loads of doublewords stored
       several times. The store that takes SQ index 0 writes the doubleword of
       the store on the last index, and a load reads it. Each round stores to a page not used for 7 rounds, so the
       store buffer waits for GetMs, and another agent reads or takes a stored
       line about once every 33 cycles. The store buffer coalesces the stores
       of a line in whatever entry holds it, which the ports do not show.
     - Values and the final memory match the reference model, with the
       wakeup, writeback and pass rules of ``lq_sweep``. A load whose bytes all
       come from one uncommitted store that completed before the load's issue,
       with its data issued two or more cycles before, must write back in t+4
       or t+5 unless a bank or tag-port conflict or a way mispredict was
       counted on its pipe during its first pass. Loads must forward from every SQ index, from the oldest
       and the youngest SQ entry and from a store past the wrap from an older
       store to the same bytes. The SQ must fill, a commit must take the last
       and first SQ entries together, and at least 8 committed stores must wait
       in the SQ at once for room in the store buffer, as measured from
       ``sq_free_count`` and the stores in flight.
   * - ``lq_flush_full``, ``lq_flush_full_min``
     - Loads on the default and minimum builds along a walk over the lines of
       20 data pages, more than the L1 holds, with one to three loads to each
       line (the L2 answers in 40 cycles). After 15% of the loads comes a
       store of random size to the load's line or to one of the eight lines
       before it. The core model dispatches up to three operations a cycle, so
       the LQ and every MSHR fill with misses. In each cycle in which
       ``lq_free_count`` is 0 and ``evt_mshr_busy`` equals the MSHR count, the
       core model flushes with a chance of 60 in a thousand, or always while
       a store-buffer GetM is in flight, from the oldest live load, the
       youngest or one between them, chosen at random. Another
       agent reads or takes one of the walk's lines about once every 17
       cycles.
     - Every load value and the final memory of every stored line match the
       reference model, and the L2 model fails a grant that is not
       acknowledged within 128 cycles of its last beat. Each of the three
       flush kinds must come at least 5 times with the LQ and the MSHRs full,
       at least 20 issued loads must be discarded before their writeback, a
       flush must come within 32 cycles of a store's commit, so that
       committed stores are still draining, and a snoop must be accepted
       while the LQ and the MSHRs are full. A flush must also come while a
       store-buffer GetM is in flight, at least 20 discarded loads must be
       executed again and committed with their values checked, at least 20
       grants must be acknowledged within 300 cycles of a full-queue flush,
       and at least 10 lines must be stored for the final memory check.
   * - ``error_cancel_uncached``, ``error_cancel_fill``
     - 24 rounds with ``lsuctrl.WAYPRED_EN`` clear, each one load whose
       answer carries an error, alone at the head: a load of non-cacheable
       memory (``error_kind=uncached``) or a miss to cacheable memory in the
       L2 model's error range (``error_kind=fill``). Behind it 56 hits to four
       resident lines issue in pairs, one on each pipe every cycle, from 4 to
       11 cycles after the error load. Every hit takes the mispredict path,
       so the pass that the error answer wakes meets a load one cycle ahead of
       it on its pipe, whose mispredict cancels it.
     - Each error load writes back an access fault (cause 5) within 400
       cycles of its error answer, and the run stops when one does not. Its
       line gets exactly one request (``REQ_UNCACHED_READ`` or a Get). All 24
       loads are answered, and in at least 12 rounds a replay pass enters a
       pipe right behind a load that the core issued there, between the
       error answer and the writeback.
   * - ``expose_fence_flush``, ``expose_lr_flush``, ``expose_amo_flush`` and their ``_min`` runs
     - 32 rounds of message passing on the default and minimum builds:
       ``ld y`` (a miss, the L2 answers in 60 cycles), ``fence r,r``,
       ``ld x``, ``ld z``, or ``lr.aq y`` instead of the load and the fence,
       or ``amoadd.d.aq`` to a line of its own in place of the fence.
       ``ld x`` and ``ld z`` hit. Once ``ld x`` has written back, another
       agent takes its line without changing a byte. The core model flushes
       from ``ld z`` (``ld x`` is kept) at a cycle planned from the grant of
       y and the delay from grant to completion of the last round, swept from
       three cycles before the fence's completion (the LR's or AMO's writeback) to
       the completion itself. A flush of younger operations is allowed while
       ``nonspec_busy`` is high, and the core model commits in the same cycle.
     - When the invalidation of x was answered at least three cycles before
       the fence, LR or AMO completed, ``ld x`` is exposed and a flush request
       must name it by two cycles after the completion. The core model fails
       ``ld x`` if it commits without that request. At least 5 rounds must
       have such a load and the flush from ``ld z`` exactly one cycle before
       the completion.
   * - ``epoch_getm_error``, ``epoch_getm_error_max_flush``
     - 16 rounds, each from an empty store buffer, on the default build and,
       with random flushes and a stalled request and snoop response channel,
       on the maximum build. Three stores take three lines in M, and a fence
       rw,rw drains them. Then a store to line A, a fence w,w, a store to a line in the L2 model's
       error range and a store to each of the three lines in M. The L2 model
       holds the grant of A for 150 cycles (``grant_hold``), so the failing
       GetM of the younger epoch's first store is answered while A waits.
       Another agent then reads the three lines of the younger epoch.
     - No store of the younger epoch reaches the L1 before the store to A.
       Each of the three lines read back before A's grant must hold its value
       from before the younger epoch's store. The store to the failing line
       is dropped, the final memory matches the reference model, and
       ``evt_store_error`` counts each failing GetM once. At least 8 rounds
       must read a line back before A's grant.
   * - ``sfence_flush_waiting``
     - 16 rounds of an SFENCE.VMA alone at the head with four loads behind
       it. The L2 TLB model raises ``sfence_req_ready`` in 5% of the cycles
       and completes a fence 20 to 30 cycles after taking it. The core model
       flushes the loads behind the SFENCE.VMA twice while its request waits
       and once after it is taken, each flush at least three cycles after the
       one before.
     - ``sfence_req_valid`` stays high until ``sfence_req_ready`` takes the
       request, which is taken exactly once, and ``nonspec_busy`` stays high
       from the cycle after the request until the completion. At least 8
       SFENCE.VMA must take both flushes while their request waits.
   * - ``snoop_clean_e``, ``snoop_clean_e_min``
     - 48 loads, each to a line of its own, and nothing else, so each line is
       granted in E and never written. Between 1 and 40 cycles after each
       grant's acknowledgement the other agent takes the line or reads it, by
       turns, so the L1 gets a ``SNOOP_INVALIDATE`` or a ``SNOOP_DOWNGRADE``.
     - Each snoop is answered with one ``SRESP_ACK`` and no data beat. At least
       12 snoops of each kind must be answered, and the L2 model must check at
       least 24 answers of clean owned lines.
   * - ``atomic_getm_error``, ``atomic_getm_error_min``, ``atomic_error_flush*``
     - Loads, stores and atomics on good lines. A quarter of the operations
       are LRs or AMOs, and every fourth of those goes to the page whose Gets
       the L2 answers with an error. The ``atomic_error_flush*`` tests add
       random flushes (``flush_rate`` of 150 or 200 per 1,000 cycles) on the
       default, minimum and maximum builds. The core model makes them only
       while ``nonspec_busy`` is low, and never discards an atomic that has
       written back.
     - An AMO whose GetM meets an error writes back cause 7, and an LR cause 5.
       ``evt_store_error`` stays 0. At least 3 AMO GetMs and 3 LR GetMs must
       meet an error. Every LR and AMO result matches the reference model.
   * - ``atomic_hold_fills``
     - Three dispatches a cycle over 400 lines in four sets, so that fills
       come back to back, with 75% loads, 15% stores and 10% AMOs and an L2
       that answers in 2 cycles. With a chance of 100 in a thousand a cycle,
       another agent reads or takes the line of the oldest AMO, once per AMO.
     - The atomics checker bounds each hold at ``ATOMIC_HOLD_BOUND``. At the
       ports, ``evt_snoop_wait`` must not stay high for longer in a row than
       the snoop wait bound of the interface specification (Atomics). At least 10 AMO grants must
       start within two cycles of another grant's data beat, and at least 5
       snoops must be held by an atomic.
   * - ``atomic_hold_merge_fills``
     - The stimulus of ``atomic_hold_fills`` with 20% AMOs, each behind two
       byte or halfword stores to its own line. The store buffer
       merge reads that line among back-to-back fills, and the AMO takes the
       line as soon as the buffer is empty, in the same urgent spell when the
       spell lasts.
     - The checks of ``atomic_hold_fills``. The ports do not show when the
       fill port is urgent, so the test does not count how often an AMO
       follows a merge read within one spell.
   * - ``atomic_hold_window_merge_fills``
     - The stimulus of ``atomic_hold_fills``, in which each of the 10%
       atomic groups is an LR, two byte or halfword stores to the LR's line
       and an AMO to another line. The store buffer merge reads the line that
       the LR's window holds, and the AMO's start closes the window.
     - The checks of ``atomic_hold_fills``. The testbench follows the L1's
       store and fill ports inside the block and counts the AMO merge reads
       offered in an urgent spell after a store-buffer merge read of a held
       line has written its slot in that spell. At least one must be counted.
   * - ``atomic_hold_store_spell``, ``_seed2``, ``_seed3``, ``_min``,
       ``_min_seed2``
     - 120 rounds, each from an empty ROB. In three rounds of four an LR
       opens a window on a line, one to four byte or halfword stores go to
       that line among up to three stores to other lines (mostly whole words
       or doublewords), and an SC closes the window. Up to four loads of the
       line and an AMO to it follow. Behind the AMO, two to three times as
       many loads as there are MSHRs sweep every data line, each issued 0 to
       40 cycles after the round's first operation completes, and the L2
       answers in 2 cycles. The other agent reads or takes the line of every
       second AMO 0 to 3 cycles after it starts. A quarter of the rounds reuse
       the last AMO's line.
     - The atomics checker bounds each hold at ``ATOMIC_HOLD_BOUND``. At the
       ports, ``evt_snoop_wait`` must not stay high for more than
       ``ATOMIC_HOLD_BOUND`` cycles in a row while an AMO runs (from the first
       cycle of ``nonspec_busy`` to its writeback and one cycle after), because
       the SC has closed the window. At least 5 snoops must be held by a
       running AMO. Every AMO and load value, and the final memory, match the
       reference model, which applies an SC's bytes when it writes back 0. An
       AMO counts as reached when at least 8 fill beats were taken in the 12
       cycles before its start, another while it ran, and a store to its line
       committed at most 48 cycles before its start. At least 5 AMOs must be
       reached. The fill port's urgency is not seen at the ports, so this count
       is a stand-in for it.
   * - ``sb_drain_fill_stream``, ``_seed2``
     - 90 rounds. Each round stores a byte or halfword into two different
       doublewords of one of four lines in one page, so the store buffer
       needs two merge reads of the line. 40 independent loads follow, issued
       at once, which sweep the other 31 data pages and skip the first four
       lines of every page. They cover more lines than the L1 holds and share
       no set with a store line, so nearly all of them miss. The L2 answers
       in 2 cycles at 16 MSHRs. Until the last load commits, the other agent
       reads or takes each store line 20 to 40 cycles after it last asked
       for it. A FENCE with W and R closes the stream.
     - A store counts as drained when a data beat of its line leaves the
       block (a snoop answer or a PutM) with its bytes or with those of a
       younger store to the same bytes. Every store must be seen drained and
       the final memory must match the reference model. A snoop answer with
       data that does not show the oldest waiting store is a loss, and no
       store may lose its line more than 10 times while it is the oldest.
       This is the bound of the interface specification (Miss and drain
       bounds) for an oldest entry with no loads of its hart to the line:
       one loss after a GetM sent without the drain mark, one for each data
       bank still to be written, and one after a tag probe that found the
       line in E or M. The specification gives no cycle bound, because a
       merge read waits while the fill port is urgent, so the test prints the
       longest wait. A fill run is a sequence of fill beats with at most two
       idle cycles between them. A store is reached when it commits at least
       32 beats into a run and a snoop of its line arrives before that run
       ends. At least 10 stores must be reached. The ports do not show the
       fill port's urgency, so this count is a stand-in for it.
   * - ``load_fault_mispredict_sv48``
     - Sv48 with ``WAYPRED_EN`` clear. Each of 60 rounds loads a line through
       a good alias, then loads three times from a faulting page at the same
       page offset. A walk that faults answers with PPN 0, which the DTLB
       keeps with the fault, so the aliases of those pages map frame 0. The
       aliases of the pages with permission faults map their own frames.
     - Every load value, cause and tval match the reference model. At least 3
       page faults must be written back on a pipe that counted a way
       mispredict in the cycle before. The count cannot be met, and the test
       is a known failure (known issues, Failing tests).
   * - ``getm_wait_closed``, ``getm_wait_closed_min``, ``getm_wait_late``,
       ``getm_wait_late_min``
     - Three rounds of a store to a new line, whose operands come 30 cycles
       late, followed by loads to as many new lines as there are MSHRs plus
       8. In the closed tests the L2 model holds ``creq_ready`` low for 700
       cycles from the dispatch of each round's store. In the late tests it answers
       each request 1,250 to 2,500 cycles after taking it.
     - Every load value and the final memory match the reference model. At
       least one committed store must wait more than 512 cycles from its
       commit to its GetM.

Program traces
--------------

The programs are in ``dv/tests/cases/programs``. They share one start code and
one memory map: code at 0x8000_0000, the HTIF words ``tohost`` and
``fromhost`` after the code, and data, read-only data and a 32 KiB stack in one
region from 0x8010_0000, which the default PMA map treats as cacheable memory.
``scripts/program_traces.py`` compiles each program bare-metal with
``gcc-riscv64-unknown-elf`` (``-march=rv64gc``) and runs it in Spike from the
Python package ``spike`` 0.0.5.dev20, which ``.ci/run`` installs with pip into
``build/spike``. Spike needs ``dtc`` (Debian package ``device-tree-compiler``)
at start. The package has no proxy kernel, so the start code points ``mtvec``
at an exit path and ends the program by writing the result of ``main`` to
``tohost`` (1 for a result of 0, and 0x100 plus ``mcause`` times two plus one
for a trap). Spike also stops after 20 million instructions. A run that exits
with an error, or whose commit log ends without the write of 1 to ``tohost``,
fails.

The script reads Spike's ``--log-commits`` log. Every line must parse, and
instructions outside the program's code (Spike's boot ROM) are skipped. It keeps
the register file from the logged register writes, decodes each memory
instruction from the logged instruction word (checked against the ELF and
against ``objdump``), and checks the logged address against the base register
plus offset. It replays every logged store, SC and AMO write on its own copy of
the data region, and checks every logged load, LR and AMO result against that
copy, every logged store and AMO write against the source register and the AMO
operation, and that a failed SC writes nothing. The final contents of the trace
are that copy after the last operation before the write to ``tohost``.

Spike in this package traps on misaligned loads and stores, so
``misaligned.S``, which is made of them, is traced in QEMU's RISC-V user-mode
emulator (Debian package ``qemu-user``) instead. The start code then ends with
Linux system calls that write the data region to standard output and exit. The
script runs ``qemu-riscv64`` one instruction per translation block with the
register log on, takes each address from the registers before the instruction
and each result from the registers after it, and checks its copy of the data
region against the one that the program writes out. Every other program is
traced in Spike. ``make test`` runs the script first, and it rebuilds only the
traces whose sources have changed. A program whose trace cannot be built has
no trace, and its tests fail.

A trace (``build/programs/NAME.trace``) lists the data region, its initial
contents line by line, one line per memory operation in program order, and the
final contents. The testbench first replays the trace on its initial contents
and checks every value and the final contents, so that a fault in a trace or in
its reader is not reported as a fault of the block. It then loads the initial
contents into the L2 model and
the reference model, dispatches the operations in program order with a random
base and offset that add up to the traced address, and appends a full fence.
After the last commit it reads every line of the region back from the block
with snoops and compares it with the trace. An operation that faults is an
error, because the simulator executed it.

Multi-hart tests
----------------

The multi-hart top (``dv/tb/flg_tb_mh_top.sv``) instantiates ``NUM_HARTS``
copies of the block, each with its own behavioral core and L2 TLB model, around
one shared L2 model. It is built with two harts (configuration ``harts2``) and
with four (``harts4``), both with the default sizes. Every channel of the L2
model has random stalls and gaps, and the snoop response channel of each hart
is closed now and then for up to 8 cycles. A test uses one hart or more, up to
the harts of its build. Tests of one or two harts run on the two-hart build, and
tests of three or four harts on the four-hart build. The list is
``dv/tests/cases/mh_tests.txt``, and
every test also fails on a protocol error flagged by the L2 model, an L2 TLB
port error, or a core check (a writeback or completion that does not match an
operation in flight, a wrong tail, an atomic's result on load pipe 1 or before
the atomic is the oldest operation). A request to re-execute a load must name a
load that has written back. In a hart that has issued no store address, where
no ordering violation can occur, ``evt_lq_mark`` must have pulsed since the
named load was issued.

A litmus test is a case file in ``dv/tests/cases/litmus/``. The file names its
harts and locations, gives each hart a short program, and lists the allowed
outcomes, written from the RVWMO rules. Each iteration puts every location in a
fresh line, re-initialized through the L2 (the line is first taken from every
L1), loads some locations into some harts' L1s, then starts every hart after a
random skew. Every program ends with an implicit ``fence rw,rw``. The lines are
then taken back from every L1 through the L2, which leaves the final value of
every location in L2 memory. Nothing else is reset between iterations. The test
prints the count of each outcome, so you can see whether the relaxed outcomes
appear, and fails on any outcome outside the allowed set, when an iteration
does not finish within the file's cycle watchdog, or when no hart commits
anything for 2,000 cycles.

.. list-table:: Litmus file keywords
   :header-rows: 1
   :widths: 28 72

   * - Keyword
     - Meaning
   * - ``litmus``, ``harts``, ``locations``, ``init``
     - Name, hart count, location names (initial value 0 unless ``init``)
   * - ``hart N`` then instructions
     - The program of hart N: ``ld``/``lw``/``lwu``/``lh``/``lb``,
       ``sd``/``sw``/``sh``/``sb``, ``fence PRED SUCC``, ``fence.tso``,
       ``lr.{w,d}``, ``sc.{w,d}``, the nine AMOs with ``.aq``/``.rl``,
       ``bnez``/``beqz`` to a ``label:``, and ``repeat N`` ... ``end``
   * - Instruction options
     - ``addr=rN`` (address dependency), ``data=rN`` (data dependency),
       ``pipe=N``, ``delay=N`` (extra cycles before issue); a branch is
       predicted taken unless marked ``nottaken``
   * - ``observe``, ``allow``
     - Observed registers (``hart:rN``) and final location values, and each
       allowed outcome, with ``*`` for any value
   * - ``iterations``, ``skew``, ``warm``, ``watchdog``, ``latency``, ``sweep H MIN MAX``
     - Iteration count, maximum start skew, percentage of locations loaded
       before the start, cycle limit per iteration, L2 latency range, and a
       start delay of hart H that steps from MIN to MAX over the iterations
   * - ``snoop_bound``
     - Check the snoop wait of lines that atomics use (see ``litmus_lr_spin``)
   * - ``adjacent``
     - Put the locations in consecutive lines of one page, each line cleared
       to zero before the initial values, so that a split access (a location
       plus an offset) reads known bytes of two locations

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - What it covers
     - Pass criterion
   * - ``litmus_mp_plain``, ``litmus_sb_plain``, ``litmus_lb_plain``, ``litmus_two_plus_two_w``
     - Message passing, store buffering, load buffering and 2+2W without
       ordering, to show which relaxed outcomes the block produces
     - Every value one that was written (all four outcomes allowed)
   * - ``litmus_mp_fence_rw``, ``litmus_mp_fence_ww_rr``
     - Message passing with FENCE RW,RW, and with FENCE W,W in the writer and
       FENCE R,R in the reader
     - Flag seen but data missed never occurs
   * - ``litmus_mp_rel_acq``, ``litmus_mp_lr_aq``, ``litmus_mp_fence_tso``
     - Message passing with ``amoswap.d.rl`` and ``amoor.d.aq``, with FENCE W,W
       and ``lr.d.aq``, and with FENCE.TSO on both sides (the last two are
       shapes of the memory ordering model)
     - As above
   * - ``litmus_corr``, ``litmus_corr_inval``
     - Two loads of one address, the older held back; in the second, an
       invalidation swept across two completed loads that an older miss keeps
       from committing
     - The younger load never reads an older value than the older load
   * - ``litmus_corr_split_second``
     - A split load across x and y (``ld r1 x+60``) and a younger load of y
       complete, then an invalidation from the other hart's store takes y
       alone, then an older load of y reads the new value. The writer is swept
       over 41 start delays
     - The split load never keeps the old bytes of y after the older load has
       read the new ones
   * - ``litmus_corr_split_inval``
     - A split load across x and y (``ld r1 x+60``) reads while an older load
       of y is held back, and the other hart's store to y is swept over 41
       start delays, so its invalidation of y falls before, between and after
       the two loads. Only y is stored to
     - As above
   * - ``litmus_corr_two_stores``, ``litmus_corr_own_line``
     - The CoRR shapes of the memory ordering model: two stores to x against
       two loads of x, and the same where the reader stores to x first and may
       forward, each behind an older load of another line and with the writer
       or the reader swept over 40 start delays
     - The second load never reads a value older in coherence order than the
       first (for the own line, told from the final value)
   * - ``litmus_sb_fence``, ``litmus_sb_fence_wr``
     - Store buffering with FENCE RW,RW and with FENCE W,R
     - Both loads reading 0 never occurs
   * - ``litmus_lb_data``
     - Load buffering with a data dependency to each store
     - Both loads reading 1 never occurs
   * - ``litmus_fence_epoch_ww``, ``litmus_fence_epoch_tso``
     - ``sd A; fence w,w; sd B`` against ``sd B; fence w,w; sd A``, and the
       same with FENCE.TSO
     - Final A=1, B=3 never occurs, every iteration within 5,000 cycles
   * - ``litmus_wrc_fence``
     - Write-to-read causality on three harts with FENCE RW,RW
     - The forbidden WRC outcome never occurs
   * - ``litmus_iriw_fence``
     - Independent reads of independent writes on four harts with FENCE R,R
     - The two readers never disagree on the order of the writes
   * - ``litmus_load_spin``
     - A spin on a flag with plain loads on both pipes while the other hart's
       store to the flag waits for its invalidation
     - The spin ends and reads the data, within 4,000 cycles
   * - ``litmus_lr_spin``
     - A spin on ``lr.d.aq`` against another hart's unlocking store (after a
       data store and FENCE W,W), then SC and a load of the data
     - The spin ends within 4,000 cycles and the data is seen. The worst snoop
       answer to the lock line is printed and is at most ``LOCKOUT`` plus 8
       cycles longer than the worst answer to any other snoop of the run
   * - ``litmus_sc_snoop_sweep``
     - Another hart's store to the reserved line, swept across every cycle of
       an LR/SC sequence
     - Only the four atomic outcomes occur (the store is never lost or split
       the pair)
   * - ``litmus_lrsc_counter``, ``litmus_amo_counter``
     - Four harts increment one counter with LR/SC retry loops, and with
       doubleword and word AMOs
     - The final count is exact
   * - ``litmus_mp_acq_flush``, ``litmus_mp_fence_flush``
     - Message passing with ``amoor.d.aq`` in the reader (against
       ``amoswap.d.rl``), and with FENCE R,R (against FENCE W,W), where two
       branches on the flag, both predicted not taken and both jumping to the
       next instruction, flush the reader's younger operations in the cycle
       that the AMO or the flag load writes back. In the fence test a branch on
       a location that is always zero and loaded 24 cycles late flushes the
       whole reader as well. The AMO reader's start is swept over 40 delays
     - As ``litmus_mp_rel_acq``, and no snoop answer of an owned line breaks
       the dirtiness rule below. Each run must check at least one clean and one
       dirty owned line
   * - ``litmus_sb_fence_flush``, ``litmus_fence_epoch_flush``
     - Store buffering with FENCE RW,RW, and two harts storing to two
       locations in opposite orders with FENCE W,W between, where a branch on a
       late load of an always-zero location flushes the fence and what follows
       it after the older store has entered the store queue
     - As ``litmus_sb_fence`` and ``litmus_fence_epoch_ww``. The store
       buffering test also holds the dirtiness rule
   * - ``coherence_2h``, ``coherence_4h``, ``coherence_4h_amo``, ``coherence_2h_amo``, ``coherence_2h_one_line``
     - Random loads, stores, fences (and AMO swaps) of doublewords on a few
       shared lines from two and four harts, every store with a value unique to
       its location. ``coherence_2h_one_line`` puts all traffic of two harts on
       one line, so that snoops meet LQ entries as they are written and freed
     - Every load reads a value written to its location or the initial value.
       Two loads of one hart to one location never read in the reverse of the
       coherence order, which is rebuilt from the L2 model's record of the data
       it took from each owner. A load never reads a value older than its own
       hart's earlier store, and a store is never ordered before a value its
       hart read earlier
   * - ``atomics_random``
     - Single-hart LR.W/D, SC.W/D, every AMO in both widths with random aq and
       rl, SC without a reservation, stores between LR and SC, and loads right
       behind SC and AMO
     - Every result equals the reference model's (A extension and the
       reservation rules of the specification), and so does the final memory
   * - ``atomic_faults``
     - Misaligned atomics, atomics to a read-only page, a page with D clear, an
       unmapped page, non-cacheable memory, I/O, and a line whose GetM gets an
       error response
     - Cause and tval as the specification's table, and the hart goes on with
       a load and an LR/SC pair after each. An SC to the line that gets error
       answers fails without a fault, because an SC sends no request
   * - ``sc_evict``
     - An SC whose dirty reserved line is evicted by 16 conflicting fills after
       the lock-out window
     - The SC fails when a PutM or snoop of the line came before it, and the
       scenario must see at least one such eviction
   * - ``amo_full_sb``
     - An aq AMO (rl in two of three rounds) behind 20 committed stores to
       missing lines, more than the store buffer holds
     - The AMO writes back only after every older store's line was granted in
       E or M, its own line was granted in E or M with no snoop of it between
       that grant and the writeback (a younger load may fetch the line in E
       first, so a GetM is not required), and results and memory match the
       reference model. In every round, four cycles after the last older
       store commits and before the AMO writes back, at least 16 of the
       round's stores must still lack their line in E or M. Each has a line of
       its own and cannot drain, so the AMO is then the oldest operation
       behind a full store buffer
   * - ``sb_contention_same``, ``sb_contention_words``
     - Both harts store in a tight loop to one line, 300 doubleword stores each
       in each of 2 rounds, either to one doubleword (``same``) or each hart to
       its own four doublewords of the line (``words``), so that each store
       buffer loses its line to the other hart again and again
     - Every store reaches the L2 in each hart's program order, as the
       coherence checker above rebuilds it: each hart's last store to each
       doubleword is seen in the L2, and no value that the L2 takes from a hart
       is older than one it took before. A doubleword that one hart wrote ends
       with that hart's last store, and one that both wrote ends with one of
       the two last stores. Every grant of the line to a hart is used: when the
       hart next gives the line up, it holds a store that it had not given up
       before. Each hart finishes within its contention bound (below) and gives
       up the line at least 3 times in each round
   * - ``sb_contention_amo``, ``sb_contention_lrsc``
     - Hart 1 stores in a tight loop to doubleword 0 of a line (300 stores)
       while hart 0 runs 30 AMO adds with random aq and rl, or 24 LR/SC
       increments in retry loops, on doubleword 1 of the same line
     - As above for the stores. The AMO results and the final sum match the
       reference model, and the LR/SC count is exact. Every grant to hart 0 in
       the AMO case is used by an AMO before the line is given up
   * - ``sb_contention_grant_check``
     - One round of ``sb_contention_same`` in which the line that hart 1 gives
       up after its second grant is replaced by what it gave up before
     - The grant check finds exactly that one unused grant, which shows that
       the check can fail
   * - ``litmus_sb_fence_contended``, ``litmus_sb_amo_contended``, ``litmus_mp_rel_contended``
     - Store buffering with FENCE RW,RW, store buffering with ``amoswap.d.aq``
       and ``amoswap.d.aqrl``, and message passing with ``amoswap.d.rl``, each
       behind 16 stores to a line that the other hart also stores to, so that
       the fence or AMO waits for a store buffer under contention
     - Both loads reading 0 (in message passing, the flag seen but the data
       missed) never occurs, the contended line ends with one hart's value, and
       every iteration finishes within the file's watchdog, which is the
       contention bound of its operations (19,332 to 19,480 cycles)

With ``dirty_check=1`` the L2 model checks every snoop answer of a line that
it granted to that hart in E or M against the snoop response table of the
coherence protocol. A line granted in M must be answered with data. A line
granted in E must be answered without data, unless it is in a writeback entry or
the hart has dispatched a store, SC or AMO to it. That last condition is kept
for the rest of the run, which is exact enough because no litmus iteration or
coherence round reuses a line. The random coherence tests store to every line
early, so they meet almost no clean owned line and leave the check off.

The contention tests run with the L2 model's gaps and stalls off, and each
bound is the sum of a worst case for every operation that needs a line. When an
operation asks for the line, the other hart can be ahead of it with at most one
transaction, because an L1 keeps one Get per line open. Each operation is
therefore allowed these cycles:

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Step
     - Cycles
     - Source
   * - The GetM after commit
     - 256
     - No figure in the specification, so the L2 model's stall limit is used
   * - The L2 answer
     - 24
     - ``l2_latency_max``
   * - A snoop of this hart, two grant beats and the other hart's acknowledgement
     - 256 + 2 + 128
     - The specification bounds a snoop answer without a figure, so the stall
       limit is used. The acknowledgement comes at the latest 64 cycles after the
       fill is written, which the L2 model checks as 128 cycles from the last beat
   * - A snoop of the other hart, two grant beats and this hart's write, which
       comes before its acknowledgement
     - 256 + 2 + 128
     - As above
   * - A snoop to the line of an atomic
     - ``LOCKOUT`` + 24 more
     - Interface specification, Atomics

That gives 1,052 cycles for each operation, or 1,140 on the line of an atomic.
An LR/SC increment is allowed two attempts. The bound adds ``issue_delay`` + 2
cycles for each instruction, the rate of the core model's single store-address
pipe, and 256 cycles for the final fence and the start. A hart whose store
buffer never wrote its line within its grant window would be taken away from
it again and again, which the grant check catches at once and the bound
catches as a time-out. The check that every grant is used is stricter than the
specification (known issues, Verification gaps), so the tests count the grants
acknowledged at the 64-cycle limit and print them.

Coverage
--------

The default and minimum builds and the two-hart build of the multi-hart top
are always built with Verilator's ``--coverage-line`` and ``--coverage-user``,
and ``make test`` shares them, so every test on them and the atomics unit
bench write one coverage file per run into ``build/coverage/data``.
``make coverage`` runs the tests named in ``dv/coverage/tests.txt`` and the
atomics unit bench on those builds and merges their files with
``verilator_coverage`` (the lcov file is ``build/coverage/merged.info``).
Under ``make ci`` it runs no test of its own. It waits for ``make test``,
checks in that run's log that every listed test and the atomics bench passed,
and merges the files that run wrote (``make coverage-from-test``), so the
figures come from the same tests and seeds. The list holds the single-hart
tests that, taken greedily by what each adds per second, reach every line, arm
and cover point that 80 single-hart tests of every scenario reach on both
builds, and the tests aimed at the cover points. Four tests of the
two-hart build (``coherence_2h_amo``, ``litmus_sc_snoop_sweep``,
``litmus_corr_split_inval`` and ``coherence_2h_one_line``) cover the atomics,
the load marks and the snoop paths at the top with a second hart's traffic on
the same lines. The four-hart build is left out, because its coverage build
needs more than the 3 GB that one job may take on the shared machines, and the
two-hart build reaches the same logic in each copy of the block.
The maximum build is left out, because its structure is that of the default
build.

Only files in ``rtl/`` count, not the checkers, the macro models or the
testbench. A line counts when Verilator instruments it, so continuous
assignments and generate branches that no tested build elaborates are not in
the figures. The branch figure counts the arms of every if, else-if, ``?:`` and
case statement. The targets are 90% of lines and 90% of branch arms. A line or arm
that no input can reach is listed in ``dv/coverage/exclusions.txt`` with its
reason, and an exclusion that matches nothing fails the run. The script prints
the figures of every file, the files that miss most first, and writes the
missed lines and arms to ``build/coverage/missed.txt``.

The cover points are cover properties in the bound checker
``rtl/checkers/flg_lsu_cover.sv`` and one in the atomics checker. Each must be
hit at least once in the merged run, or ``make coverage`` fails, unless
``dv/coverage/known_misses.txt`` lists it with its reason. A listed miss is
printed, and a listed point that is hit is reported so that it can leave the
list. The list of cover points, which the script reads, is
``dv/coverage/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Case
   * - ``c_replay_*``
     - A load pass that ends in each replay cause of the LQ: bank conflict,
       DTLB miss, L1 miss, no free MSHR, forwarding wait, dependence wait,
       split, cancelled, uncached and atomic, and a load that replays under the
       other alias index after the miss handling finds its line there
   * - ``c_mispredict_bank_conflict``
     - A way mispredict in the same cycle as a bank conflict
   * - ``c_split_second_fault``
     - A split load whose second part faults after its first part passed its
       checks
   * - ``c_inval_marks_two_loads``
     - An invalidation that arrives after the data of a load and before its
       commit while a younger load of the same line is already done, so both
       are marked
   * - ``c_marked_load_exposed``
     - An older load that completes and exposes a younger marked load of its
       bytes, which is then re-executed
   * - ``c_sc_reserve_evicted``, ``c_sc_fail_after_eviction``
     - The reserved line evicted by a conflicting fill, and the SC that then
       fails
   * - ``c_amo_aq_full_sb``
     - An acquire AMO that is the oldest operation while every store buffer
       entry is in use
   * - ``c_snoop_lockout_wait``, ``c_snoop_waits``
     - A snoop that waits for the lock-out window or a locked line, and one
       that waits for 8 cycles
   * - ``c_mshr_handover``
     - A load waiting for a free MSHR that takes one by direct hand-over

Unit suites
-----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Suite
     - What it shows
   * - ``unit_l1``
     - The L1 data cache and the miss handling with the L2 model at 16 MSHRs and
       8 ways and at 4 MSHRs and 4 ways: streaming misses, random loads and
       stores with snoops and aliases, a check for a second copy of a line after
       every line-state write, and the final memory. A second run of each seed
       checks the way predictors on a cold cache. Its first phase fills 64
       resident lines (two in each of 32 sets) while pipe 0 loads in every
       cycle, then runs 4,000 loads on both pipes in every cycle and allows no
       way mispredict in the last 2,000. Its second phase keeps the banks
       busy with resident loads on both pipes until the fill port turns
       urgent, and allows a
       mispredict only for a load granted while the port is urgent, so a
       load whose predictor read was skipped must not train its set with
       another set's row. Every load's data and hit way are checked.
   * - ``l2_model``
     - The L2 model with two behavioral L1s, including uncached accesses
       checked against the device log and each forbidden message.
   * - ``unit_pmp``
     - The CSR unit and the PMP check against a model of the privileged
       specification's rules: the reset table, then 400 random tables written
       one register at a time through the CSR port with a reset every 40,
       each probed with random accesses near its ranges at a random privilege
       and MPRV setting, and read back every 20 tables. Every CSR answer and
       every allowed or denied access must match, and at least one partial
       match, one write to a locked entry and one R=0 W=1 write must be
       probed.
   * - ``unit_amo``
     - The whole block at the minimum sizes with the L2 model and a directed
       core that runs one operation at a time: every AMO operation on words and
       doublewords against a reference, LR and SC pairs and SCs without a
       reservation, a younger load of the doubleword of an AMO or a failing
       SC, the faults of the atomics table that bare M mode can reach
       (misaligned, outside cacheable memory, and an error response), a snoop
       held by the lock-out window and the same snoop with no window, LR
       spinning against the other agent's store, read-read
       order exposed by an older load, a fence and an acquire AMO, the
       eviction of a reserved line, and a reset with a reservation, an open
       window and an AMO in flight.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs named in ``dv/formal/proofs_ci.txt``
and ``make formal-long`` those of ``dv/formal/proofs_long.txt``, the proofs
that take longer than CI allows. Each prints one line per proof, with its
wall-clock and CPU seconds, and a closing count, and runs four proofs at a time
(``FORMAL_JOBS``). A proof that fails, errors, is undecided or runs past its
time limit (600 s of wall clock, ``FORMAL_TIMEOUT``) counts as failed, and so
does a ``.sby`` file in ``dv/formal/`` that neither list names. A proof whose
name ends in ``_cover`` runs in cover mode and fails unless every cover
statement is reached within its depth. Each proof takes one unit (or the load
pipe with its forwarding unit, the SQ with its store buffer left open, or the
SQ with the store buffer inside it), places it in a small wrapper that
constrains its environment with the rules of the interface specification, and
tracks one freely chosen entry, byte or line place, so that the proof covers every choice
(the store-buffer proofs fix the byte's place within its word).
The full block does not fit a solver, so the properties are proved on the units
that own them, at the formal size of 4 SQ entries, 4 LQ positions, 4
store-buffer entries (``SB_ENTRIES``) with every entry usable and 2 MSHRs. Each
property also has a concurrent assertion in a bound checker (last column),
which runs in every simulation at the full size. For ``sb_store_once`` and
``sb_write_owned`` the checkers state the rule in the buffer's own terms
(same-line entries drain in program order, only owned entries drain, and the
L1 takes store writes only into lines in E or M) rather than per byte, and
``flg_sq_push_checker`` states the SQ's half of the committed-store
properties: every push into the store buffer is the oldest committed store
part not yet pushed, and the SQ holds no committed store only once every one
was pushed. ``flg_load_value_checker`` checks the load pipe's merge and alignment against
its own byte-by-byte merge and that a load writes back only with every byte
forwarded or read from the L1, and leaves the choice of store to
``flg_stlf_checker``. ``flg_mshr_bound_checker`` allows each MSHR 1,024 busy
cycles, not counting cycles in which the L2 owes it an answer, the coherence
channels or the L1 fill port hold a request back, or a snoop is in progress,
because the full-size L2 model answers in 40 cycles and 16 MSHRs share the
ports. ``flg_mshr_checker`` counts those waits as well, because it asserts
that every grant is acknowledged within 128 cycles of its last beat, the limit
of the L2 model. Like the L2 model, it leaves out the cycles in which the L2
holds ``srsp_ready`` low while a snoop response waits, and
``grant_ack_srsp_stall`` runs misses while the L2 closes that channel at a 70%
chance per cycle. It also asserts that every acknowledgement is released within
64 cycles of its fill's write, and the fill port's bounds of ``bank_arb_fill``
at every MSHR count, without the cycles in which a snoop read takes a bank. No checker states the per-port waits of ``mshr_surround``, which checks
both of its MSHRs rather than a tracked one. ``flg_mshr_entry_checker`` states
the parts of the MSHR bound that do not depend on the MSHR count: at most 3
cycles of an entry's own in each step, 63 in the completion, and 11 steps
between restarts at the tag probe. ``flg_sb_drain_checker`` follows the oldest
store-buffer entry and allows it 10 losses of its line and 31 cycles of its own
without a change of state or a bank write, not counting cycles in which an L1
port or the miss handling holds it back. ``flg_lq_wake_checker`` states the
rules of ``lq_replay`` for every entry, and leaves split loads out.

.. list-table::
   :header-rows: 1
   :widths: 18 30 16 16 20

   * - Proof
     - Property
     - Unit and size
     - Depth and engine
     - Checker in simulation
   * - ``stlf_select``
     - For each byte of a load that does not wait, the youngest older store to
       that byte in the SQ, else in the store buffer, supplies it, and with no
       such store the byte comes from the L1. A load whose youngest older store
       has no data waits. Each part of a split store is a store to its own
       word, and a store whose address resolves in the load's TLB stage counts
       as resolved.
     - ``flg_stlf``, 4 SQ entries, 16 store-buffer entries
     - Unbounded, k-induction at depth 2, smtbmc with bitwuzla
     - ``flg_stlf_checker``
   * - ``stlf_select_cover``
     - The same wrapper reaches a load that takes the tracked byte from a
       split store's second part, and one that takes it from a store whose
       address resolved in the load's TLB stage.
     - As above
     - Cover, depth 6, smtbmc with bitwuzla
     - ``flg_stlf_checker``
   * - ``load_value``
     - For the tracked byte of a load that writes back without a fault, the
       register holds the byte of the youngest older store to it that had
       resolved by the load's TLB stage, by either part of a split store or in
       that stage, taken from the SQ, else from the store buffer, and with no such store the byte's memory value when the
       L1 read it, with the sign or zero extension above it. No load writes
       back while that store's data is missing. A load whose older store to
       its bytes resolves between its TLB and DATA stages is in the DATA stage
       register that the ordering search reads, and no pipe stage holds a
       split part.
     - ``flg_load_pipe`` with ``flg_stlf``, 4 LQ positions, 4 SQ entries, 16
       store-buffer entries of which 4 are driven
     - Unbounded, k-induction at depth 6, smtbmc with bitwuzla
     - ``flg_load_value_checker``, with the choice of store left to
       ``flg_stlf_checker``
   * - ``load_value_cover``
     - The same wrapper reaches the top byte of a multi-byte load forwarded
       from the SQ, a byte forwarded from the store buffer, from a split
       store's second part and from a store resolving in the load's TLB stage,
       an L1 byte merged with forwarded bytes, the same after a way-mispredict
       re-read, a partial overlap that replays, and an older store that
       resolves between the load's TLB and DATA stages.
     - As above
     - Cover, depth 10, smtbmc with yices
     - ``flg_load_value_checker``
   * - ``load_value_split``
     - The property of ``load_value`` with split loads driven as well (the
       wrapper's ``SPLIT`` parameter). The tracked byte of a split load comes
       from the part whose word holds it and is placed above the first part's
       bytes when the second part holds it. The held first part belongs to the
       load whose second part writes back.
     - As ``load_value``
     - Bounded, depth 8, smtbmc with bitwuzla
     - ``flg_load_value_checker``
   * - ``load_value_split_cover``
     - The split wrapper reaches every cover of ``load_value_cover`` and a
       split load written back with the tracked byte in its first part and in
       its second part.
     - As above
     - Cover, depth 12, smtbmc with yices
     - ``flg_load_value_checker``
   * - ``sq_push_once``
     - Every push of the tracked byte into the store buffer carries the oldest
       committed store to that byte not yet pushed, so each committed store is
       pushed once and in program order. The push port also keeps every push
       rule that the store-buffer proofs assume (see the table of the join
       below).
     - ``flg_sq`` with every child but the store buffer, from the commit port
       to the push port, 4 SQ entries, the store buffer left open
     - Unbounded, k-induction at depth 3, smtbmc with bitwuzla
     - ``flg_sq_push_checker`` (``a_push_committed_in_order``)
   * - ``sq_push_reaches``
     - Once the SQ holds no committed store, every committed store to the
       tracked byte has been pushed.
     - As above
     - Unbounded, k-induction at depth 3, smtbmc with bitwuzla
     - ``flg_sq_push_checker`` (``a_committed_pushed``)
   * - ``sq_push_cover``
     - The same wrapper reaches two pushes of the tracked byte and the push of
       a split store's second part.
     - As above
     - Cover, depth 11, smtbmc with bitwuzla
     - ``flg_sq_push_checker`` (its count of compared pushes)
   * - ``sb_store_once``
     - A store reaches the L1 at most once and after every older store to its
       byte.
     - ``flg_sb``, 4 entries, all of them usable
     - Unbounded, k-induction at depth 4, smtbmc with bitwuzla
     - ``flg_sb_checker`` (``drain_order_p``)
   * - ``sb_store_reaches``
     - Once the buffer is empty, the youngest store to a byte is in the L1.
     - ``flg_sb``, as above
     - Unbounded, k-induction at depth 4, smtbmc with bitwuzla
     - ``flg_sb_delivery_checker``
   * - ``sb_cover``
     - The store-buffer wrapper reaches a write of the tracked byte after two
       stores coalesced, after a GetM grant, and after a loss of the line that
       followed an earlier write, and an empty buffer after two written stores.
     - ``flg_sb``, as above
     - Cover, depth 20, smtbmc with bitwuzla
     - ``flg_sb_checker`` (its count of probe and loss races)
   * - ``sb_write_owned``
     - The buffer writes and merges only into a line held in E or M.
     - ``flg_sb``, as above
     - Unbounded, k-induction at depth 4, smtbmc with bitwuzla
     - ``flg_sb_checker`` (``drain_owned_p``), ``flg_dcache_checker``
       (``a_store_write_owned``)
   * - ``sq_sb_store_once``
     - A write of the L1 that changes the tracked byte carries a committed
       store to that byte, younger than every store written to it before.
     - ``flg_sq`` with all its children, the store buffer among them, from the
       commit port to the L1 write port, 4 SQ and 4 store-buffer entries
     - Bounded, depth 14, smtbmc with yices (``make formal-long``)
     - ``flg_sq_push_checker``, ``flg_sb_checker``
   * - ``sq_sb_store_reaches``
     - Once neither the SQ nor the store buffer holds a committed store, the
       youngest committed store to the tracked byte is the last value written
       to it.
     - As above
     - Bounded, depth 14, smtbmc with yices (``make formal-long``)
     - ``flg_sq_push_checker``, ``flg_sb_delivery_checker``
   * - ``sq_sb_cover``
     - The same wrapper reaches a write of the tracked byte by a committed
       store, and one by a store that coalesced with an older store to its
       line.
     - As above
     - Cover, depth 14, smtbmc with bitwuzla
     - ``flg_sq_push_checker`` (its count of compared pushes)
   * - ``dcache_write_owned``
     - A data-macro write into the tracked line that is not a fill beat
       happens only while the line-state flops hold the line in E or M (the
       write turns E into M).
     - ``flg_dcache`` with its children, 4 ways and 128 sets, every data, tag
       and way-predictor macro a black box whose read data is free and whose
       enables are watched
     - Unbounded, k-induction at depth 2, smtbmc with bitwuzla
     - ``flg_dcache_checker`` (``a_macro_write_owned``,
       ``a_store_write_owned``, ``a_place_owned``)
   * - ``dcache_write_cover``
     - The same wrapper reaches a merge write and a whole-lane write of the
       tracked line.
     - As above
     - Cover, depth 8, smtbmc with bitwuzla
     - ``flg_dcache_checker``
   * - ``dcache_state_m``
     - A line becomes M only by a store write to it in E or by a state write
       of M from the miss handling after a grant.
     - ``flg_dcache_state``, 4 ways, 128 sets
     - Unbounded, k-induction at depth 2, smtbmc with bitwuzla
     - ``flg_dcache_state_checker``, and ``a_store_write_owned`` of
       ``flg_dcache_checker`` for the L1's write gate
   * - ``mshr_entry_bound``
     - An MSHR entry spends at most 3 cycles of its own in a step other than
       the completion and at most 63 in the completion, not counting cycles in
       which it waits for a grant, a tag probe answer, the L2, its grant
       acknowledgement or a writeback entry, and takes at most 12 steps in an
       allocation in which its line changes under it at most once.
     - ``flg_mshr_entry`` (one entry of any MSHR count)
     - Unbounded, abc pdr
     - ``flg_mshr_entry_checker`` (``a_step_own``, ``a_complete_own``,
       ``a_steps_bounded``), ``flg_mshr_progress_checker``
   * - ``mshr_entry_join``
     - The same, with every wait as long as the other parts of the MSHR bound
       prove it, and the acknowledgement of a store grant for an entry that may
       drain held until the store buffer reports the line used or 64 cycles
       after the fill is written.
     - As above
     - Unbounded, abc pdr
     - ``flg_mshr_entry_checker``, and the hold bound of ``flg_mshr_checker``
   * - ``mshr_arb_fair_2``, ``mshr_arb_fair_8``
     - The round-robin arbiter grants only a request and passes a requester
       that keeps asking over at most once for each other requester.
     - ``flg_mshr_arb`` at 2 and 8 requesters
     - Unbounded, abc pdr, tight
     - none
   * - ``coh_arb_bound``
     - A Get waits at most 7 cycles for the request channel, a PutM beat at
       most 5 and a grant acknowledgement at most 7 for the snoop response
       channel.
     - ``flg_coh_arb``
     - Unbounded, abc pdr, tight
     - none
   * - ``mshr_dc_arb_bound``
     - At 2 MSHRs an entry's tag probe is granted within 3 cycles and
       answered within 2 cycles of the grant, its victim choice is taken
       within 6, its state write within 4 and its fill beat within 14, only
       when it asks. A probe answer goes to the entry that sent the probe,
       and a writeback read is granted within 1 cycle and answered to its
       writeback entry.
     - ``flg_mshr_dc_arb`` with two ``flg_mshr_entry``
     - Unbounded, abc pdr, tight
     - ``flg_mshr_entry_checker`` (the waits are outside its own cycles),
       ``flg_mshr_dc_arb_checker`` (a probe answer comes in the cycle after
       the L1's take and goes to one owner, and a probe that is not taken
       stays on the port unchanged)
   * - ``bank_arb_fill``
     - A fill beat is taken at most 12 cycles after it is offered, and the
       fill port loses at most 4 cycles while it is urgent, however long it
       stays urgent.
     - ``flg_bank_arb``, 4 ways, with the load pipe stages and merge
       reservations registered as in ``flg_dcache``
     - Unbounded, abc pdr, tight
     - ``flg_mshr_checker`` (``a_fill_beat_wait``, ``a_fill_urgent_losses``,
       leaving out cycles in which a snoop read takes the banks of the fill
       beat's half)
   * - ``writeback_bound``
     - A line read offer lasts at most 4 cycles and a PutM at most 12, at most
       7 other entries' reads or PutMs go ahead of the tracked entry's, and a
       PutM's second beat follows its first directly.
     - ``flg_writeback``, 8 entries, one tracked
     - Unbounded, abc pdr (``make formal-long``), undecided
     - none
   * - ``mshr_surround``
     - Each MSHR is allocated only when idle and is granted a shared port
       (tag probe, victim, line state, fill, Get, wake, announce, done and
       acknowledgement) only when it asks, within 15 cycles. A granted tag
       probe is answered and a granted acknowledgement is sent within 15
       cycles, the L2 answers a Get within 23 cycles of its grant, and the
       block takes every L2 response when it comes.
     - ``flg_mshr`` with its children, 2 MSHRs, 4 LQ positions
     - Bounded, depth 24, smtbmc with yices
     - ``flg_mshr_bound_checker``, which bounds the busy time of each MSHR
       (1,024 cycles) rather than each wait, and the acknowledgement hold
       bound of ``flg_mshr_checker``
   * - ``mshr_bound_cover``
     - The same wrapper reaches both MSHRs busy, a secondary merge, a
       hand-over answer, an allocation for a store GetM, and MSHR 0 freed
       after more than 20 busy cycles.
     - As above
     - Cover, depth 26, smtbmc with yices
     - ``flg_mshr_bound_checker``
   * - ``mshr_busy_bound``
     - At 2 MSHRs every MSHR frees within 667 cycles of its allocation, the
       MSHR bound of the specification, with the waits of ``mshr_surround``
       asserted beside it.
     - ``flg_mshr`` with all its children, 2 MSHRs
     - Unbounded, abc pdr (``make formal-long``), undecided
     - ``flg_mshr_bound_checker``
   * - ``sb_drain_bound``
     - Every store-buffer entry leaves the buffer within 143 cycles of its
       allocation.
     - ``flg_sb``, 4 entries
     - Unbounded, abc pdr (``make formal-long``), not run
     - ``flg_sb_drain_checker``, which bounds the oldest entry's progress
       instead
   * - ``sb_drain_step``
     - The oldest entry changes its state or writes a bank at least every 16
       cycles.
     - As above
     - Unbounded, abc pdr (``make formal-long``), undecided
     - ``flg_sb_drain_checker`` (``a_oldest_progress``, 31 cycles of its own)
   * - ``sb_drain_losses``
     - The oldest entry loses its line at most 3 times while it is the oldest.
     - As above
     - Unbounded, abc pdr (``make formal-long``), undecided
     - ``flg_sb_drain_checker`` (``a_oldest_losses``, at most 10 losses)
   * - ``sb_drain_cover``
     - The drain wrapper reaches an empty buffer after a loss of a buffered
       line that followed a grant, and an entry that stays more than 12 cycles.
     - As above
     - Cover, depth 20, smtbmc with bitwuzla
     - none
   * - ``replay_bound``
     - The oldest ready load in the LQ is picked for a load pipe within three
       cycles.
     - ``flg_replay``, 4 LQ entries
     - Unbounded, abc pdr
     - ``flg_replay_checker``
   * - ``lq_replay``
     - A load of the tracked LQ entry that replays after a DTLB miss, an L1
       miss, a forwarding wait or a dependence wait keeps that wait in its
       entry and is ready again in the cycle after its wake (the refill of its
       DTLB miss, the fill of its MSHR, the data or address of its store, or
       the store leaving the SQ), also when the wake came in the pass's own
       cycle or its DATA stage. After a bank conflict, a split or a cancel the
       load is ready in the cycle after the pass. A load replayed more than 8
       times (``REPLAY_STARVE_LIMIT``) is starved, and a starved load that is the oldest ready one goes
       to pipe 0 unless pipe 0 is held for a split load.
     - ``flg_lq``, 4 entries, 4 SQ positions
     - Unbounded, k-induction at depth 4, smtbmc with yices
     - ``flg_lq_wake_checker``
   * - ``lq_replay_cover``
     - The same wrapper reaches a load made ready by a fill, a DTLB refill and
       a store, a fill wake caught in the DATA stage window, and a load
       replayed twice.
     - As above
     - Cover, depth 16, smtbmc with yices
     - ``flg_lq_wake_checker``
   * - ``line_tag_filter_search``
     - A lookup of a line that a valid slot holds always gets the full
       search, the filter asks for a search only on a lookup, and the
       comparators' operand is the lookup's line in a cycle that searches and
       last cycle's operand in any other.
     - ``flg_line_tag_filter``, 4 slots, 9-bit lines of which 7 bits fold
       into 3-bit tags
     - Unbounded, abc pdr
     - ``flg_line_filter_checker`` (``a_never_skips_match``,
       ``a_search_only_on_query``, ``a_operand_held``)
   * - ``line_tag_filter_sb``
     - The same properties at the store buffer's size.
     - ``flg_line_tag_filter``, 16 slots, 50-bit lines folded into 12-bit
       tags over 24 bits, one lookup
     - Unbounded, k-induction at depth 2, smtbmc with bitwuzla
     - As above

The wrappers assume these rules of the environment. A rule that several
wrappers share is written once, in an environment module of ``dv/formal/``
that each of them instantiates: ``flg_formal_start`` (reset in the first
cycle) for every wrapper of the SQ, store buffer, forwarding, load value and
replay proofs, ``flg_sq_view_env`` for the SQ and store-buffer views of
``stlf_select`` and ``load_value``, ``flg_sq_core_env`` for the SQ itself and
the core that the ``sq_push_*`` and ``sq_sb_*`` wrappers play,
``flg_sb_unit_env`` for the store buffer of the ``sb_*`` and ``sb_drain_*``
wrappers, ``flg_sb_l1_env`` for the model of the tracked line in the L1 that
the ``sb_*`` and ``sq_sb_*`` wrappers share, ``flg_sb_answers`` for the ties
of the store buffer's L1 and miss-handling answer ports, and
``flg_sb_push_rules`` for the store buffer's push port.

- ``stlf_select`` and ``stlf_select_cover`` (``flg_sq_view_env``): the SQ
  holds its valid entries from head to tail with each entry's wrap bit that of
  its position, and a load's recorded SQ tail lies between head and tail. A
  store address resolves only for a store in the queue, and each part only
  once. A part of a store becomes visible to forwarding only in the cycle
  after its address resolved without a fault or an uncached class, with the
  resolved word and bytes, and keeps them while its entry holds the same
  store. A second part is visible only beside its first. A part may disappear
  at any time, as both parts do when a second part faults. No store older than
  the load leaves the SQ between the load's TLB and DATA stages.
  Store-buffer entries are totally ordered, and the load's page offset is the
  same in both stages. A store that resolves while the load is in DATA or
  later is left to the load pipe, which replays the load.
- ``sq_push_once``, ``sq_push_reaches`` and ``sq_push_cover`` share one
  wrapper that plays the core (``flg_sq_core_env``), and ``sq_sb_store_once``, ``sq_sb_store_reaches``
  and ``sq_sb_cover`` one that plays the core and the L1. Both dispatch up to three stores or
  fences a cycle into free SQ entries, numbers every SQ operation in program
  order from 1 and uses the number as its ROB id and as every byte of a
  store's data, so a value in the L1 names its store. It issues each store
  address and each store data once, after dispatch, commits in order from the
  commit point only operations that completed without an exception (and
  stores whose data it issued), gives ``oldest_rob_id`` as the operation at the
  commit point, and flushes only uncommitted entries, in a cycle without
  commit or dispatch. Translation is bare, the DTLB hits or faults in the
  same cycle, the PMP is open in M mode and the PMA map is all cacheable
  memory, so uncached stores are not driven. No load, atomic, SFENCE.VMA or
  FENCE.I is dispatched, no ordering violation is reported, and at most 30
  operations are dispatched. In the ``sq_push_*`` wrapper the store buffer is
  left out and its push handshake is free. In the ``sq_sb_*`` wrapper the L1
  and miss handling follow the rules of the store-buffer wrapper below.
- ``sb_store_once``, ``sb_store_reaches``, ``sb_write_owned`` and
  ``sb_cover`` share one wrapper: the L1 answers a tag probe one cycle after taking it and
  a merge read likewise, finds a line only in its own set or the alias set, and
  places the tracked line in one set and way that no other line uses while it
  is held. A grant of the tracked line answers a GetM for it. A loss of the line
  reaches the store buffer in the cycle the L1 gives it up, and never falls
  between a merge read and its write, because the line is locked then. Another
  agent may write the byte after every loss. Uncached stores and grant errors
  are not driven, and at most 200 stores go to the tracked byte. The tracked
  byte is byte 5 of its word (``TRACKED_BYTE``), because the buffer handles
  every byte place of a word the same way once uncached stores are tied off,
  and a fixed place keeps the other seven out of the solver's cone. Its word,
  and so its line and bank, is free. Each store carries its number among the
  stores to the tracked byte as that byte's data, which is enough because the
  buffer moves data without looking at it. ``sb_cover`` narrows this further:
  the tracked word and its L1 place are zero, every store is a whole-word store
  to that word, grants and losses name only its line, no line is gained by a
  fill, no fence epoch starts, and the L1 and GetM ports are always ready. A
  cover reached under these rules is reached without them.
- ``dcache_write_owned`` and ``dcache_write_cover``: the load pipes are idle,
  because they only read the data macros. Every other request of the store
  buffer, miss handling and atomics is free, except that a merge write comes
  two cycles after its merge read was taken, to the same place and bank, and
  no merge read is offered in between. A state write that takes E or M away
  from a line comes two cycles after a tag probe of its set pair was taken, as
  a snoop's does, and never while the atomics hold a lock on the line or in
  the two cycles before.
- ``mshr_entry_bound``: an entry is allocated only when idle. Every shared port
  grants only a request and within two cycles, a tag probe is answered within
  two cycles, the L2 sends both data beats, or one upgrade grant, each within
  four cycles, a taken acknowledgement is sent within two cycles, a writeback
  entry holds the entry's line or its victim read for at most four cycles, and
  the line changes under the entry at most once an allocation.
- ``load_value`` and ``load_value_cover``: the SQ and store-buffer views and
  the resolving store are those of ``stlf_select``, from the same module, and
  only the first 4 store-buffer entries are driven. The L1 is a model of the data cache's load port with its timing:
  the read launches in the TLB stage, the tags compare in DATA, the word
  returns in WB, and a way mispredict re-reads one cycle after DATA. Tag hits,
  way predictions, bank conflicts, DTLB answers, MSHR answers and LQ fields
  are free. A read returns, for the tracked byte, the byte's memory value in the
  read cycle, and the memory value may change in any cycle. Split loads, LR,
  atomics, uncached data and PMP rules are not driven (PMP checks pass in M
  mode), and no pass crosses a word, so split stores are driven but split
  loads are not. ``load_value_split`` and ``load_value_split_cover`` use the
  same wrapper with passes that cross a word, and with the LQ's fields for a
  split load's replay (clean, slow, second-part fault and alias) free. The
  coherent value is thus the byte's value
  when the L1 read it. That a store's byte stays visible to forwarding in the
  store buffer in the cycle after its L1 write, which closes the window between
  the read in the TLB stage and the match in DATA, follows from the buffer
  retiring an entry a cycle after its last write and is not proved here.
- ``lq_replay`` and ``lq_replay_cover``: dispatch fits the free entries and
  never meets a flush, only a completed head load commits, one at a time and
  never beside a flush, and a flush keeps the loads older than its tail. A pipe
  reports at most one outcome for a load it carries (an issued or replayed entry), with an outcome code up
  to the uncached one, and the two pipes report different loads. Split loads
  and atomics are not driven. The wake events, hand-over answers, store
  events, predictor and uncached answers are free.
- ``mshr_surround``: the L1 takes each request of the fill port (tag probe,
  victim, line state, fill beat, line read) within two cycles and answers a tag
  probe and a line read in the cycle after it takes them. Victim ways, victim
  states, probe results and read data are free. The L2 holds one request at a
  time and takes a request within two cycles when it holds none. It answers a
  GetS with two beats of DataS or DataE, a GetM with two beats of DataM or with
  one upgrade grant, and the second beat of a PutM with its acknowledgement,
  each within four cycles. Neither a second beat nor a PutM acknowledgement
  carries an error. The L2 sends a response only in a cycle in which the block
  takes it, and the proof checks that the block always can. The snoop
  response channel takes a message within two cycles. Load lookups, hand-over
  requests, store-buffer GetMs and store-buffer uses are free, and every set
  they name takes its six low bits from its line, as the L1 index does. The L1
  names a busy MSHR's line as a victim at most once in an allocation, because a
  victimized line stays out of the L1 until that MSHR installs it. Snoops and
  uncached accesses are not driven. ``mshr_bound_cover`` runs in the same
  wrapper.
- ``mshr_entry_join``: the rules of ``mshr_entry_bound`` with every shared
  port granting within 15 cycles, a tag probe answered and an acknowledgement
  sent within 15 cycles, each L2 beat within 8 cycles of the grant, and a
  writeback entry holding the line or the victim read for at most 154 cycles.
- ``mshr_arb_fair_2`` and ``mshr_arb_fair_8``: requests and advances are free.
- ``coh_arb_bound``: the L2 takes a request and a snoop response within 2
  cycles. A PutM comes as two beats, the second offered from the cycle after
  the first is taken until it is taken, and a data snoop response the same way.
  At most one uncached access goes ahead of a waiting Get or PutM beat, and at
  most one snoop response message ahead of a waiting acknowledgement. Gets,
  PutMs and acknowledgements are otherwise free and may be withdrawn.
- ``mshr_dc_arb_bound``: the two entries are the RTL's, allocated only when
  idle, on lines of 4 bits whose set is their low bits. The Get, wake,
  announce and acknowledgement ports grant only requests, at any time, and the
  L2 answers a granted Get with two data beats or one upgrade grant, one entry
  a cycle. The L1 takes a fill beat within 12 cycles and loses at most 4
  cycles while the fill port is urgent, the bounds of ``bank_arb_fill``, and
  takes each other request within 2 cycles, answers a probe
  and a line read in the next cycle, and names victims in the victim set. Snoops are not
  driven and a writeback entry is always free, because the wait for one is its
  own term of the bound.
- ``bank_arb_fill``: a fill beat is held until taken. The fill port turns
  urgent after 8 lost cycles since it last stood empty and stays urgent until
  it empties, as the MSHR port arbiter makes it, and a new beat may follow
  every take. A load in the TLB
  stage follows a grant of its pipe in the cycle before, and a re-read follows
  a load in the DATA stage of the cycle before, on the same bank. A merge
  reservation follows a merge read taken one and two cycles before, and the
  store buffer offers no merge read in the two cycles after one is taken.
  Snoop reads are not driven. Every other request, urgent or not, is free.
- ``writeback_bound``: allocation only when an entry is free, a line read
  granted within 2 cycles and answered in the next, a PutM beat taken within 5
  cycles, and a PutM acknowledged once, the tracked entry's within 8 cycles of
  its second beat. Other entries' acknowledgements may wait for ever, because an
  entry that waits for one asks for no port.
- ``mshr_busy_bound``: the rules of ``mshr_surround``, with every line the
  environment names narrowed to two set bits and two tag bits
  (``LINE_MASK``), and every register without a reset starting at zero
  (``setundef -init -zero`` in its script). Both keep the proof's state small.
  The second assumes that no such register is read before it is first
  written, which has not been checked register by register.
- ``sb_drain_bound``, ``sb_drain_step``, ``sb_drain_losses`` and
  ``sb_drain_cover`` share a wrapper of their own. The L1 takes each tag probe,
  lane write and merge read, and the miss handling each GetM, within two
  cycles. Probes and merge reads are answered in the next cycle, a probe from
  its own set or the alias set with a free result, except that a line lost
  since its last grant is not found in E or M. The miss handling grants each
  GetM within seven cycles and grants only a line with a GetM out. A line is
  lost only while it is held, at any time, except from a grant that answers a
  GetM sent for an entry that may drain until the buffer reports that entry
  used, or 41 cycles (the MSHR's hold of 64 cycles from the fill's write
  less its install and its wake), so the
  number of losses is not limited by the environment. Pushes name 8 lines
  (three line bits), and registers without a reset start at zero, as in
  ``mshr_busy_bound``. Uncached stores and grant errors are not driven, and
  the fence epoch and SQ-drained inputs are free. The wrapper also asserts
  that a GetM always finds a free slot in its record of GetMs out, so the
  record never drops a request.
- ``replay_bound``: the LQ head moves forward by at most three entries a cycle
  and never past a ready load, a picked load is not ready for the next four
  cycles (its pass through the pipe), a starved load stays starved while it is
  ready, and the head stays ROB-oldest until it moves.
- ``line_tag_filter_search`` and ``line_tag_filter_sb``: none. The slots,
  their lines and the lookup are free in every cycle, and the held operands
  power up free.

``stlf_select``, ``dcache_state_m``, ``mshr_entry_bound``, ``replay_bound``,
``load_value``, ``lq_replay``, ``line_tag_filter_search``,
``line_tag_filter_sb``, ``sq_push_once``,
``sq_push_reaches``, ``sb_store_once``, ``sb_store_reaches`` and
``sb_write_owned`` are unbounded. The bounds of the first four are
tight: the proof fails with the bound one lower. The induction of
``load_value`` and ``lq_replay`` closes only with a few facts of the design
stated beside the property and proved with it: no pipe stage holds a split
part, the recorded wait of the tracked load is the wait in its entry until the
entry is ready, the LQ's own replay count covers the replays seen, and exactly
the entries from head to tail are in use with the wrap bits of their
positions.

``load_value`` runs with bitwuzla, with which its induction closes at k = 6.
With split stores and the resolving store driven, smtbmc with yices is still
in the base case at step 6 after 445 s. ``load_value_split`` is bounded. Its
k-induction at depth 6 passes the base case and fails the induction step, on
a state in which the second part that writes back belongs to another load
than the held first part, also with facts that tie the wrapper's record of a
held first part to the pipe's (same load, same offset, and the expected byte
once the part is done). Ruling that state out needs such a fact for every
pipe stage that can hold a second part, and the wrapper has none. The bound
of 8 cycles holds the writeback of a split load, which the cover run reaches
at step 6 with the tracked byte in either part. The same check passes at
depth 9 in 323 s of ``make formal`` with two proofs at a time, past the 5
minutes that a proof of that list may take, and at depth 10 in 292 s alone.

The MSHR bound of the interface specification (Miss and drain bounds) is
proved in parts, one for each unit that an MSHR waits on, at 2 MSHRs. The
table below names, for each assumption that a part makes at a port between
units, the proof that asserts it, or why none does. ``mshr_entry_join`` runs the
one-entry proof with every port wait allowed up to 15 cycles, each L2 beat up
to 8 cycles after the grant and the writeback waits up to 154 cycles, which
covers every wait that the other parts prove. Under these it shows that an
entry spends at most 3 cycles of its own in a step other than the completion,
at most 63 in the completion, and takes at most 12 steps, and it asserts that
the acknowledgement of a store grant for an entry that may drain is held until
the store buffer reports the line used or the hold ends. ``mshr_dc_arb_bound``
runs the two real entries on the L1 port arbiter, so their requests behave as
the entries make them, with the lines narrowed to 4 bits. The sum of the
waits along the longest path is 667 cycles, as the specification gives.

.. list-table:: Assumptions at unit ports and the proofs that assert them
   :header-rows: 1
   :widths: 34 22 30 14

   * - Assumption
     - Made by
     - Asserted by
     - Status
   * - A port grants an entry only what it asks for
     - ``mshr_entry_join``
     - ``mshr_arb_fair_2`` (``a_grant_request``) for the Get, wake,
       announce and acknowledgement arbiters, ``mshr_dc_arb_bound``
       (``a_*_grant_request``) for the L1 ports
     - Proved
   * - A tag probe is granted within 3 cycles and answered within 2 cycles of
       the grant
     - ``mshr_entry_join`` (15 and 15)
     - ``mshr_dc_arb_bound`` (``a_probe_wait``, ``a_answer_wait``,
       ``a_probe_answer``)
     - Proved
   * - A victim choice is taken within 6 cycles once a writeback entry is free
     - ``mshr_entry_join`` (15)
     - ``mshr_dc_arb_bound`` (``a_victim_wait``)
     - Proved
   * - A free writeback entry is found within 142 cycles
     - ``mshr_dc_arb_bound`` (free entry tied high)
     - Argued from the writeback stay: at 2 MSHRs a freed entry goes to one of
       the two victim choices
     - Not proved
   * - A state write is granted within 4 cycles, a fill beat within 14
     - ``mshr_entry_join`` (15)
     - ``mshr_dc_arb_bound`` (``a_state_wait``, ``a_fill_wait``)
     - Proved
   * - A Get and an acknowledgement are granted within 15 cycles
     - ``mshr_entry_join`` (15)
     - ``mshr_arb_fair_2`` (``a_passed_over``: passed over at most once) with
       ``coh_arb_bound`` (``a_get_wait``, ``a_ack_wait``: at most 7 cycles a
       grant)
     - Proved
   * - A wake and an announcement are granted within 1 cycle
     - ``mshr_entry_join`` (15)
     - ``mshr_arb_fair_2``, because both arbiters advance in every cycle in
       which they grant
     - Proved
   * - A hand-over answer is granted within 15 cycles
     - ``mshr_entry_join``
     - ``flg_mshr_alloc`` has no proof of its own
     - Not proved
   * - A granted acknowledgement is transferred within 1 cycle
     - ``mshr_entry_join``
     - ``coh_arb_bound`` (register stage) with the L2's snoop response bound
     - Specification of the L2
   * - The L2 answers each beat of a Get within 8 cycles of the grant
     - ``mshr_entry_join``
     - The L2's bounds in the specification, with the arbiter's register
     - Specification of the L2
   * - A writeback entry holds the line, or the victim read, at most 142 and
       38 cycles
     - ``mshr_entry_join`` (154)
     - ``writeback_bound`` (``a_offer_cycles``, ``a_put_cycles``,
       ``a_reads_ahead``, ``a_puts_ahead``)
     - Undecided
   * - The line changes under the entry at most once an allocation
     - ``mshr_entry_join``
     - Argued: without snoops only a victim take of the line touches it, and
       the line stays out of the L1 until the entry installs it
     - Not proved
   * - The L1 takes a fill beat within 12 cycles and loses at most 4 cycles
       while the fill port is urgent
     - ``mshr_dc_arb_bound`` (12 and 4)
     - ``bank_arb_fill`` (``a_fill_wait``, ``a_urgent_losses``), without snoops, with the load pipe
       stages and merge reservations as the L1 registers them
     - Proved
   * - The L1 arrays take any other request within 2 cycles and answer in the
       next cycle
     - ``mshr_dc_arb_bound``, ``writeback_bound``, ``sb_drain_*``
     - The bank arbiter's other ports and the tag-port claim of the L1 have no
       proof of these
     - Not proved
   * - A writeback read is granted within 2 cycles and answered to its
       reader in the next cycle
     - ``writeback_bound``
     - ``mshr_dc_arb_bound`` (``a_read_wait``, ``a_read_answer``,
       ``a_read_answer_id``)
     - Proved
   * - A PutM beat is taken within 5 cycles
     - ``writeback_bound``
     - ``coh_arb_bound`` (``a_put_wait``)
     - Proved
   * - A PutM's second beat follows its first directly
     - ``coh_arb_bound``
     - ``writeback_bound`` (``a_put_second``, ``a_put_first``)
     - Undecided
   * - At most one uncached access and one snoop response message go ahead of
       a waiting Get, PutM beat or acknowledgement
     - ``coh_arb_bound``
     - ``flg_uncached`` and ``flg_snoop`` have no proof of this. At 2 MSHRs
       neither is driven
     - Not proved
   * - No buffered line is lost between a grant for an entry that may drain
       and its use, for 41 cycles
     - ``sb_drain_step``, ``sb_drain_losses``, ``sb_drain_bound``
     - ``mshr_entry_join`` (``a_store_ack_held``) for the MSHR's hold, with
       the L2's rule of no snoop before the acknowledgement and the L1's lock
       of an installed line until the unlock
     - The hold is proved, the rest is specification
   * - A line is lost only while the L1 holds it
     - ``sb_drain_*``
     - The L1 sends a loss only on a snoop or victim take of a valid line
     - Not proved

``mshr_busy_bound`` states the whole busy time of both MSHRs (at most 667
cycles, the sum derived above) as one property beside the waits of
``mshr_surround``, with lines narrowed to 4 bits and registers without a reset
starting at zero. It is undecided, and so is ``writeback_bound``, which states
a writeback entry's stay in parts (known issues, Formal proofs).
``mshr_surround`` bounds the waits at 2 MSHRs with
allocation, secondary merges, the direct hand-over, victim reads and
writebacks between the two entries, and is bounded at 24 cycles. At that depth
the cover run reaches a store GetM (step 1), both MSHRs busy (step 2), a
secondary merge (step 3), a hand-over answer (step 7) and an MSHR freed after
more than 20 busy cycles (step 23). The MSHR count's simulated range stays 4
to 16. ``flg_mshr`` and its children elaborate at 2 for the proofs.

``dcache_write_owned`` is unbounded. It needs the invariants that the L1's
merge slot and probe registers match the wrapper's record of them, that the
line of a merge in flight stays in E or M until its write, and that a store
place the L1 recorded as owned holds its line in E or M, which the proof
asserts and proves too.

Committed-store delivery is proved in two parts that meet at the store
buffer's push port. The SQ's part (``sq_push_once``, ``sq_push_reaches``)
shows that the push port carries exactly the committed stores to the tracked
byte, each once and oldest first. The store buffer's part (``sb_store_once``,
``sb_store_reaches``) takes any sequence of pushes that keeps its push rules to
the L1, each store at most once and in order, with the youngest in the L1 once
the buffer is empty. The push rules are written once, in
``flg_sb_push_rules``. ``sq_push_once`` instantiates that module on the SQ's
own push port with its rules as assertions, so every rule is proved of the SQ.
The table lists each rule that the store-buffer wrapper places on its push
port and the assertion of ``sq_push_once`` that discharges it.

.. list-table:: Rules of the store-buffer wrapper on its push port
   :header-rows: 1
   :widths: 30 36 34

   * - Rule in ``flg_sb_formal``
     - Discharged in ``sq_push_once`` by
     - Match
   * - ``push_uncached`` is low
     - ``r_push_formed``: a push that is offered is cached
     - Exact, one rule text on both sides
   * - ``push_byte_mask`` is not zero
     - ``r_push_formed``: a push that is offered has a byte
     - Exact, one rule text on both sides
   * - At most 200 stores go to the tracked byte
     - ``r_push_numbered``: no pushed value of the tracked byte exceeds 200.
       The SQ's part dispatches at most 30 operations
     - Exact
   * - The pushed values of the tracked byte rise strictly, up to 200
     - ``a_push_numbered``: the n-th push to the tracked byte carries the n-th
       committed store to it. ``r_push_numbered``: the pushed values rise
       strictly, from 1 up
     - Exact, one rule text on both sides
   * - Reset in the first cycle
     - ``flg_formal_start`` in both wrappers
     - Exact
   * - ``push_valid``, ``push_word``, ``push_va_bit``, ``epoch_start`` and
       ``sq_drained`` are free, and a push may be withdrawn before it is taken
     - No assertion needed
     - Exact

The store-buffer wrapper takes its rules from ``flg_sb_push_rules`` in
assumption mode (``ASSUME = 1``), the same module that ``sq_push_once``
asserts, so the rules on both sides of the join are one text. Its numbering
rule is that the pushed values rise, with the last pushed value in place of
a store count, which is what the SQ's part proves of the ROB-ordered stores.
The byte place is not a port
rule. The SQ's part tracks any byte place, and the buffer's part byte 5 of a
word (``TRACKED_BYTE``), so the join at the other places rests on the buffer
handling every byte place alike.

The store buffer's part is unbounded, and so is ``sb_write_owned``. Their
induction closes at depth 4 with these facts of the buffer stated beside the
properties and proved with them: the age order of the entries is total and
transitive, a younger entry of the tracked line depends on every older one and
has issued no lane, every entry has a byte and is cached, the tracked byte of
an entry holds a store number no larger than the count of stores and larger
than the last written value until its lane is written, the lane write request
and the merge in flight match their entries, an entry is at the tracked place
only if it holds the tracked line and owns it, an owned entry of the tracked
line finds the line in E or M, the loss filter searches for every line the
buffer holds, both probe offers, the GetM offer and the probe in flight match
their entries, the head probe offer never names the entry in flight, the
merge write's word holds the tracked byte of its entry or else the byte in the
L1, and the byte in the L1 is the last written value or another agent's.
``sb_cover`` reaches a write after two stores coalesced and a write after a
GetM grant at step 10, an empty buffer after two written stores at step 16,
and a write after a loss of the line that followed an earlier write at step
19, so it runs to depth 20.

The store-buffer proofs above are safety properties, so none of them shows
that the buffer drains after a loss. The drain is split in the same way as the
MSHR bound. The oldest entry is never held back by a fence or an older store,
so the buffer drains when the oldest entry leaves within a bound, and each
entry then leaves within that bound times the number of entries ahead of it.
``sb_drain_step`` states that the oldest entry changes its state or writes a
bank at least every 16 cycles, and ``sb_drain_losses`` that it loses its line
at most 3 times while it is the oldest, with the losses free outside the held
acknowledgement of a grant for an entry that may drain. The hold is the MSHR's
(``a_store_ack_held`` of ``mshr_entry_join``), and the wrapper assumes it for
41 cycles after the grant. With these, the oldest entry would leave within
4 rounds of a tag probe, a GetM and its bank writes. Both properties are
undecided and run in ``make formal-long`` (known issues, Formal proofs).
``sb_drain_bound`` states the whole stay of every entry (at most 143 cycles)
in the same wrapper. The GetM leaves the store buffer from a register, which
adds one cycle to each of the oldest entry's 4 rounds, and an entry behind 3
others waits for 4 such stays, so 16 of the 143 cycles come from that
register. The proof has not been run in this environment.
``sb_drain_cover`` reaches an empty buffer after a loss of a buffered line
that followed a grant at step 12, and an entry in its 13th cycle at step 15,
so the drain wrapper's environment is not empty.

The SQ's part is unbounded too. Its induction closes at depth 3 with facts of
the SQ and its store-address pipe stated beside the properties and proved with
them: the SQ's pointers match the wrapper's, exactly the entries from head to
tail are in use with the wrap bits, ROB ids and kinds the wrapper gave them,
ids rise from head to tail, the committed stores not yet pushed are exactly
those from head to the commit point, a resolved store has a byte, its mask
starts at its offset, a split store's second word follows its first within the
page, the tracked byte of a store holds its id once the data has come, a store
covers the tracked byte exactly when a resolved part without a fault names it,
and every operation in the address pipe belongs to a live store that has not
completed. In the pipe, a split store's second part follows its first with
nothing between them, a part that has not resolved has not written its entry,
and the first part's recorded fault matches its entry. For the push rules,
``sq_push_once`` also states that every pushed id is below the id of every
store still in the queue and below the oldest committed store not yet pushed,
and that the rules' last pushed value is the highest pushed id.
``sq_push_cover``
reaches two pushes of the tracked byte at step 9 and the push of a split
store's second part at step 10.

The end-to-end proofs ``sq_sb_store_once`` and ``sq_sb_store_reaches`` check
the same property over the SQ with its store buffer in one wrapper, from the
commit port to the L1 write port, without the join at the push port. They are
bounded at 14 cycles and pass in 340 s and 95 s of wall time on a loaded
machine, and they run only in ``make formal-long``, because the CPU time of
``.ci/run`` is already past its aim. A committed store reaches the L1 at the
earliest in step 13 from reset, because the store buffer picks a lane write a
cycle before its request register takes it, and ``sq_sb_cover`` reaches that
step both for a single store and for a store that coalesced with an older one,
so that depth checks the first write of the tracked byte only.

``line_tag_filter_search`` passes in about 1 s. A copy of the filter that
searches on an unequal tag fails it. At the LQ's size (144 slots, 50-bit
lines, 12-bit tags over 24 bits) it does not finish within 10 minutes with
smtbmc and yices, so it runs at the small size, where the fold still has a partial top chunk and
unread line bits. ``line_tag_filter_sb`` proves the same filter at the store
buffer's size (16 slots, 50-bit lines, 12-bit tags) in 2 s with smtbmc and
bitwuzla, whose word-level reasoning sees that equal lines fold to equal tags.
A copy of the filter that shows the comparators every lookup line fails its
operand property, and the same copy built into the testbench stops
``figure_snoop_filter`` at cycle 405 on ``a_operand_held`` of the LQ's
store-address lookup. A copy of the LQ that passes a skipped store's word
offset to the search stops ``filter_races`` on the operand hold checker of
the store-address search. The store-buffer proofs also assert, at 4 entries, that the
loss filter searches for every line the buffer holds.


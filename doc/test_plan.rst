Test plan
=========

The block is verified at the top level by a behavioral core, a transaction-level
reference model, an L2 TLB and page-walker model and a directory-based MESI L2
model, all written from the interface and coherence specifications. The L1 data
cache and the miss handling also have a unit testbench of their own. Every test
runs on a fixed seed from random initial state with assertions on, and
``make test`` prints one line per test and a closing count. The test list is
``dv/tests/cases/top_tests.txt``, and a test that fails on the design is listed
with its reason in ``dv/tests/known_failures.txt`` and in the README.

The bound checkers in ``rtl/checkers/`` run in every test. Among their
assertions, a line filter of the load queue or the store buffer must never skip
a search that the full compare would match, and a queue entry's payload must
hold in every cycle after one without its write enable. At the end of a run
each line filter prints its lookups, full searches and true matches.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - What they show
   * - ``load_*``
     - Loads of every size and alignment over Sv39, Sv48 and bare mappings,
       three-wide dispatch, out-of-order issue, random flushes, faults with their
       cause and tval, aliases (VA bit 12), resets in mid-traffic, and
       backpressure on the L2 TLB and coherence channels, on the default,
       minimum and maximum builds. In ``load_reset``, ``store_reset`` and
       ``pmp_reset`` the first cycle after a reset carries only CSR accesses,
       because the core model writes the PMP before it dispatches, and in the
       bare M-mode reset tests an operation may be dispatched in that cycle but
       nothing checks that it is. The ``reset_first_*`` tests below check it.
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
       to one bank.
   * - ``mispredict_forward``, ``mispredict_fault``
     - A way mispredict followed on the same pipe by a fully forwarded or a
       faulting load.
   * - ``sfence_*``
     - A page remapped through its PTE, then SFENCE.VMA, with a younger load
       issued before the fence, with a DTLB miss outstanding across it, and with
       the L2 TLB answering from a stale entry before it acknowledges the fence.
   * - ``store_*``
     - Stores of every size and alignment mixed with loads, partial overlaps,
       forwarding with missing data, fences, flushes, faults, resets, snoops and
       evictions, and a flush that keeps a full store queue.
   * - ``stl_distance_*``
     - A store address and a younger load to the same bytes issued from -2 to +4
       cycles apart on both pipes, with and without the store data.
   * - ``mshr_handover_*``, ``miss_flush_*``
     - Many loads to few lines with stores between, and loads flushed right
       after their miss leaves the block, at 4 and 16 MSHRs. Every grant must be
       acknowledged and every MSHR free at the end.
   * - ``sb_snoop_*``, ``store_probe_loss*``
     - Invalidations and conflicting fills aimed at lines that the store buffer
       holds, with byte and halfword stores. The final L2 memory is compared with
       the reference model.
   * - ``store_miss_flood*``, ``store_upgrade*``, ``sb_snoop_upgrade*``, ``store_put_error*``
     - Store and load misses that compete for every MSHR, under a bound on how
       long a GetM may wait. Upgrades from S answered without data
       (``upgrade_pct``), and PutM acknowledgements with an error
       (``put_error_pct``). Every test checks that ``evt_store_error`` pulses
       once for each PutM or store GetM that met an error.
   * - ``race_*``
     - The races that the Murphi models found, each reached a stated number of
       times: an upgrade overtaken by an invalidation, a second snoop answered
       from one writeback entry, a store to a line whose grant acknowledgement
       is held for another operation, and an MSHR id taken again soon after an
       acknowledgement that waited for ``srsp_ready``.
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
       backpressure, snoops, flushes and resets. Every committed load, LR, SC and AMO result must match the
       trace, and so must the final memory of the data region.
   * - ``figure_*``
     - Printed figures: data-way reads per load (target at most 1.15), loads per
       cycle on the L1-resident trace (target at least 1.8), misses outstanding
       on the streaming workload (target at least 14), store misses outstanding
       on a memset, and replays per load behind a slow store. A figure never
       decides a test result.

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
       faulting accesses name.
   * - ``split_banks*``
     - Lone split hits, a split load meeting a load of the same bank in another
       set on the other pipe in the cycle of either part, a split load over two
       stores, and a slow split store or store with a younger load of either
       part.
     - Values match, at least one split hit writes back in t+5, and at least
       half of the pairs and of the younger loads meet their case.
   * - ``io_mix_*``, ``io_errors``, ``io_split_sv39``
     - I/O and non-cacheable loads and stores among cacheable traffic, fences
       (FENCE.TSO among them) and flushes, with error responses in
       ``io_errors``. Only ``io_split_sv39`` adds accesses that cross a
       doubleword, which fault outside cacheable memory.
     - An uncached read comes only for the oldest load, once, with its address
       and mask. Uncached writes come in commit order, one per store, with
       their data. ``nonspec_busy`` is high while an I/O load waits. The L2
       model's count of I/O accesses agrees. ``evt_store_error`` counts the
       stores that met an error.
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
       loop, with the predictor on and off (``lsuctrl.MDP_EN``).
     - Values match. Replays per load and ordering flushes per 1,000 loads are
       printed. With the predictor off no load may be tied (``evt_mdp_wait``
       stays 0), and with it on some load of the loop must be tied.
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
       hash, the LFST of pending stores, training on every ordering flush
       (new set, join, smaller number), and clears at reset, at an ``lsuctrl``
       write and every ``MDP_CLEAR`` times 1,024 cycles. ``evt_mdp_wait`` must
       equal the model's ties in every cycle whose dispatches are not within a
       few cycles of a clear, a training or a flush (the specification does not
       fix those cycles to the cycle). A tied load must never be flushed by its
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
     - Pair A is trained, then one of its stores waits 1,600 cycles for its
       address with ``MDP_CLEAR`` at 1. Behind it a chain of new pairs runs,
       each load flushed when its store's address arrives, so that trainings
       continue after the periodic clear. Each round also loads a word that no
       store writes with the load PC of the pair trained five rounds before.
     - The checks of the ``mdp_*`` row above. After the clear the LFST holds
       no store, so a load of a set trained after the clear is not tied to the
       store of pair A that still waits, although the first set trained after
       the clear has the same number as pair A's. Some such load must be
       compared while that store waits.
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
       that a load in flight reads is printed beside the figure.
   * - ``figure_snoop_filter_dropped``
     - Loads over 300 lines at one line offset of the data pages (two L1 sets),
       so nearly every line has been dropped when the other agent takes it,
       about once every 5 cycles.
     - Values match and full LQ searches stay at or under 25% of snoops, the
       target of the requirements.
   * - ``filter_races*``
     - Loads, stores and split loads over 4 lines with flushes and full
       dispatch, while the other agent reads or takes these lines about once
       every 4 cycles.
     - Every load value and the final memory match the model, and at least 20
       snoops and 20 store addresses to a line that an issued load reads fall
       in a cycle with a dispatch and 20 in a cycle with a load commit. The
       bound checkers assert that no filter skips a matching search.
   * - ``split_alias_first*``
     - Split loads that cross from line k to line k+1 of a page mapped at two
       names that differ in VA bit 12. Line k was loaded through the other
       name (the first part ends in the alias outcome), or line k+1 was (the
       second part does), or line k was never loaded (the first part waits for
       its fill while the second part hits). Default and minimum builds, and
       Sv48 in U mode.
     - Values match, and every line of the rounds is requested from the L2
       exactly once, so no alias outcome sends a request.

Program traces
--------------

The programs are in ``dv/tests/cases/programs``. They share one start code and
one memory map: code at 0x8000_0000, and data, read-only data and a 32 KiB
stack in one region from 0x8010_0000, which the default PMA map treats as
cacheable memory. Spike is not served by any package registry reachable here,
so QEMU's RISC-V user-mode emulator (Debian package ``qemu-user``) stands in
for it. ``scripts/program_traces.py`` compiles each program with
``gcc-riscv64-unknown-elf``, runs it in ``qemu-riscv64`` one instruction per
translation block with the register log on, and decodes each memory
instruction from the ELF. The address comes from the registers before the
instruction and the result from the registers after it. The script replays
every store and AMO on its own copy of the data region, checks every loaded
value against that copy, and checks the copy against the region that the
program writes to standard output before it exits. ``make test`` runs the
script first, and it rebuilds only the traces whose sources have changed.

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

The multi-hart top (``dv/tb/flg_tb_mh_top.sv``) instantiates four copies of the
block, each with its own behavioral core and L2 TLB model, around one shared L2
model. Every channel of the L2 model has random stalls and gaps, and the snoop
response channel of each hart is closed now and then for up to 8 cycles. A test
uses one to four of the harts. The list is ``dv/tests/cases/mh_tests.txt``, and
every test also fails on a protocol error flagged by the L2 model, an L2 TLB
port error, or a core check (a writeback or completion that does not match an
operation in flight, a wrong tail, an atomic's result on load pipe 1 or before
the atomic is the oldest operation).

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
   * - ``coherence_2h``, ``coherence_4h``, ``coherence_4h_amo``, ``coherence_2h_one_line``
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
       reference model

Coverage
--------

``make coverage`` builds the default and minimum builds with Verilator's
``--coverage-line`` and ``--coverage-user`` into ``build/coverage``, runs the
tests named in ``dv/coverage/tests.txt`` and the atomics unit bench with one
coverage file per run, and merges the files with ``verilator_coverage`` (the
lcov file is ``build/coverage/merged.info``). The list is short so that the run
fits in about 15 minutes. It was chosen from a coverage run of 80 single-hart
tests of every scenario on both builds, greedily by what each test added per
second, until it reached every line, arm and cover point that the long run
reached, and it adds the tests aimed at the cover points. The four-hart top is
left out, because its coverage build needs more memory than the shared machines
give it, so the atomics unit bench stands in for the four-hart atomics tests.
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
     - An acquire AMO that is the oldest operation while all 16 store buffer
       entries are in use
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
       every line-state write, and the final memory.
   * - ``l2_model``
     - The L2 model with two behavioral L1s, including uncached accesses
       checked against the device log and each forbidden message.
   * - ``unit_amo``
     - The whole block at the minimum sizes with the L2 model and a directed
       core that runs one operation at a time: every AMO operation on words and
       doublewords against a reference, LR and SC pairs and SCs without a
       reservation, a younger load of an AMO's address, every fault of the
       atomics table, a snoop held by the lock-out window and the same snoop
       with no window, LR spinning against the other agent's store, read-read
       order exposed by an older load, a fence and an acquire AMO, the
       eviction of a reserved line, and a reset with a reservation, an open
       window and an AMO in flight.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal/`` and prints one
line per proof and a closing count. A proof that fails, errors, is undecided or
runs past its time limit (600 s, ``FORMAL_TIMEOUT``) counts as failed. Each
proof takes one unit, places it in a small wrapper that constrains its
environment with the rules of the interface specification, and tracks one
freely chosen entry, byte or line place, so that the proof covers every choice.
The full block does not fit a solver, so the properties are proved on the units
that own them. Each property also has a concurrent assertion in a bound checker
(last column), which runs in every simulation. For ``sb_store_once`` and
``sb_write_owned`` the checkers state the rule in the buffer's own terms
(same-line entries drain in program order, only owned entries drain, and the
L1 takes store writes only into lines in E or M) rather than per byte.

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
       has no data waits.
     - ``flg_stlf``, 4 SQ entries, 16 store-buffer entries (fixed)
     - Unbounded, k-induction at depth 4, smtbmc with bitwuzla
     - ``flg_stlf_checker``
   * - ``sb_store_once``
     - A store reaches the L1 at most once and after every older store to its
       byte.
     - ``flg_sb``, 16 entries (fixed) with at most 3 in use
     - Bounded, depth 8, smtbmc with bitwuzla
     - ``flg_sb_checker`` (``drain_order_p``)
   * - ``sb_store_reaches``
     - Once the buffer is empty, the youngest store to a byte is in the L1.
     - ``flg_sb``, as above
     - Bounded, depth 8, smtbmc with bitwuzla
     - ``flg_sb_delivery_checker``
   * - ``sb_write_owned``
     - The buffer writes and merges only into a line held in E or M.
     - ``flg_sb``, as above
     - Bounded, depth 6, smtbmc with bitwuzla
     - ``flg_sb_checker`` (``drain_owned_p``), ``flg_dcache_checker``
       (``a_store_write_owned``)
   * - ``dcache_state_m``
     - A line becomes M only by a store write to it in E or by a state write
       of M from the miss handling after a grant.
     - ``flg_dcache_state``, 4 ways, 128 sets
     - Unbounded, k-induction at depth 2, smtbmc with bitwuzla
     - ``flg_dcache_state_checker``, and ``a_store_write_owned`` of
       ``flg_dcache_checker`` for the L1's write gate
   * - ``mshr_entry_bound``
     - An MSHR entry spends at most 63 cycles of its own in one step, not
       counting cycles in which it waits for a grant, a tag probe answer, the
       L2, its grant acknowledgement or a writeback entry, and takes at most 12
       steps in an allocation in which its line changes under it at most once.
     - ``flg_mshr_entry`` (one entry of any MSHR count)
     - Unbounded, abc pdr
     - ``flg_mshr_progress_checker``
   * - ``replay_bound``
     - The oldest ready load in the LQ is picked for a load pipe within three
       cycles.
     - ``flg_replay``, 4 LQ entries
     - Unbounded, abc pdr
     - ``flg_replay_checker``

The wrappers assume these rules of the environment:

- ``stlf_select``: the SQ holds its valid entries from head to tail with each
  entry's wrap bit that of its position, and a load's recorded SQ tail lies
  between head and tail. No store older than the load resolves or leaves the SQ
  between the load's TLB and DATA stages, because the ordering check owns a
  store that resolves then. Store-buffer entries are totally ordered. Split
  stores are not driven, because they never forward and are covered by the
  split tests.
- ``sb_store_once``, ``sb_store_reaches`` and ``sb_write_owned`` share one
  wrapper: the L1 answers a tag probe one cycle after taking it and
  a merge read likewise, finds a line only in its own set or the alias set, and
  places the tracked line in one set and way that no other line uses while it
  is held. A grant of the tracked line answers a GetM for it. A loss of the line
  reaches the store buffer in the cycle the L1 gives it up, and never falls
  between a merge read and its write, because the line is locked then. Another
  agent may write the byte after every loss. Uncached stores and grant errors
  are not driven, and at most 200 stores go to the tracked byte.
- ``mshr_entry_bound``: an entry is allocated only when idle. Every shared port
  grants only a request and within two cycles, a tag probe is answered within
  two cycles, the L2 sends both data beats, or one upgrade grant, each within
  four cycles, a taken acknowledgement is sent within two cycles, a writeback
  entry holds the entry's line or its victim read for at most four cycles, and
  the line changes under the entry at most once an allocation.
- ``replay_bound``: the LQ head moves forward by at most three entries a cycle
  and never past a ready load, a picked load is not ready for the next four
  cycles (its pass through the pipe), a starved load stays starved while it is
  ready, and the head stays ROB-oldest until it moves.

``stlf_select``, ``dcache_state_m``, ``mshr_entry_bound`` and ``replay_bound``
are unbounded. Each stated bound is tight: the proof fails with the bound one
lower. With the entry's step bound and step count, an MSHR entry frees within
about 12 x 64 of its own cycles plus its waits on other units and the L2. The
proof takes one entry, so it holds for any MSHR count. The MSHR count itself
cannot be set to 2, because its range is 4 to 16, and the allocation across
entries (``flg_mshr``) is not proved.

The store-buffer proofs are bounded at 8 cycles from reset (6 for
``sb_write_owned``), because deeper runs of the 16-entry buffer did not finish
within several minutes each. A run of ``sb_write_owned`` at 7 cycles passed in
about a minute once and ran past the 600 s limit on a fresh clone. Cover runs of the same wrapper reach the first
lane write of a store to the tracked byte at step 5 (also for two stores merged
in one entry) and an empty buffer after such a store at step 7, so the depths
cover one or two stores through probe, drain request, lane write and
retirement. It does not cover a GetM with its grant, or a loss of the line
followed by a second write.

Planned tests for parts not built
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it must show
   * - Misaligned and uncached accesses
     - Splits across lines and pages with the second half faulting, and I/O in
       order at commit.


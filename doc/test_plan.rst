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
       cause and tval, aliases (VA bit 12), resets in mid-traffic with an access
       in the first cycle after reset, and backpressure on the L2 TLB and
       coherence channels, on the default, minimum and maximum builds.
   * - ``latency``, ``bank_pairs``
     - Issue-to-writeback latency of a predicted hit (target 4), a way
       mispredict (target 5) and a forwarded load (target 4), and of two loads
       to one bank.
   * - ``mispredict_forward``, ``mispredict_fault``
     - A way mispredict followed on the same pipe by a fully forwarded or a
       faulting load.
   * - ``fault_flush_*``
     - A slow load holds the head while a younger load walks to a page whose
       walk faults. The younger load is flushed once the L2 TLB has answered,
       either while it waits or after it has claimed the fault, and the
       re-fetched load must trap with the cause and tval of the reference model.
       The test fails unless some flushed load had claimed its fault and its page
       was walked again.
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
   * - ``alias_handover_*``
     - Loads and stores through two names of each page that differ in VA bit
       12, more lines than MSHRs, at 4 and 16 MSHRs. The test fails unless an
       MSHR is handed directly to a load whose alias flip is set.
   * - ``sb_snoop_*``, ``store_probe_loss*``
     - Invalidations and conflicting fills aimed at lines that the store buffer
       holds, with byte and halfword stores. The final L2 memory is compared with
       the reference model.
   * - ``program_*``
     - Freestanding RV64GC programs in C and assembly: copies, overlapping
       moves and fills of odd sizes and alignments, string length and
       comparison, a sorted linked list with inserts, three sorts, a hash table
       with deletes, deep recursion, column walks over rows one L1 set apart
       that evict dirty lines, byte and halfword packing, misaligned
       accesses, and LR/SC and AMO loops. The core model replays each program's
       memory operations in bare M mode, out of order with random delays, also
       on the minimum and maximum builds, under backpressure, snoops, flushes
       and resets. Every committed load, LR, SC and AMO result must match the
       trace, and so must the final memory of the data region.
   * - ``figure_*``
     - Printed figures: data-way reads per load (target at most 1.15), loads per
       cycle on the L1-resident trace (target at least 1.8), misses outstanding
       on the streaming workload (target at least 14), and replays per load
       behind a slow store. A figure never decides a test result.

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
       printed.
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
     - Values match and at least 100 snoops arrive. Full LQ searches per
       snoop are printed against the target of at most 0.25, with the share of
       snoops to a line that a load in flight reads.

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

Planned tests for parts not built
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it must show
   * - LR spin against a store
     - Hart A spins on lr.w and a branch back while hart B releases the lock
       with a store. B's store completes within a bound and A then sees the lock
       free.
   * - SC and AMO forwarding
     - A younger load of the address of an SC that fails, or of an AMO, returns
       the memory value and never the operand.
   * - Two-hart litmus tests
     - Message passing with fences, CoRR, store buffering with fences, LR/SC,
       the two-hart epoch case and spin-on-flag under a cycle watchdog, and
       every counterexample in the variant table of the Flagler-LSU memory
       ordering model. A CoRR test puts a slow older load ahead of the two
       loads of one line, because the held grant acknowledgement otherwise
       hides the load queue's flush.
   * - An invalidation between a load's data and its commit
     - A younger same-address load already done is replayed.

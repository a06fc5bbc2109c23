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
     - The L2 model with two behavioral L1s, including each forbidden message.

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
   * - Misaligned and uncached accesses
     - Splits across lines and pages with the second half faulting, and I/O in
       order at commit.
   * - An invalidation between a load's data and its commit
     - A younger same-address load already done is replayed.

Test plan
=========

The block is verified at the top level by a behavioral core, a transaction-level
reference model, an L2 TLB and page-walker model and a directory-based MESI L2
model, all written from the interface and coherence specifications. The L1 data
cache and the miss handling also have a unit testbench of their own. Every test
runs on a fixed seed from random initial state with assertions on, and the
runner (``make test``) prints one line per test and a closing count.

The state column says whether the test exists and passes in the current tree.
The README's known-issues list names every test that exists and fails.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it shows
     - State
   * - Random loads
     - Loads of every size and alignment to random addresses over mapped pages,
       three-wide dispatch, out-of-order issue, random flushes, backpressure on
       the L2 TLB and coherence channels. Every committed value checked.
     - See the runner
   * - Translation and faults
     - Sv39 and Sv48 tables with every page size, faulting PTEs, non-canonical
       and bare-mode addresses, SUM, MXR, MPRV. Every cause and tval checked.
     - See the runner
   * - SFENCE.VMA remap
     - A page remapped through the page table, then SFENCE.VMA, then a load: with
       a younger load issued before the fence, with a DTLB miss outstanding
       across it, and with the L2 TLB answering from a stale entry before it
       acknowledges the fence (design review rows 7 and 16).
     - See the runner
   * - Mispredict then forwarded or faulting load
     - A way mispredict on a pipe followed one cycle later on the same pipe by a
       load that needs no data read (design review row 17).
     - See the runner
   * - Reset in traffic
     - Reset of the block with the L2 and L2 TLB models in mid-traffic, then an
       access in the first cycle after reset (design review row 9).
     - See the runner
   * - Load latency
     - Prints the issue-to-writeback latency on a predicted hit (target 4) and on
       a way mispredict (target 5).
     - See the runner
   * - Misses and hand-over
     - Many loads to few lines at 4 and 16 MSHRs, and loads flushed with misses
       in flight at 2 and 16 MSHRs (design review rows 2 and 3).
     - See the runner
   * - Streaming misses
     - One 8-byte load to each new 64-byte line, clean victims, 40-cycle L2.
       Prints the average number of misses outstanding (target at least 14).
     - See the runner
   * - Stores and forwarding
     - Dense same-address store and load traffic of every size and alignment,
       partial overlaps from several stores, forwarding with missing data,
       flushes and fences. Prints the forwarded-load latency (target 4).
     - See the runner
   * - Store-to-load distance sweep
     - Store address and a younger same-address load issued from -2 to +4
       cycles apart on both pipes (design review row 1).
     - See the runner

Planned tests for parts not built
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it must show
   * - LR spin against a store
     - Hart A spins on lr.w and a branch back while hart B releases the lock with a
       store. B's store completes within a bound and A then sees the lock free
       (design review row 14).
   * - SC and AMO forwarding
     - A younger load of the address of an SC that fails, or of an AMO, returns
       the memory value and never the operand (design review row 15).
   * - Two-hart litmus tests
     - Message passing with fences, CoRR, store buffering with fences, LR/SC,
       the two-hart epoch case and spin-on-flag under a cycle watchdog (design
       review rows 4 and 8).
   * - Misaligned and uncached accesses
     - Splits across lines and pages with the second half faulting, and I/O in
       order at commit.
   * - L1-resident trace
     - Two loads a cycle where possible, one store per four loads, random banks.
       Prints loads per cycle (target at least 1.8).

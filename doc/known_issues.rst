Known issues
============

This list holds every missed target, failing test, unproved property and
measured weakness of the block. Each item names the make target or test that
shows it. The README gives the figures that meet their targets.

Targets that are missed or not measured
---------------------------------------

- Timing at 2.78 ns is not shown. No full-block synthesis has finished on the
  current design. ``make synth`` was started twice on the design with the load
  queue's children on plain ports (the run that showed the modport fault took
  58 minutes and 13 GB and stopped at its final ``check -assert`` with 1,352
  nets of two drivers, which ``make elab`` now catches). The first run was
  stopped by the out-of-memory killer at 10.7 GB after 29 minutes, while
  simulations and proofs held the rest of the machine's 24 GB. The second ran
  for two hours, was still mapping its ninth kept module (``flg_dtlb``) with
  ABC, and was stopped so that the CI run could have the machine. Both ran on
  the design before the counting line filter of the LQ, whose bucket-map
  predecessor alone did not finish a Yosys synthesis in 10 minutes. The last
  run that finished, on a much older design, gave a worst setup slack of
  -0.39 ns (``make synth``).
- The per-unit area table of ``make synth`` (``scripts/area_report.py``, also
  run by ``make area``) has no figures, because no full synthesis finished.
  The units that the flow synthesized alone are in the README.
- No unit has been laid out. ``make pnr`` runs the stock flow on one unit
  (``UNIT=amo``, ``dtlb`` or ``dcache``) and was not run through detailed
  route. The L1 data cache has 153,738 cells and 130 macros after synthesis at
  8 ways (80,780 cells at 4 ways), which is about 46 GB of routing memory by the
  figure of 18 GB for 60,000 cells, so it cannot be laid out on these machines.
  The unit SDCs in ``syn/`` still use the block's own port budget (30% of the
  period as the maximum delay, 0 as the minimum) until ``syn/run_pnr.sh
  --budget`` can take the delays from a block netlist.
- ``figure_snoop_filter`` gives 24.8% full LQ searches per snoop against the
  target of at most 25%, so the margin is small.

Failing tests
-------------

These are listed in ``dv/tests/known_failures.txt`` and do not fail CI.

- ``mdp_clear_wait`` fails on the design with 2 errors (seed 6061914). The
  predictor model never compares a load of a set trained after the periodic
  clear, because every pair of the chain is dispatched within six cycles of the
  previous training, and one store completed a cycle later than the model
  expects. Whether the model or the design is wrong has not been found. Mutant
  row 47 stays a listed survivor until this test passes.

Formal proofs
-------------

- Committed-store delivery is proved without a bound in two parts that meet
  at the store buffer's push port (``sq_push_*`` and ``sb_store_*``). Their
  join is argued, not run: the store-buffer wrapper numbers the stores to the
  tracked byte itself, which stands for the SQ's ids only because the buffer
  moves data without looking at it. The SQ's part dispatches no loads,
  atomics, SFENCE.VMA or FENCE.I and maps all memory cacheable, and the store
  buffer's part drives no uncached stores or grant errors. The end-to-end
  proofs
  ``sq_sb_store_once`` and ``sq_sb_store_reaches`` are bounded at 13 cycles,
  which holds one write of the tracked byte, and were undecided after 60
  minutes, so they run only in ``make formal-long``, which has not finished.
- The store-buffer proofs track byte 5 of a word. The other byte places rest
  on the buffer handling every byte place alike, which is read from the RTL
  and not proved. ``sb_cover`` reaches its covers only with the narrowed
  environment of its cover run.
- The MSHR bound is proved in two parts that do not join. ``mshr_surround`` at
  2 MSHRs is bounded at 24 cycles, and its waits (grants within 15 cycles, the
  L2 answer within 23) are longer than those that ``mshr_entry_bound`` assumes
  of one entry. A writeback entry can hold an MSHR's line for more than 15
  cycles at 2 MSHRs. ``mshr_busy_bound`` states the whole busy time (at most
  255 cycles at 2 MSHRs) as one property on a model cut to 491 latches by
  4-bit lines and zero-started registers, and abc pdr left it undecided after
  12 minutes, so it runs only in ``make formal-long``.
- No proof shows that the store buffer drains after a loss. ``sb_drain_bound``
  states it as a bound of 127 cycles on every entry's stay, with GetMs granted
  within 7 cycles and at most one loss of a buffered line during an entry's
  stay, and abc pdr left it undecided after 9 minutes. It runs only in
  ``make formal-long``, and no bound checker states the drain bound in
  simulation yet. ``sb_drain_cover`` shows that its environment reaches a
  drain after a loss.
- The bounds of ``mshr_busy_bound`` and ``sb_drain_bound`` were not derived
  from a worst case, so either may also be too low.
- ``load_value`` covers no split loads or stores, atomics, uncached data or
  PMP rules, ties the forwarding unit's split-part and resolving-store inputs
  to zero, and uses 4 of the 16 store-buffer entries. ``stlf_select`` ties the
  same inputs to zero, so split-store forwarding and a store resolving in a
  load's TLB stage are covered only by simulation (``split_forward*``,
  ``stl_distance_*``).
- ``dcache_write_owned`` assumes that a state write taking E or M away comes
  two cycles after a tag probe of its set pair, and never on a line the
  atomics hold locked. This has not been checked against the snoop and
  miss-handling units.
- ``lq_replay`` does not cover MSHR-full, hand-over and uncached waits or split
  loads, and no cover reaches a starved pick.
- ``line_count_filter_search`` proves the counting filter of the LQ only. The
  store buffer's bucket-map filter is proved only at 4 entries, as an
  invariant of the store-buffer proofs that it searches for every line the
  buffer holds, and only for losses.
- A signal marked ``anyseq``, or an undriven interface signal, that a wrapper
  reads in several places gets an independent value at each read in the
  solver's front end, so assumptions on it do nothing. The wrappers drive
  every such input from a port.

Mutants
-------

- Rows 49 to 57 and 60 to 81 are left out of ``make mutants``. Rows 52 to 57
  and 60 to 81 have not had a full run (``dv/mutants/pending_rows.txt``). ``make mutants-all``
  runs them. A partial run on the RTL before they landed killed rows 54, 56, 60
  and 68, and rows 52, 61, 64, 65, 66 and 70 survived with no listing, so the
  whole table has more than two survivors without a proof. Row 64 changes
  only ``evt_lq_full_search`` in the cycle after reset, and a check of at most
  one full search per accepted snoop would likely kill it.
- Rows 58 and 59 left the table before they ran, because the lines they named
  in ``flg_dcache_probe`` were rewritten. Rows 80 and 81 were drawn in their
  place. Row 46 left the table because its line went with the old SSIT.
- Rows 49, 50 and 51 survived their test ``figure_snoop_filter`` on the
  current design, because their file is now the store buffer's filter only and
  the test measures the LQ's. They are left out of ``make mutants``
  (``dv/mutants/pending_rows.txt``) until a test of the store buffer's
  filter searches kills them, so the whole table holds more than two
  survivors without a proof.
- Row 28 is proved only up to the load queue and counts as a waiver, and row 47
  survives (see ``mdp_clear_wait``). These are the two waivers of ``make
  mutants``.

Timing paths known from reading
-------------------------------

- The store buffer's requests pass the atomics unit's port mux to the L1
  without a register. A register there costs one request every two cycles,
  because the buffer counts a lane as written only in the cycle the L1 takes
  it.
- The L1's store-write and merge gates still read line state through a wide
  mux indexed by registers. A version that gated them on registered losses of
  the last cycle was taken back, because ``dcache_write_owned`` fails with it.
- A store address resolving now feeds the load pipe's WB outcome, its cancel
  output and the LQ update in the same cycle, and its page offset feeds the
  TLB stage's no-read signal. These paths have not been timed.
- The line filters of the store buffer recompute their bucket maps from every
  entry each cycle.

Limits of the atomics and the load marks
----------------------------------------

- An LR completion names the oldest marked load whatever its address, and a
  downgrade of an owned line or an upgrade of a shared one marks loads as an
  invalidation does, so all three can cause re-executions that the read-read
  rule does not need. The LQ search for a line lost to an eviction or an
  upgrade passes the filter as a snoop's does, and ``evt_lq_full_search``
  counts only the searches for snoops.
- The read-read exposure check compares both parts of a completed split load
  with both parts of a load in WB. Its cost in area and timing has not been
  measured.
- A load is marked two cycles after the line state write that takes its line
  away, because loss notices leave the miss handling from registers and the LQ
  registers them again before its search.

Limits of the split path and forwarding
---------------------------------------

- A split load that misses in the L1 replays once before its miss is sent,
  because an MSHR is taken only after both parts have passed their checks.
- After a way mispredict of either part, a split load replays with its parts
  two cycles apart and writes back in t+6 or t+7 without a wakeup.
- A load in its re-read cycle after a way mispredict is still flushed when an
  older store resolves over it. No test targets this.
- In-pipe replays do not check whether the overlapping bytes came from a
  younger store, a load that meets an uncached or faulting store in the TLB
  stage waits or replays, and a completed split load uses the older of its two
  parts' oldest suppliers, which can cause a flush that was not needed.
- Loads that meet their store's address in the pipe replay and never train the
  dependence predictor, so a loop of them replays every round (1.125 replays
  per load in ``figure_slow_producer``).

Measured weaknesses
-------------------

- The store streaming figure counts busy MSHRs, and a store's MSHR stays busy
  while it holds the grant acknowledgement for the entry that drains first.
- The resident-trace figure of 1.845 loads per cycle is measured with the core
  model issuing the oldest ready load first. With the core model's random pick
  it is 1.75 to 1.78.
- Retrying a load that loses its bank in the AG stage in the next cycle lowered
  loads per cycle on the resident trace from 1.853 to 1.846.
- Registering the victim choice a cycle before the take lowered the streaming
  figure from 14.80 to 14.65, and registered port offers raised it again to
  14.83.
- The dependence predictor drops a training whose SSIT writes find the
  four-entry write queue full. Each training write takes a read and a write
  cycle. A load or store dispatched in a write cycle finds no set unless its
  entry has a queued write, and so does slot 2's when all three slots dispatch
  loads or stores in a read cycle.
- The counting filter of the LQ loses a count-down when two of its entries in
  one drain bank are rewritten in the same cycle, or when an entry is rewritten
  while it still holds its line. Those counts stay high, which is safe, until
  no entry is counted. After a flush the LQ searches for lines that are gone
  until the counts drain, at four entries a cycle.
- The way predictor's update buffer drops updates when both pipes leave it few
  free cycles. Predictions stay correct, only their accuracy falls.
- ``figure_way_reads`` rose from 1.083 to 1.098 reads per load with the in-pipe
  replays (target at most 1.15).

Corner cases found by reading
-----------------------------

- A DTLB fault kept for a page can be claimed by a wrong-path load. The real
  load then walks again and takes the fault later, which is slower but
  correct (``fault_flush_sv39``, ``fault_flush_sv48_min``).
- The direct MSHR hand-over of a load whose alias flip is set is rare
  (``alias_handover_min``, ``alias_handover_default`` fail unless it happens).

Verification gaps
-----------------

- The reset tests that run below M mode send only CSR accesses in the first
  cycle after a reset. The ``reset_first_*`` tests dispatch a load, store, LR
  or AMO, or I/O access in that cycle in bare M mode only.
- The dependence predictor model of ``mdp_*`` compares ``evt_mdp_wait`` only in
  cycles whose dispatches are not near a clear, a training or a flush.
- Spike in the ``spike`` package traps on misaligned accesses, so
  ``program_misaligned`` is traced in QEMU's user-mode emulator. Spike keeps an
  LR reservation across the same hart's own plain store.
- Only the default store-buffer size (``SB_ENTRIES`` of 16) is simulated.
- The interface specification does not say which address bits select a data
  bank, or which of a way-mispredict re-read and a new load wins a bank they
  both want. ``bank_pairs`` and ``mispredict_bank*`` take the bank from VA
  bits 5:3. ``mispredict_bank*`` check the lead load's writeback cycle and
  that a mispredict and a bank conflict are counted in one cycle, and
  ``mispredict_bank_predicted`` relies on the partial-tag collision that
  ``latency`` uses, which the specification does not give either.
- ``litmus_corr_inval`` sweeps an invalidation across two loads of one address
  but does not check which iterations met the window. ``inval_window`` checks
  the window on one hart, and its other agent changes no byte, so its value
  check cannot see a stale value. It checks the mark and flush rules instead.
- The flushed-miss and hand-over tests run at 4 and 16 MSHRs. The formal size
  of 2 MSHRs is not simulated.
- The bound checkers, which hold the concurrent assertions, are not read by
  ``make elab``, because Yosys does not take concurrent assertions.
- A file with a Verible syntax error passes the format check of ``make
  lint``, because Verible echoes such a file unchanged.
- Every lint waiver is in ``lint/verilator_waivers.vlt`` with its reason.

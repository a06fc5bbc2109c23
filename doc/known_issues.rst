Known issues
============

This list holds every missed target, failing test, unproved property and
measured weakness of the block. Each item names the make target or test that
shows it. The README gives the figures that meet their targets.

Targets that are missed or not measured
---------------------------------------

- Timing at 2.78 ns is not shown, because no full-block synthesis has
  finished on the current design. ``make synth`` was started three times on
  designs with the load queue's children on plain ports. The first was stopped
  by the out-of-memory killer at 10.7 GB after 29 minutes, while simulations
  and proofs held the rest of the machine's 24 GB. The second ran for two
  hours and was stopped while ABC mapped its ninth kept module
  (``flg_dtlb``). The third ran for 2 hours 22 minutes beside simulations and
  proofs on the other cores. ABC mapped the first eleven kept modules in about
  50 minutes, then spent 86 minutes (77 minutes of CPU) on the LQ's counting
  line filter (``flg_line_count_filter`` at 144 entries with four maps of 256
  counters) without finishing, and the run was stopped at 4 GB so that a unit
  layout could have the machine. Most of the kept modules, among them the LQ,
  the SQ and the store buffer, were still to be mapped. The store buffer (``flg_sb``) alone also spent more than 50 minutes
  in ABC in a unit synthesis on the loaded machine and was stopped. The
  counting filter and the store buffer are the first modules to restructure
  for synthesis time. The last run that finished, on a much older design, gave
  a worst setup slack of -0.39 ns (``make synth``).
- The L1 data cache synthesized alone misses 2.78 ns by 64.9 ps (TNS
  -101.2 ps, ``make unit-synth UNIT=dcache``). Every failing path runs from
  an input of the store port through the unit to an output
  (``store.write_ready``, ``load1.ag_grant``, ``store.merge_ready``,
  ``fill.read_ready``), under the interim budget that gives 30% of the period
  to each port, so how much of it remains in the block is not known.
- The DTLB synthesized alone misses 2.78 ns by 100.7 ps (TNS -464.9 ps,
  ``make unit-synth UNIT=dtlb``), at the miss ids that a lookup returns
  (``lookup1.miss_id``, ``lookup2.miss_id``), under the same interim port
  budget.
- The per-unit area table of ``make synth`` (``scripts/area_report.py``, also
  run by ``make area``) has no figures, because no full synthesis finished.
  The units that the flow synthesized alone are in the README.
- Only the atomics unit and the uncached path have been laid out
  (``make pnr UNIT=amo``, ``make pnr UNIT=uncached``). The README lists the
  units not laid out. A unit past about 50,000 cells even at its smallest
  build must be laid out one child at a time. The miss handling unit has
  63,172 cells at its smallest build (4 MSHRs, LQ 32, 4 L1 ways), half of them
  in its writeback entries (31,422). The L1 data cache has 80,780 cells at 4
  ways, and the store queue 310,656 at the default size. The dependence
  predictor (50,030 cells and 3 macros) was stopped after global route and the
  DTLB (47,371 cells) in global placement, because neither detailed route
  would fit in memory beside the CSR unit's. That route reached 7.3 GB for
  25,411 cells, so a unit of 50,000 cells is expected to need about twice as
  much.
- The L1 tag array (``make pnr UNIT=dcache_tags``, 656 cells and 64 macros
  after synthesis) was not laid out in two attempts. At 50% utilization macro
  placement stopped (MPL-0065), because the 64 macros with their 2 um halos
  take about 9,800 um2 of a core of 8,803 um2. At 25% utilization the flow
  reached clock tree synthesis with no setup violation, and hold repair found
  598 endpoints at the macros' write data and enable pins with a worst hold
  slack of -210 ps. It inserted 668 hold buffers and reached +0.4 ps, but
  detailed placement could not place 25 of the new buffers and output buffers
  (DPL-0036), so the run stopped.
- Every unit layout uses an interim port budget (30% of the period as the
  maximum delay, 100 ps as the minimum input delay, 0 as the minimum output
  delay), because ``syn/run_pnr.sh --budget`` needs the joined block netlist
  of ``make synth``. A child of a unit keeps this budget even then, because
  only the pins of a unit instance are timed in the block.
- The layout report counts a macro pin as reached when its net is routed and
  the pin has a pin access point. It does not check that the routed wire
  touches the pin's shape.
- No synthesized netlist has been run through a top-level test, or started
  from X in Icarus to show that every control output is known after reset.
- ``.ci/run`` took 4,322 s (72 minutes) on a fresh clone on 8 cores, against
  the team's aim of 45 minutes, with a unit layout and two unit synthesis runs
  beside it for about its first hour. The mutants (66 minutes for 75 rows) and
  the tests (72 minutes, the four-hart build alone 1,704 s) set the time. The
  limit of 120 minutes is met.
- ``figure_snoop_filter`` gives 24.8% full LQ searches per snoop against the
  target of at most 25%, so the margin is small.

Failing tests
-------------

No test of ``make test`` is listed in ``dv/tests/known_failures.txt`` at
this time.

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

- Row 71 survives ``store_backpressure`` and is the second waiver of
  ``make mutants``, which reaches the limit of two. It changes only the offset
  bits of ``srsp_addr`` on a grant acknowledgement, where the specification
  gives the field no meaning, so no check of the ports may reject it. Its
  miter proves the coherence arbiter equal on every other bit, and the step
  from the arbiter to the ports of the miss handling unit was checked by
  reading only. An eqy proof of the whole unit was stopped, because it splits
  the unit into about 26,000 partitions.
- Row 77 survives ``store_faults`` and is proved equivalent by a SymbiYosys
  miter of the store-address pipe at the default store queue size only. The
  miter assumes both copies power up in the same state, with reset in the
  first cycle.
- Row 80 is killed by ``store_evict_min`` on the current design, through the
  data cache checker's victim assertion (``python3 scripts/mutants.py run
  --ids 80``).
- Row 63 survives ``litmus_corr`` and is proved equivalent only with the
  out-of-range reads of its extra loop pass taken as zero (``--undef-zero``),
  which is how the language's X acts in that condition. Its eqy proof took 15
  minutes with two jobs on a loaded machine, and ``make mutants`` reruns it.
- Rows 58 and 59 left the table before they ran, because the lines they named
  in ``flg_dcache_probe`` were rewritten. Rows 80 and 81 were drawn in their
  place. Row 82 was drawn from the same file while the line of row 80 was
  gone, and it left the table when the registered victim row came back and
  removed its own line before it ran on that design. Row 46 left the table
  because its line went with the old SSIT.
- Row 28 is proved only up to the load queue, and the last step, from the
  load queue's inputs to its use of the forwarding flag, was checked by reading
  only. It is the first waiver of ``make mutants``.
- Rows 50 and 51 are proved equivalent at the store buffer's filter sizes only,
  because the store buffer is the filter's only user. Row 51's mutated file
  does not elaborate in slang unless its index-oob check is turned off, as the
  proof does.

Timing paths known from reading
-------------------------------

- The store buffer's requests pass the atomics unit's port mux to the L1
  without a register. A register there costs one request every two cycles,
  because the buffer counts a lane as written only in the cycle the L1 takes
  it.
- A store address resolving now feeds the load pipe's WB outcome, its cancel
  output and the LQ update in the same cycle, and its page offset feeds the
  TLB stage's no-read signal. These paths have not been timed.
- The line filters of the store buffer recompute their bucket maps from every
  entry each cycle.
- ``evt_data_way_reads`` is counted from the L1's bank grants of the same
  cycle, merge reads included. The count is registered, but its path still
  starts at the store buffer's request register and passes the port mux, the
  write gate and the bank arbiter before it reaches that register. It has not
  been timed since the register was added.
- ``evt_store_error`` leaves the block through an OR of two registers, and
  ``evt_uncached`` through a register gated by the reset. They are the only
  event outputs that are not driven straight from a flop.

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
  replays, and gives 1.117 on the current design (target at most 1.15).

Corner cases found by reading
-----------------------------

- A DTLB fault kept for a page can be claimed by a wrong-path load. The real
  load then walks again and takes the fault later, which is slower but
  correct (``fault_flush_sv39``, ``fault_flush_sv48_min``).
- The direct MSHR hand-over of a load whose alias flip is set is rare
  (``alias_handover_min``, ``alias_handover_default`` fail unless it happens).
- The L1 lets a store write or merge read through only at a set and way that
  the store port named in the cycle before, because it reads ownership from
  places recorded a cycle ahead. The store buffer names its next drain pick,
  and the atomics unit names its line while the buffer is empty, so in the
  block a request waits a cycle only when its place was not named. The L1
  unit bench names only its current place, so its writes wait a cycle after
  each change of set or way.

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

Known issues
============

This list holds every missed target, failing test, unproved property and
measured weakness of the block. Each item names the make target or test that
shows it. The README gives the figures that meet their targets.

Targets that are missed or not measured
---------------------------------------

- The SQ's ABC time in ``make synth`` depends on the load of the machine. It
  is 347 s in the run of the present join on a machine running nothing else,
  and was 1,350 s at a load of 12 to 22 in a run of the same SQ RTL, which ``make synth`` flags against its
  20-minute limit.
- The port budgets of ``syn/constraint.sdc`` (20% to 40% of the period by
  port group), against which ``make synth`` times the join, are the block's
  assumptions about the core, the L2 TLB and the cluster interface, not
  figures taken from them, because those are testbench models without timing.
- The mutant target of at most two waived survivors is missed. ``make mutants``
  passes with two waivers (rows 28 and 71, each proved only in part), but
  row 53 survives its test and is neither killed nor proved equivalent, which
  makes a third unresolved row. It is held out of ``make mutants`` in
  ``dv/mutants/pending_rows.txt`` and runs only in ``make mutants-all`` (see
  Mutants). The best figure is that of ``make mutants`` in the ``.ci/run`` of
  6372ab7: 63 rows killed, 9 proved equivalent and 2 waived.
- The unit runs of ``make synth`` keep each unit's default parameters, which
  equal the values of the default build, and pass only ``PIPE_INDEX`` to the
  load pipes. The join checks the direction and width of every pin, so a
  parameter that changes no port width (for example a PMA region) could differ
  between the top and a unit without a failure.
- Each way predictor's 16-entry update buffer makes it about 30,000 cells
  with 2,312 flops in the area table of ``make synth`` for the present join
  (implementation guide, Synthesis). With fewer entries and without the rule
  that lets buffered work take the macro ahead of the pipe's read, the buffer
  drops updates on the L1-resident trace, which then misses its figure. A
  smaller buffer with that rule has not been measured.
- 52 unit and child configs have a layout signed off on the present netlists
  and SDCs (README, Layout results). 7 configs have no layout on them:
  ``dcache_probe``, ``dcache_way_pred``, ``dcache_way_pred1``,
  ``lq_handover``, ``mdp``, ``sq_sb_data`` and ``sq_sb_read``. No layout of
  these has been run to its end on the present netlists and SDCs, so their
  routability and timing are not known.
- The LQ's pass results at the smallest build (``lq_results``) missed after
  two runs of ``make pnr UNIT=lq_results UNIT_SIZE=min``, both ended in
  detailed route with violations left. The best figure is 1 violation, a
  short on M6 between two port pins at the die's left edge, where the dense
  pin placement puts a pin on every track.
- The DTLB missed after two runs of ``make pnr UNIT=dtlb``: its detailed
  route ended the first iteration with 27,420 violations at 50% utilization
  and 24,956 at 40% (density 0.50), at a peak of 16.8 GB, mostly end-of-line
  keep-outs and shorts on M2. The best figure is 20,384 violations.
- The 20 ps of hold uncertainty in the block's minimum input delay
  (implementation guide, Port constraints) is a budget for the skew between
  the launching and the capturing sinks, not a figure of a clock tree,
  because the block's tree across the units and the core has not been
  built. Before placement the joined netlist has a hold slack of -5.4 ps
  (the timing step of ``make synth``) from ``satp_asid`` straight into the
  DTLB's flops, which the flow's hold repair of a layout pads, and the DTLB
  has no layout that meets.
- The forwarding unit (``sq_stlf``) cannot be laid out on these machines,
  even at the smallest build, because its 8,192 store-buffer line-data pins
  do not shrink with the SQ.
- Children that take whole entry arrays as ports are laid out with their pins
  on every track of two layers per edge, which real floorplans of these units
  would not need. Four LQ children are laid out only at the smallest build,
  and ``lq_results`` has no layout.
- The BC hold slacks of load pipe 1 (``load_pipe1``, +8.6 ps) and of the L1
  port arbiter of the miss handling unit (``mshr_dc_arb``, +9.6 ps) are under
  10 ps (README, Layout results).
- The extraction defines one RC corner, so BC hold is timed with nominal
  parasitics.
- ``make unit-synth`` of the LQ and the SQ at the smallest build writes the
  netlist and then stops in its own timing step, because the SDC's search
  for a reference clock sink finds none in plain OpenSTA. The cause of the
  empty search has not been traced, because ``make unit-synth`` is outside CI
  and the release checks, which time the LQ and the SQ in the join of
  ``make synth`` instead.
- Each unit and child SDC refers its delays to a clock sink of the unit's
  own tree, which stands for a block clock tree balanced across the units
  (implementation guide, Port budgets). That tree has not been built, so a
  difference in insertion delay between two units is not covered, only the
  skew inside the layout. The fast-corner minimum delays also apply at WC,
  where they are earlier than WC data would arrive, so hold repair at WC is
  pessimistic. Ports that no timed path reaches take fixed budgets, and the
  store buffer's line filter, which the flow merges into its unit, takes the
  interim budget on every port.
- The layout report counts a pin as reached when a routed shape of its net on
  one of the pin's layers, or a via on its two layers, touches the pin. It
  does not check that each net's wire is one connected piece.
- The netlist simulation method has limits: Verilator runs the netlist in
  two states as plain logic that Yosys made from the Liberty functions of the
  cells, not the platform's cell models, the bound checkers are left out, and
  the testbench's reads inside the RTL hierarchy are held at 0
  (implementation guide, Netlist simulation), so only ``latency`` among the
  tests is valid on the netlist.
- The Icarus compile of the whole joined netlist needs more than the default
  limit of 8 GB a step, so the reset check from X of ``make netlist-sim``
  fails unless you raise the limit (implementation guide, Netlist
  simulation). The unit netlists compile alone within the default limit.
- ``figure_snoop_filter`` meets the target of at most 25% full LQ searches per
  snoop with a small margin (README, Measured results). The filter is not what sets
  it, because nearly every search for a lost line finds a load holding the
  line. The share of snoops that meet a line a load holds sets the figure.
- Full LQ searches per snoop summed over every single-hart test of
  ``make test`` that sends snoops (check ``figure_snoop_sum``) meet the
  target of at most 0.25 with a small margin (README, Measured results).
  Tests that aim their snoops at lines that loads hold search on most of them
  (``sb_snoop_upgrade_min``, 690 snoops, and every snoop of ``inval_window``,
  ``flush_race_exposed`` and the ``expose_*_flush`` tests), and
  ``figure_sb_filter`` is above 0.25. No per-test target checks either of them. The multi-hart tops do not
  count the LQ's searches, so their snoops are not in the sum.
- ``.ci/run`` misses the aims of at most 30 minutes and 200 CPU minutes (so
  that it ends within 120 minutes on 2 cores). The last run, on a fresh clone
  of 6372ab7 with an empty HOME on an 8-core machine that also ran two to four
  layouts, took 47 min 48 s and 216.2 CPU minutes (test 107.4, mutants 84.8,
  builds 16.3). Its CPU minutes spread over 2 cores would take about
  108 minutes, if the jobs kept both cores busy throughout, but no run on
  2 cores has been made.
- The mutant rows take 84.8 of those 216.2 CPU minutes (the implementation
  guide, CI, splits them by build). Each row Verilates the
  whole top again and runs its test at ``-O0``, and a row whose mutant stops
  the commits runs to the testbench's watchdog of 10,000 idle cycles. The
  coverage instrumentation of the shared builds may make each row dearer,
  which has not been weighed against the builds and tests that sharing saves.
  No row has been moved to the minimum build, which Verilates only a few
  seconds faster, because each move needs a run that shows the row still
  killed there and its test passing unmutated there.
- The single-hart simulations run at about 200 cycles a second at ``-O0``
  (``store_random``, 1,720 cycles in 8.3 s), with the time spread over the
  model's evaluation functions and Verilator's small helper functions, which
  are not inlined at ``-O0``. A build at ``-O1`` would run faster, but every
  mutant row recompiles the large model files that its change reaches, so the
  mutants would cost more. The balance has not been measured.

Failing tests
-------------

- ``load_fault_mispredict_sv48`` fails its own reach count, not a data or
  protocol check: on its seed no page fault is written back by a pass that
  mispredicted its way. In the RTL a DTLB page fault resolves its pass in the
  TLB stage and the L1 makes no tag compare for a resolved pass, so only the
  access faults found in DATA (PMP and PMA) can meet a way mispredict, and no
  test aims at those. The load pipe checker expects t+5 only for a pass that
  returns data. No test fails with the earlier rule, which expected t+5 for
  fault outcomes too: 236 random Sv48 runs with 10% to 40% faulting
  operations on the RTL before that change reached no fault beside a way
  mispredict, because none of their good mappings reads a faulting page's
  frame.
- ``atomic_hold_window_merge_fills`` aims at the atomic hold corner under
  Found by design review (a store-buffer merge read of the held line written
  in an urgent spell, then an atomic's merge read in the same spell) and fails
  its reach counts. Its urgent spells last at most 21 cycles, and a
  store-buffer merge read becomes urgent, and so able to pass the urgent port,
  only after waiting 16 cycles, so no held-line slot is written in a spell.
  No hold or data check fails.
- ``atomic_hold_store_spell_min`` and ``atomic_hold_store_spell_min_seed2``
  fail their reach counts, 0 and 1 AMOs against 5. The count asks for 8 fill
  beats in the 12 cycles before an AMO starts, a rate that 4 MSHRs with a
  2-cycle L2 rarely give. No hold or data check fails. The three default-build
  tests of the same scenario pass, with 11 to 15 AMOs reached each.
- ``sb_drain_fill_stream_seed2`` fails its reach count, 5 stores against 10.
  A store counts when it commits at least 32 fill beats into a run of
  back-to-back fills and a snoop of its line arrives before the run ends, and
  the longest run of this seed is 88 beats. ``sb_drain_fill_stream`` reaches
  16 stores and passes. In neither test does a store lose its line while it
  is the oldest, so the case of the store-buffer merge flag under Found by
  design review is not shown to happen. No drain or data check fails.
- ``load_forward_error_region`` fails on the testbench's reference model,
  not on the design. The model expects an access fault on every load to the
  region whose reads the L2 model answers with an error and keeps no bytes
  that stores write there, so it cannot check a load whose every byte comes
  from an older store. Such a load sends no Get and writes the store's data
  back without a fault, as the interface specification gives (Where requests
  meet). Random tests that send loads and stores to that region pass only
  where no load is served wholly by forwarding from it.
- The ``io_mix`` scenario does not model a reset in its accounting of device
  reads and writes, so it cannot run with ``reset_at``. A device read made
  before a reset is counted again when the load executes again, and a request
  that the L2 model drops in the reset counts as sent but not performed. No
  test combines I/O accesses with a reset.

Formal proofs
-------------

- Committed-store delivery is proved without a bound in two parts that meet
  at the store buffer's push port (``sq_push_*`` and ``sb_store_*``).
  ``sq_push_once`` asserts on the SQ's push port every rule that the
  store-buffer wrapper assumes there, and the store-buffer wrapper takes the
  same rules as assumptions from the shared module ``flg_sb_push_rules``
  (table in the test plan), so the join is checked. One step is read from
  the RTL: the tracked byte sits at one fixed byte place, which stands
  for every place only because the buffer treats every byte place alike. The
  SQ's part dispatches no loads, atomics, SFENCE.VMA or FENCE.I and maps all
  memory cacheable, and the store buffer's part drives no uncached stores or
  grant errors. The end-to-end proofs ``sq_sb_store_once`` and
  ``sq_sb_store_reaches`` are bounded at 14 cycles, which holds one write of
  the tracked byte. They pass (``scripts/formal.sh`` on the list of
  ``make formal-long``, 340 s and 95 s of wall time on a loaded machine) and
  run only in ``make formal-long``, because the CPU time of ``.ci/run`` is
  already past its aim.
- The store-buffer proofs track byte 5 of a word. The other byte places rest
  on the buffer handling every byte place alike, which is read from the RTL
  and not proved. ``sb_cover`` reaches its covers only with the narrowed
  environment of its cover run.
- The MSHR bound (interface specification, Miss and drain bounds) is proved
  in parts that join,
  except that the writeback entry's stay is undecided (``writeback_bound``,
  abc pdr, ``make formal-long``), and these
  waits are assumed without a proof: the L1 arrays take a request other than a
  fill beat within 2 cycles and answer in the next, a writeback entry is free within 142 cycles,
  the hand-over answer is granted within 15 cycles, the line changes under an
  MSHR at most once in an allocation, and at most one uncached access or snoop
  response goes ahead of a waiting request in the coherence arbiter. The bound
  is for 2 MSHRs without snoops or uncached accesses. At other sizes only the
  per-step parts are checked, by ``flg_mshr_entry_checker`` in simulation.
- A grant acknowledgement waits behind every snoop response, so its wait, and
  with it the MSHR bound, is bounded only while the L2's snoops to the block
  are.
- The fill port's bounds (``bank_arb_fill``) leave snoop data reads out. The
  coherence protocol's cycle for each snoop read beat, and its count of read
  beats per snoop, are read from the bank arbiter's priority and the snoop
  unit's steps, not proved. ``flg_mshr_checker`` asserts the bounds in every
  test, without the cycles in which a snoop read takes the banks of the fill
  beat's half.
- The fill write bound of 2M + 14 cycles from a grant's last beat rests on the
  round-robin fill arbiter letting at most 2(M - 1) beats of other MSHRs go
  first, which ``mshr_arb_fair_8`` and ``mshr_dc_arb_bound`` show at 8
  requesters and at 2 MSHRs only. The cycles that the coherence protocol's
  budget leaves for the snoop response channel (18 at 16 MSHRs, 4 with snoops
  at their highest rate) are not proved at any MSHR count above 2, where the
  MSHR bound gives 16 cycles for the acknowledgement's grant and transfer.
  Simulation checks the 128-cycle limit and the 64-cycle release at 4 and 16
  MSHRs (``flg_mshr_checker``).
- The store-buffer drain proofs (``sb_drain_*``) assume that the L1 takes a
  merge read within 2 cycles. A merge read also waits while the fill port is
  urgent, for at most one busy spell of the port, and those wrappers do not
  model that wait.
- ``mshr_busy_bound`` states the whole busy time as one property on a model
  cut to 481 latches, with the MSHR bound as its bound. It is undecided. abc
  pdr gives no result in 30 minutes at a bound of 665 cycles, reaching frame
  25, and the proof has not been run at the present bound of 667 cycles. It
  runs only in ``make formal-long``. ``writeback_bound``, the writeback
  entry's stay in parts, gives abc pdr no result in 10 minutes.
- The store buffer drains under contention because of the held grant
  acknowledgement, and ``sb_drain_step`` and ``sb_drain_losses`` state the
  oldest entry's progress and losses with any number of losses of its line
  outside the hold. Both are undecided: abc pdr gives neither a result nor
  a counterexample in 10 minutes for the two together (frame 17), in 15
  minutes for ``sb_drain_losses`` alone (frame 11) and in 10 minutes for
  ``sb_drain_step`` alone (frame 10). They run only in
  ``make formal-long``. The drain bound therefore rests
  on the design rule and on ``flg_sb_drain_checker`` in simulation.
- A load of the same hart that fills the store buffer's line in E between a
  loss and the buffer's tag probe lets the probe take the line without a held
  acknowledgement, so the line can be lost again before a write. The design
  does not bound how often this repeats, only the timing of that hart's loads
  does. The drain proofs do not drive load fills, and ``flg_sb_drain_checker``
  allows the oldest entry 10 losses.
- ``sb_drain_bound`` states a bound of 143 cycles on every entry's stay, with
  the same environment as ``sb_drain_step``. It is listed only in
  ``make formal-long``, which has not been run on it in that environment, so
  the bound is unproved. The two properties from which its bound is derived
  (test plan, Formal proofs) are undecided there (above).
- ``load_value`` and ``stlf_select`` drive split stores and a store
  resolving in the load's TLB stage, but ``load_value`` covers no split loads,
  atomics, uncached data or PMP rules and uses 4 of the 16 store-buffer
  entries. Split loads are in ``load_value_split``, which is bounded at 8
  cycles (``make formal``). Its k-induction at depth 6 fails in the induction
  step, also with facts tying the held first part to the pipe's, so the
  unbounded proof over split loads is undecided (test plan, Formal proofs).
- The forwarding environment (``flg_sq_view_env``) lets a resolved part of a
  store disappear from the view in any cycle, which is wider than the SQ,
  where a part disappears only when its store leaves or its second part
  faults. A store that resolves while the load is in DATA or later is left to
  the load pipe's replay, which ``load_value`` checks but ``stlf_select``
  does not.
- ``dcache_write_owned`` assumes that a state write taking E or M away comes
  two cycles after a tag probe of its set pair, and never on a line the
  atomics hold locked. This has not been checked against the snoop and
  miss-handling units, because the proof's wrapper holds the L1 alone and no
  checker asserts that timing. In every test the L1 checker asserts only that
  a store write never lands in the cycle in which a state write takes its
  line out of E or M (``a_write_meets_state_owned``).
- ``lq_replay`` does not cover MSHR-full, hand-over and uncached waits or split
  loads, and no cover reaches a starved pick.
- ``line_tag_filter_search`` proves the LQ's tag filter at 4 slots with 9-bit
  lines and 3-bit tags only. At the LQ's size (144 slots, 50-bit lines) it
  does not finish within CI's time (test plan, Formal proofs). The end-to-end rule at the LQ's size, that the filter never skips a
  search for a line that a valid slot holds, is asserted by
  ``flg_line_filter_checker`` in every simulation. The same filter is proved
  at the store buffer's size (``line_tag_filter_sb``), and the store-buffer
  proofs assert at 4 entries that the filter searches for every line the
  buffer holds.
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
  reading only. The unit has no eqy proof, because eqy splits it into about
  26,000 partitions at the default sizes.
- Row 77 survives ``store_faults`` and is proved equivalent by a SymbiYosys
  miter of the store-address pipe at the default store queue size only. The
  miter assumes both copies power up in the same state, with reset in the
  first cycle.
- Row 63 survives ``litmus_corr`` and is proved equivalent only with the
  out-of-range reads of its extra loop pass taken as zero (``setundef -zero``
  in its SymbiYosys miter), which is how the language's X acts in that
  condition. The miter (``flg_lq_mark_miter`` in ``row63_lq_mark.sby``, named
  after the LQ marks that hold the picks) holds both copies of the exposure
  picks (``flg_lq_expose``) at the default LQ size, with the overlaps from the
  compare modules as free inputs, and assumes that they power up in the same
  state, with reset in the first cycle. ``make mutants`` reruns the proof.
  No other row changes that file, so it has no control row to run against
  the miter. A gate copy whose exposure register keeps loads that commit in
  the same cycle fails the miter, outside ``make mutants``.
- Rows 17, 46, 49, 50, 51, 58 and 59 are not in the table, because their
  lines are gone. Rows 80 and 81 are later draws that take the places of 58
  and 59. Row 19 follows its line in the way predictor's address select,
  which reads ``take_read`` where the draw read ``read_valid``, with the same
  fault, and its equivalence proof also compares the predictor's row-known
  output.
- Row 28 is proved only up to the load queue, and the last step, from the
  load queue's inputs to its use of the forwarding flag, was checked by reading
  only. It is the first waiver of ``make mutants``.
- Rows 83 and 87 are proved equivalent only with undefined bits set to zero,
  which is how the language and Verilator treat their out-of-range reads, and
  only at the LQ's size.
- Row 53 (the bank arbiter's ``merge_go``) is held out of ``make mutants`` in
  ``dv/mutants/pending_rows.txt``. Its test ``figure_resident`` takes no
  merge read, and the other tests that the row's listing names pass with the
  mutant, because a held merge read still goes out once its wait turns it
  urgent. It needs a test that bounds the merge wait. Until it has one, the
  mutant target is missed (see Targets that are missed or not measured).
- No row lies on the held-operand lines of ``flg_line_tag_filter`` (the
  held line's load and the operand select), because they carry no operator
  of the draw's fixed list. Rows 86 and 87, drawn from that file, lie on its
  other lines.

Timing paths known from reading
-------------------------------

Every path below lies in the present joined netlist, which meets 2.78 ns
at the slow corner before placement in the timing step of ``make synth``
(README, Measured results), so each has at least the join's worst setup slack
there. None has been timed after placement.

- The LQ's valid bits of the violation, the exposed marked load, the oldest
  marked load and the hand-over offer each see ``flush_lq_tail`` through one
  position compare, and the exposed load's valid bit and the oldest marked
  load's register also see ``commit_lq_count`` through a 4-to-1 select.
- The AG stage of each load pipe reads its entry fields through the issued LQ
  index, a 72-to-1 read after the issue port's 40% input budget, and checks
  the predictor's tie of a core issue, with the predictor's unregistered LFST
  lookup for a load issued in the cycle after its dispatch. The worst paths of
  the join start at ``ld_issue_lq_index`` and end at the tag macros' address
  pins.
- The L1's tag-port grant reaches the store buffer's two probe offers and the
  atomics unit's own probe late in the cycle, through the atomics unit's port
  mux, which has no register of its own.
- A resolving store's page offset feeds the TLB stage's no-read signal in the
  same cycle.
- The store buffer filter's decision selects the lookup operand of its line
  comparators, so it lies in series with the compares, as the LQ filter's
  does (Found by design review).
- ``evt_data_way_reads`` is counted from the L1's bank grants of the same
  cycle, merge reads included, and its path starts at the store buffer's
  request register.

Limits of the atomics and the load marks
----------------------------------------

- An LR completion names the oldest marked load whatever its address, and a
  downgrade of an owned line or an upgrade of a shared one marks loads as an
  invalidation does, so all three can cause re-executions that the read-read
  rule does not need. The LQ search for a line lost to an eviction or an
  upgrade passes the filter as a snoop's does, and ``evt_lq_full_search``
  counts only the searches for snoops.
- The read-read exposure check compares both parts of a completed split load
  with both parts of a load in WB. The whole compare (``flg_lq_expose_match``)
  is laid out and timed (``make pnr UNIT=lq_expose_match``, README, Layout
  results), but the share of the second parts in its area and timing is not
  measured, because no build leaves them out.
- A load is marked two cycles after the line state write that takes its line
  away, because loss notices leave the miss handling from registers and the LQ
  registers them again before its search.

Limits of the split path and forwarding
---------------------------------------

- A load in the WB stage, or a held first part, is matched against a store
  that resolves over it one cycle early, from the store's TLB stage, on the
  word within the page only. A load therefore also replays for an older store
  that resolves to an overlapping byte at the same page offset in another
  page. ``figure_page_offsets`` counts such loads (README, Measured results),
  an upper bound because a load that replayed for another reason in the same
  pass is counted too. The match stays on the page offset while that figure is
  at most 2%, and the test fails above it. For a load in the WB stage the same match trains the dependence
  predictor, so such a load can also be tied to an unrelated store until the
  next clear.

- A split load that misses in the L1 makes one more pass before its miss is
  sent, and one that mispredicts the way of either part writes back two or
  three cycles late without a wakeup (interface specification, Misaligned
  accesses).
- A load in its re-read cycle after a way mispredict is still flushed when an
  older store resolves over it. No test targets this.
- In-pipe replays do not check whether the overlapping bytes came from a
  younger store, a load that meets an uncached or faulting store in the TLB
  stage waits or replays, and a completed split load uses the older of its two
  parts' oldest suppliers, which can cause a flush that was not needed.

Measured weaknesses
-------------------

- While the fill port is urgent, no merge read is taken other than that of
  a held line whose bank the urgent beat leaves free, and the way predictors
  skip their reads, so that the fills' partial tags can be written. Once an
  urgent beat has lost a cycle, no load is granted a data bank until the port
  empties. A load that passes the AG stage in an urgent spell is predicted
  only from the ways that its predictor's update buffer holds, so it re-reads
  if it hits in another way. These rules cost a little on every figure that
  fills lines, and the streaming phase of ``unit_l1`` reads 1.05 data ways per
  load. Loads are held only after a lost beat, because holding them for the
  whole spell takes ``unit_l1`` below its streaming target, and the
  predictors skip their reads, because reading in every cycle of a spell
  takes the resident trace far below 1.8 loads per cycle.
- The store streaming figure counts busy MSHRs, and a store's MSHR stays busy
  while it holds the grant acknowledgement for the entry that drains first.
- ``figure_resident`` and its seeds issue the oldest ready load first
  (``full_issue=1``), so the loads-per-cycle figure holds for that pick only.
  No test runs the trace with the core model's random pick, which gives less
  than 1.8 loads per cycle on an earlier version of the trace.
- A load that loses its bank in the AG stage is retried in the next cycle,
  which costs a little of the resident trace's loads per cycle.
- The dependence predictor drops a training whose SSIT writes find the
  four-entry write queue full. Each training write takes a read and a write
  cycle. A load or store dispatched in a write cycle finds no set unless its
  entry has a queued write, and so does slot 2's when all three slots dispatch
  loads or stores in a read cycle.
- The LQ's tag filter searches for every line whose 12-bit tag a held line
  shares. Lines in one aligned 256 KiB block never share a tag, but lines
  further apart can (line addresses that differ in bits 0 and 12 only, or only
  in bits 24 and up, always do), so a working set spread over many such blocks
  passes more false searches than the workloads of the test list show. No
  test spreads its lines over many such blocks, so ``figure_snoop_filter``
  (README, Measured results) does not measure these searches.
- At the store buffer's 16 entries the filter with its held operand is only a
  little below the comparators that it gates. ``make filter-area`` gives 50
  flops, 887 cells and 120.6 um2 for the filter against 1,169 cells and
  155.3 um2 for the comparators, which read 800 line-address bits.
- The LQ's line filter holds 100 flops for its comparators' lookup operands,
  and the LQ line comparators hold none. The area step of ``make synth`` and
  ``make area`` (``scripts/area_report.py``) prints the filter of the present
  join (7,156 cells) and its two comparator instances (10,160 cells each,
  20,320 for both). It prints the flop comparison as ``MISS`` and the cell
  comparison as below, and neither line fails either target. The check is
  ``make filter-area`` (``syn/filter_area.sh``), which synthesizes the filter
  and the comparators each alone at 144 line slots and 2 lookups (7,441 cells
  against 20,191). It compares the filter's flops against the 7,200
  line-address bits that the comparators read from the LQ entries, and fails
  unless the filter is below the comparators in flops, cells and area. The 18
  flops that hold a resolving store's word offset, byte mask and SQ position
  sit in ``flg_lq_ordering`` and are counted by neither target.
- The way predictor's 16-entry update buffer drops an update only when it is
  full. Predictions stay correct, only their accuracy falls. No test counts
  the drops, because the buffer's drop flag reaches no event or checker.
  While 8 or more entries are taken, buffered writes and fetches take the
  macro ahead of the pipe's read, and a load whose read is taken is predicted
  only from the buffer. No test counts those loads either.
- In-pipe training ties more loads of page-aligned copies to older stores.
  ``figure_page_offsets`` ties 601 of its 1,353 loads (``make test``). The
  share that the in-pipe training adds is measured only on the RTL before the
  way predictor's present buffer rule, where the test ties 570 of 1,344 loads
  with 0.45 replays per load, a copy with the pipes' trainings held off ties
  288 of 1,361 with 0.30 replays per load, and with ``MDP_EN`` clear it
  replays 0.14 times per load (217 of 1,498). The copies reuse one load PC and
  one store PC, and once a round's load meets an older store of the same PCs,
  every later copy load waits for the last copy store.
- In-pipe replays add data-way reads, which leaves ``figure_way_reads`` at
  1.118 reads per load, close to its target of at most 1.15 (``make test``).
- Several small functions are written out in more than one RTL module
  instead of once in the package: the store buffer children's ``encode`` and
  ``oldest_of``, the L1 stages' ``line_valid`` and ``state_at``, the
  wrap-aware queue position add of the LQ, SQ and predictor, and the
  size-to-byte-mask case of the address generation and the split path. The
  coherence channels and the L2 TLB ports also pass down as flat ports
  through several units instead of interfaces. They are left as they are,
  because any change under ``rtl/`` needs a new ``make synth`` and new layouts
  of the units it reaches (the ``duplicates`` command lists them).

- The LQ sweeps (``lq_sweep``, ``lq_sweep_snoops``, ``lq_sweep_late_data``
  and ``lq_sweep_oldest_flush``) meet their replay and re-execute coverage on
  their seeds only because they close with two violations at the ends of the
  LQ and wraps in which every load misses. Without that closing stimulus their
  coverage on a fixed seed depends heavily on the design's timing.

Found by design review
----------------------

The parking of predicted loads at issue, the way predictor, the store
buffer's second tag-probe offer, the write gate's hold of a snooped set pair
and the atomic's merge read past an urgent fill port have had a design review
from the documents, which has been checked against the RTL by reading, with
no case run. The way predictor's update buffer, and its rule for a row that
the macro did not read for the load, have been checked against the RTL by
reading. That rule fixes the first-urgent-cycle case (design review, row 21),
which the way predictor phases of ``unit_l1`` cover. A review of that rule
from the documents alone gives the cases of design review rows 52 to 55, none
of which changes a loaded value. Rows 52, 53 and 55 are open and listed below.

The reviews of the held comparator operands, the fill port's bound, the
predictor's in-pipe training, the five changes above and the way predictor's
buffer rule give these cases, which the design does not fix. Each is a row of
the design review table with its status and the fix that would close it. The
fixes of rows 22, 23 and 51 are proposed there and have not been made.

- A store-buffer merge read of a held line that writes its slot in an urgent
  fill spell stops further merge reads until the port empties, so a later
  atomic in that spell can hold its line past 12 cycles. An atomic's merge
  read or write also waits while queued fill beats need its half of the
  banks. ``a_hold_bounded`` checks the hold in simulation. No test reaches
  the case (see Failing tests, and design review, row 20). The fix that the
  row gives would not close the case for an atomic that starts inside the
  window of an LR to its own line.
- While both pipes read in every cycle, a way predictor's buffer sits at 7
  entries, so every fill or training takes one or two of the pipe's reads
  for the buffer's write and fetch, and both predictors take every update.
  A load whose read was taken is predicted only from the buffer, and if it
  hits in another way it takes 5 cycles and cancels the next load of its
  pipe. Loads beside a miss stream lose throughput to this (design review,
  row 52), and no target of the requirements sets loads per cycle beside a
  miss stream. No test counts those loads.
- A buffered write of a load's own set takes that load's read and retires the
  entry, so the load is not predicted (row 53). Keeping the prediction would
  put a set compare ahead of the macro's write enable. Only the prediction is
  lost, and no test covers the case.
- Two lines of one set with the same partial tag make loads of one of them
  mispredict and train in every round, and pipe 0's training is taken
  first, so a line on pipe 1 can go untrained for as long as the loop runs
  (row 55). Loaded values are not affected, and no test covers the case.
- An urgent spell has no length bound while the port has not lost a cycle, so
  a store merge read can wait past the 41-cycle window that the store-buffer
  drain proofs assume (row 22). No test measures the wait, and the drain
  proofs model a merge read taken within 2 cycles.
- Once a store-buffer merge write has used its slot in an urgent spell, the
  flag that stops later merge reads clears only when the fill port empties.
  Misses of the same hart that keep one response beat a cycle arriving keep
  the port from emptying without a lost beat. The oldest entry of a line
  that needs a second merge read then gets nothing written before its held
  acknowledgement expires after 64 cycles, loses the line to another hart,
  and repeats this on every grant in the spell. Its losses are then not
  bounded by 10, and its drain waits for the hart's misses to stop (row 51).
  ``sb_drain_fill_stream`` and its second seed see no loss of an oldest
  store's line, but the ports do not show whether the case was met (see
  Failing tests).
- At 16 MSHRs with snoop reads at their highest rate, the fill and the
  64-cycle hold take up to 122 of the 128 cycles, so a snoop response that
  starts at an acknowledgement's release can push the acknowledgement past
  128 cycles under the L2's 2-cycle transfer premise (row 23). No test runs
  dense snoops with snoop response backpressure at 16 MSHRs.
- An SC or AMO resolving over a younger load trains the dependence predictor
  with the store set of whatever store last used its SQ entry. Only timing is
  affected (row 25), and no test or checker detects such a training.
- The LQ filter's pass signal lies in series with the line comparators on
  the path from ``flush_sq_tail``. It meets 2.78 ns in the join before
  placement (``make synth``), and an estimate from the filter and the
  comparators synthesized alone leaves about +460 ps on it at the slow
  corner. The whole path has not been timed in one placed netlist, because
  the block is laid out unit by unit (row 18).
- A skipped lookup leaves a filter's held operand at its value from before
  reset until the first lookup that the filter passes, so ``a_operand_held``
  would compare unknown values in a four-state simulator. The held value is
  never used before a pass, and only Verilator runs the checkers (row 19).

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
- A store write or merge read that the L1 holds off for its place still wins
  its data bank in that cycle's arbitration, because ownership is applied only
  to the store readies to keep its compare off the grant paths. A fill beat or
  line read of lower priority on that bank loses the cycle, and an urgent
  request held off this way also cancels a TLB-stage load of that bank.
- A load parked by the dependence predictor still makes its bank request in
  its AG cycle, so it can take a data bank from the load on the other pipe in
  that cycle. The request is left ungated to keep the tie lookup off the path
  from the issue port to the bank arbiter.

Verification gaps
-----------------

- The reset tests that run below M mode send only CSR accesses in the first
  cycle after a reset. The ``reset_first_*`` tests dispatch a load, store, LR
  or AMO, or I/O access in that cycle in bare M mode only.
- The dependence predictor model of ``mdp_*`` compares ``evt_mdp_wait`` only in
  cycles whose dispatches are not near a clear, a training or a flush.
  ``mdp_model_slow_producer`` dispatches its whole loop while in-pipe
  trainings go on, so every load that the block ties falls in a skipped cycle
  and none is compared. ``mdp_model_producer`` compares 60 tied loads with 3
  in-pipe trainings. The model predicts an in-pipe training from the core's
  issue cycles, so a training by a replayed or retried pass is not seen.
- ``store_errors_both`` reaches 203 cycles in which an error follows one of
  the cycle before, 62 of them after the other source's error, but never two
  errors in one cycle, because the response channel carries one response a
  cycle and the store buffer and the uncached path take the same time to
  count one. No GetM error is sent in it, since the error page is not cacheable.
  ``store_errors_getm_put_min`` sends store GetM errors beside PutM errors and
  counts two errors in one cycle once on its seed, but no check fails when a
  run does not reach that cycle.
- Spike in the ``spike`` package traps on misaligned accesses, so
  ``program_misaligned`` is traced in QEMU's user-mode emulator. Spike keeps an
  LR reservation across the same hart's own plain store.
- Only the default store-buffer size (``SB_ENTRIES`` of 16) is simulated,
  because the requirements fix the store buffer at 16 entries and give it no
  range to test.
- The LQ replay proof (``lq_replay``) ties the park ports off, so parked
  loads are checked in simulation only.
- The ports do not show which store-buffer entry takes a store, so
  ``sq_sweep_*`` cannot check that every entry coalesces. It fills the buffer
  in every round and stores two or three times to each line, and it checks
  only the values, the final memory and that committed stores back up in the
  SQ.
- ``mispredict_bank*`` check the lead load's writeback cycle and that a
  mispredict and a bank conflict are counted in one cycle, not the outcome of
  the load that meets the re-read. ``mispredict_bank_predicted`` relies on a
  partial-tag collision of two lines (the one that ``latency`` uses), which
  follows from the partial tag of the interface specification (Way
  predictor). The test does not check that the collision holds.
- The multi-hart dirtiness check (``dirty_check=1``) treats a line as
  possibly dirty from the dispatch of the hart's first store, SC or AMO to it
  until the end of the run, so a snoop of a line that the hart wrote and later
  holds clean in E again is not checked for a data answer. The random
  coherence tests store to every line early and run without the check.
- ``litmus_corr_inval`` sweeps an invalidation across two loads of one address
  but does not check which iterations met the window. ``inval_window`` checks
  the window on one hart, and its other agent changes no byte, so its value
  check cannot see a stale value. It checks the mark and flush rules instead.
- The flushed-miss and hand-over tests run at 4 and 16 MSHRs, the ends of the
  MSHR range that the builds test. The formal size of 2 MSHRs lies below that
  range and is not simulated.
- The bound checkers, which hold the concurrent assertions, are not read by
  ``make elab``, because Yosys does not take concurrent assertions.
- A file with a Verible syntax error passes the format check of ``make
  lint``, because Verible echoes such a file unchanged.
- The specification bounds a snoop answer and the store buffer's GetM after
  commit without giving a figure, so the contention bounds of
  ``sb_contention_*`` and ``litmus_*_contended`` budget each at the L2 model's
  stall limit of 256 cycles. Their issue allowance of ``issue_delay`` + 2
  cycles for each instruction is the core model's typical rate, not a bound,
  because the core model issues at random. The bounds are far above the run
  times (each hart of ``sb_contention_same`` finishes 300 stores in 420 to 470
  cycles against a bound of 316,759), so only a livelock reaches them.
- The specification lets a grant acknowledgement that a store-buffer entry
  holds go at its 64-cycle limit without the entry's write, and does not say
  that the write comes within the window. ``sb_contention_*`` fail on any grant
  to a storing or AMO hart that is given up with nothing new written, which is
  stricter than the specification. They print how many acknowledgements came
  64 or more cycles after the grant (none in ``make test``).
- The contention tests run with the L2 model's gaps and stalls off, so that
  their bounds hold. The ``litmus_*_contended`` tests do not check how often
  the fence or AMO met a store buffer whose line was away.
- The ``flush_race_*`` tests place each flush from a predicted event: the
  store's completion in the fourth cycle of its address, the named load's
  issue, or, for ``flush_race_exposed``, the older load's writeback as the
  last round measured it. A round whose flush discards the store or the older
  load is counted against that prediction, because the event no longer
  shows. Only the event's cycle and the two after it must be reached on each
  side. The flushes one and two cycles before it run but are not required.
- The interface specification allows a cancel for a load that a flush
  discards in the same cycle, and its rule for discarded operations names no
  cancel. The tests fail a cancel for a discarded load after the flush cycle,
  because it would revoke a wakeup that the rule forbids.
- The drain bound of ``sb_drain_race_*`` takes 800 cycles for each buffered
  line and each snoop to one of them, from the figures that the specification
  gives at 2 MSHRs without snoops. The builds have 4 and 16 MSHRs and the
  other agent snoops the lines, so only a hang or a livelock reaches the
  bound. The tests print the longest drain, 179 cycles on the minimum build
  and 112 on the default build in ``make test``, about 1% of the bound.
- ``lq_flush_full`` and ``lq_flush_full_min`` count a flush as one made
  while committed stores drain when a store committed in the 32 cycles
  before it, because the ports do not show what the store buffer holds. On
  their seeds they do not catch a design that leaves a grant unacknowledged
  past 128 cycles after a flush from the oldest live load while misses are in
  flight, which ``lq_sweep_oldest_flush`` catches. The default build with
  ``store_pct=0 full_flush=600 issue_delay=0 l2_latency=30`` reaches that
  case.
- A cycle with the LQ and every MSHR full and a store-buffer GetM in flight
  is rare, so ``lq_flush_full`` flushes in every such cycle, and on its seed
  it meets one. A change of the design's timing can take that count to 0,
  and the test then fails its reach count.
- ``flush_race_exposed`` sends 60 snoops to lines that completed loads hold,
  each of which needs a full LQ search, and the two ``sb_drain_race_*`` tests
  send 832 snoops with one full search in ``make test``. All three
  enter the sum of ``figure_snoop_sum``.

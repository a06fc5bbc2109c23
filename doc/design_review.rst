Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no
part in it and who worked concrete failing cases through it (rows 1 to 13, and
rows 14 to 17 from a second reading of the same material). Rows 18 to 26 and
36 to 55 come from reviews of later changes to the architecture: the held
comparator operands and the store buffer's tag filter (rows 18 and 19), the
fill port's bound (rows 20 to 24), the early store match, the store buffer's
probe offer and the predictor's in-pipe training (rows 25 and 26), the parking
of predicted loads, the way predictor, the store buffer's second tag-probe
offer, the write gate's hold of a snooped set pair and the atomic's merge read
past an urgent fill port (rows 36 to 51), and, from the documents alone, the
way predictor's rule that lets buffered work take the macro ahead of the
pipe's read (rows 52 to 55). Rows 27 to 35 and 56 are faults of the design
that the reviews did not show. Each row gives the failing case, its severity, the fix
in the design or the reason for none, the test, run or proof that covers it,
and its status. Every test named below is run by ``make test``, every proof by
``make formal`` or, where it runs past CI's limit, by ``make formal-long``
(the lists are ``dv/formal/proofs_ci.txt`` and ``dv/formal/proofs_long.txt``)
and every model by ``make model``. The tests named ``litmus_*`` with two harts
run on the two-hart build of the multi-hart top, and those with three or four
harts on the four-hart build.

A row is done when every test that it names is in a test list, or is a unit
suite of ``make test``, and passes, and every proof that it names is in one of
the two proof lists and passes. A row is not done when a test that it names
fails, or when a proof that the finding needs is undecided or has not been
written. A row is open when the design does not fix the case. The status
column gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 26 19 10

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - A store resolves its address while a younger load to the same bytes is in
       the TLB, DATA or WB stage. Searching only completed loads misses it, and
       the load returns stale data and commits.
     - High
     - The store-address search covers the load pipes' stage registers as well
       as completed loads, and loads in TLB or DATA compare with the resolving
       address in the same cycle. The store-address pipe takes a fourth cycle.
     - Passes: the directed sweep of the store-to-load issue distance from -2
       to +4 cycles on both pipes, with and without store data
       (``stl_distance_*``), which fails if such a load is flushed. The
       proof ``load_value`` (``make formal``) shows, over the load pipe's
       merge of forwarded bytes with the L1 data, that a load returns the
       youngest older store resolved by its TLB stage or the L1 value, and
       that a store resolving between its TLB and DATA stages is seen
     - Done
   * - 2
     - All MSHRs are busy and two loads wait for line X. The first gets X filled,
       then the second receives a freed MSHR by hand-over and requests X again,
       making a second copy of a line the L1 already holds.
     - High
     - The hand-over probes both alias sets and matches the other MSHRs first. A
       new MSHR collects the waiting loads for its line.
     - many loads to few lines at 4 and 16 MSHRs with stores between
       (``mshr_handover_min``, ``mshr_handover_default``), with the assertion of
       at most one tag hit per physical line bound in every test
     - Done
   * - 3
     - A wrong-path load misses and is flushed. Its grant acknowledgement waits
       for a waiter that never comes, the MSHR never frees, and the L2 never
       snoops the line again. Separately, the filled way is victimized before
       the acknowledgement and the line is requested again.
     - High
     - An acknowledgement is held only for the oldest operation and at most 64
       cycles. A grant without a live waiter, or with an error, is acknowledged
       at the fill. The line is kept out of victim selection until acknowledged.
     - Passes: loads flushed with misses in flight at 4 and 16 MSHRs, the
       smallest and largest builds (``miss_flush_min``, ``miss_flush_default``),
       and the Murphi message model with a flushed requester (``make model``).
       The MSHR bound (interface specification, Miss and drain bounds) is
       split into parts, each a proof of its own unit (``make formal``):
       ``mshr_entry_join`` bounds an entry's own cycles per step and its steps
       under the waits that
       ``mshr_dc_arb_bound``, ``bank_arb_fill``, ``coh_arb_bound`` and
       ``mshr_arb_fair_2`` prove, and ``flg_mshr_entry_checker`` checks the same per-step
       bounds in every test
     - Not done: the writeback entry's stay (``writeback_bound``) is
       undecided and runs in ``make formal-long``, and the L1 arrays' answer
       times, a free writeback entry, the hand-over grant and one change of
       the line per allocation are assumed, not proved (test plan, Formal
       proofs). ``mshr_busy_bound``, one property over the whole unit, is
       undecided too
   * - 4
     - Hart 0 runs sd A; fence w,w; sd B and hart 1 runs sd B; fence w,w; sd A.
       Each hart holds back the acknowledgement of a younger-epoch grant behind
       an older-epoch store that needs the other hart's line.
     - High
     - Only a store-buffer entry that may drain now (the first for its line in
       the oldest epoch) holds back an acknowledgement.
     - The two-hart build runs this pattern, and the same with FENCE.TSO,
       under a cycle watchdog (``litmus_fence_epoch_ww``,
       ``litmus_fence_epoch_tso``), and the Murphi message model runs it
       without deadlock (``make model``)
     - Done
   * - 5
     - An owned store-buffer entry waits for a bank or an older epoch, a snoop or
       eviction clears its owned flag, and nothing asks for the line again. The
       store buffer fills and fences, LR, SC and AMOs wait for ever.
     - High
     - An entry that lost ownership probes again and resends GetM once it may
       drain. The store buffer and atomics take the next free MSHR ahead of
       loads. The grant of a GetM for an entry that may drain is acknowledged
       only after the entry has written its line, or 64 cycles after the
       fill, so the line cannot be taken back before a write.
     - invalidations and conflicting fills aimed at lines held by the
       store buffer (``sb_snoop_min``, ``sb_snoop_default``,
       ``store_probe_loss``, ``store_probe_loss_min``), with
       ``flg_sb_drain_checker`` bounding the oldest entry's losses and its
       cycles without progress in every test. The held grant
       acknowledgement of an entry that may drain keeps its line until the
       entry has written it or 64 cycles after the fill, which
       ``mshr_entry_join`` asserts (``a_store_ack_held``). ``sb_drain_step``
       and ``sb_drain_losses`` state the oldest entry's progress and losses
       with any number of losses outside that window
     - Not done: the design holds the line for the oldest entry
       (interface specification, Miss and drain bounds), but
       ``sb_drain_losses`` and ``sb_drain_step`` are undecided and run in
       ``make formal-long``. A load of the same hart that fills the line in E
       between a loss and the buffer's tag probe can take the line from the
       hold, which no proof covers
   * - 6
     - A byte store reads its lane, loses the bank for the write, and a snoop
       invalidates the line in the gap. The write lands in an invalid line and
       the store is lost. An eviction in the gap does the same.
     - High
     - The write's bank cycle is reserved with the merge read, and the line is
       locked from read to write as for an AMO.
     - byte and halfword stores under invalidations and conflicting
       fills (``sb_snoop_min``, ``sb_snoop_default``), and the Murphi pipeline
       model with the merge lock (``make model``). The formal proof
       ``dcache_write_owned`` (``make formal``) proves by k-induction that
       the L1's own write gate writes a data macro only for a line in E or
       M, with the macros as black boxes
     - Done
   * - 7
     - sd new_pte; sfence.vma; ld through the remapped page. The younger load
       hits the stale DTLB entry before the fence executes, and nothing squashes
       it.
     - Medium
     - SFENCE.VMA and FENCE.I complete with a flush of every younger operation.
       A satp change or SFENCE.VMA drops outstanding DTLB-miss answers.
     - Passes: ``sfence_younger``, ``sfence_miss_across`` and
       ``sfence_backpressure``
     - Done
   * - 8
     - Two loads a cycle to one tag set-bank (a spin loop on a flag) take both
       tag ports every cycle and hold off the invalidation the spinner waits
       for.
     - Medium
     - A snoop claims its set-bank's tag ports a cycle ahead and takes them from
       loads. Store and alias probes take a port after a bounded wait.
     - A spin on a flag from both load pipes of one hart while another
       hart's store to the flag waits for its invalidation, under a cycle
       watchdog, on the two-hart build (``litmus_load_spin``)
     - Done
   * - 9
     - The block is reset in mid-traffic while the L2 still holds its
       transactions. A late response lands on a reallocated MSHR.
     - Medium
     - Reset discards the block's contents, and the L2 and the L2 TLB drop this
       block's transactions in the same reset. The specification states this.
     - Passes: ``load_reset``, ``load_reset_bare`` and ``store_reset`` reset the
       block with the L2 and L2 TLB models in mid-traffic and access in the first
       cycle after reset
     - Done
   * - 10
     - With 64-bit data rows and no write mask, every 32-bit store that does not
       pair up costs a merge read, about 0.25 reads per load on the resident
       trace, so reads per load reach 1.26 against the 1.15 limit.
     - High
     - Data is stored in 32-bit lanes (256x32 macros), so only byte and
       halfword stores merge. Merge reads are counted in the data-way read
       event.
     - Passes: the directed workloads with stores of every size
       (``figure_way_reads``), which fail above 1.15 data-way reads per load
     - Done
   * - 11
     - 8-bit partial tags collide on about 2.7% of accesses, and each
       mispredict also blocks predictor reads while the single-port copies are
       written, which uses up the margin above 1.8 loads a cycle.
     - Medium
     - 16-bit partial tags, and predictor updates buffered into cycles in which
       the copy is not read, or ahead of its read once half of the buffer is
       taken, with a bypass compare.
     - Passes: the L1-resident trace (``figure_resident``), which fails under
       1.8 loads per cycle or above 1.15 reads per load
     - Done
   * - 12
     - A load issued before its store's data is ready replays and re-reads on
       every iteration, when the predictor trains only on violations and waits
       only for the address.
     - Medium
     - Predicted loads wait for address and data, and a page-offset match with
       missing data suppresses the data read. A predicted load is parked at
       issue and makes its first pass once its store is ready. The
       specification trains the predictor on ordering violations and on
       in-pipe replays for an older store's address. Forwarding-data waits do
       not train it.
     - Passes: ``mdp_model_slow_producer`` runs the loop beside a model of the
       store sets. ``figure_slow_producer`` fails above 1.15 data-way reads
       per load, and ``figure_slow_producer_ratio`` fails unless the replays
       per load with the predictor are at most a tenth of those without it
     - Done
   * - 13
     - A unit-stride stream puts eight loads on each line, so the 72-entry LQ
       covers only nine lines, and dirty victims are limited by the eight
       writeback entries. A 14-miss budget that assumed one load per line does
       not hold for them.
     - Medium
     - The streaming workload is one load to each new line with clean victims.
       The LQ and writeback limits are properties of the sizes. The writeback
       count stays at eight.
     - Passes: ``figure_streaming`` fails under 14 misses outstanding. The L1
       unit suite (``unit_l1``) streams one load to each of 600 new lines at
       an L2 latency of 40 and fails under 14 at 16 MSHRs
     - Done
   * - 14
     - Hart A spins with lr.w and a branch back to it while hart B holds the
       lock. Every LR restarts the lock-out window before it ends, so B's
       invalidation of the line waits for ever, and every later snoop to A
       waits behind it.
     - High
     - An LR never restarts or extends an open window. When a window ends, a
       snoop waiting for that line is served before another window can open.
     - Passes: the atomics unit suite (``unit_amo``, phase ``lr spin``), in
       which the block issues 12 LRs of one line, 8 cycles apart, while the L2
       model's second agent stores to the line. The snoop must be answered within
       48 cycles of the last LR's writeback and within ``LOCKOUT`` plus 64
       cycles of its arrival, and a
       later LR and SC pair must succeed. The bound checker of the atomics
       asserts the snoop wait bound in every run. ``litmus_lr_spin`` on the
       two-hart build runs every iteration within its watchdog with every
       outcome allowed, and fails when the worst snoop answer to a line of an
       atomic is more than ``LOCKOUT`` plus 8 cycles longer than the worst
       ordinary answer
     - Done
   * - 15
     - An SC that will fail, or an AMO, sits in the SQ with its data. A younger
       load of the same address forwards the SC or AMO operand and commits a
       value that memory never held.
     - High
     - SC and AMO entries never forward. A load that matches one waits until
       the atomic has completed, then replays and reads the L1.
     - Passes: the atomics unit suite (``unit_amo``, phase ``younger
       load``), in which a younger load of an AMO's doubleword issues after the
       AMO's address and data, or after a failing SC's. It must not write back
       in the 40 cycles before the atomic becomes the oldest operation or
       before the atomic's own writeback, and it must return the memory value
       after the atomic, never the operand
     - Done
   * - 16
     - SFENCE.VMA invalidates the DTLB and then forwards the fence to the L2 TLB.
       A younger load misses meanwhile and the L2 TLB answers from its stale
       entry before applying the fence. The stale translation survives the
       fence, and the re-executed load uses the old page.
     - High
     - The DTLB invalidates its entries and drops outstanding misses only when
       the L2 TLB acknowledges the fence, in the same cycle as the flush request
       for younger operations.
     - Passes: ``sfence_stale_l2tlb``, in which the L2 TLB model answers a
       younger load's miss from its stale entry before it acknowledges the fence
     - Done
   * - 17
     - A load mispredicts its way and writes back in t+5. The next load on that
       pipe misses in the L1 but is fully forwarded (or faults), makes no data
       read, and also writes back in t+5, so one result is lost.
     - High
     - A way mispredict always cancels the load in the same pipe's TLB stage,
       whether or not it wanted a data read. That load replays.
     - Passes: ``mispredict_forward`` and ``mispredict_fault``
     - Done
   * - 18
     - The LQ filter's pass signal selects the 68 held operand bits ahead of the
       144 line compares of 50 bits. Its worst input comes from
       ``flush_sq_tail`` through the store-address pipe's discard compare, so
       the flush path to the search flags runs through the filter and the
       compares in series.
     - Low
     - None in the design. An estimate from the filter and comparators synthesized
       alone leaves about +460 ps at the slow corner. Loading the held
       operands on the registered part of the store's valid would take the
       flush term off the operand select.
     - ``make synth``: the present join meets 2.78 ns at the slow corner
       before placement, so the path has at least the join's worst slack
       there. The layouts of the two LQ children on the path
       (``make pnr UNIT=lq_filter`` and ``make pnr UNIT=lq_line_match``) are
       given with their slacks and SDCs in the README, Layout results. The
       whole path is not timed in one placed netlist
     - Open
   * - 19
     - A skipped lookup leaves the held operand at its value from before reset until
       the first pass. A four-state simulator would see ``a_operand_held``
       compare unknown values in the first skipped cycle.
     - Low
     - None. The held value is never used before a pass, and only Verilator runs the
       checkers.
     - Not covered by a four-state run
     - Open
   * - 20
     - The fill port is urgent with 15 fills queued, and an AMO at the head offers an
       urgent merge read. The bank arbiter holds every merge read while the
       port is urgent, so the atomic holds its line for about 39 cycles, past
       the 12-cycle hold bound of the atomics.
     - High
     - An urgent merge read of the line that an atomic holds is taken while the
       port is urgent when the urgent beat leaves its bank free. The fill port
       then loses at most 4 cycles while urgent and writes each beat within 12
       cycles.
     - Passes: ``atomic_hold_fills`` puts AMOs behind urgent spells, and
       ``a_hold_bounded`` of the atomics checker bounds the hold in every
       test. ``bank_arb_fill`` proves the fill port's bounds.
       ``atomic_hold_window_merge_fills`` aims at the written-slot case below
       and does not reach it, and ``atomic_hold_store_spell`` and its seeds
       run AMOs behind stores to their line among fill spells
     - Open. A store-buffer merge write in an urgent spell stops later
       merge reads until the port empties, so an atomic behind it can hold its
       line past 12 cycles (known issues). Marking the atomic's own merge read
       and letting it pass a spent port would close the case for an atomic
       outside an LR window, but not for one that starts inside the window of
       an LR to its own line, whose read looks like a store-buffer read at the
       L1's ports
   * - 21
     - A load granted in the first urgent cycle before the port loses one has its
       predictor read skipped. Its lookup then compares the row of the set
       read before, and a hitting load trains the whole row of its own set
       with that stale row.
     - Medium
     - A lookup uses the macro's row only when the macro read the load's own
       set in the cycle before, and otherwise predicts only from the ways
       that the update buffer holds. A load trains only when every way of its
       row was known in its TLB stage (interface specification, Way
       predictor). Data stays correct, because the tag compare decides.
     - ``unit_l1``, second way predictor phase: resident loads on both pipes
       keep the banks until the fill port turns urgent, and no mispredict is allowed
       but for loads granted while the port is urgent, also on the other line
       of a set hit in a first urgent cycle
     - Done
   * - 22
     - Loads granted while the port is urgent but has not lost a cycle can miss and
       add fills, so a spell and with it every store merge read that waits for
       it has no length bound. With snoop reads at their highest rate a merge
       read can wait about 43 cycles, past the 41-cycle hold window that the
       store-buffer drain proofs assume.
     - Medium
     - Not fixed. A merge read of a held line passes an urgent port when the
       beat leaves its bank free, but once a store-buffer merge write has used
       its slot in a spell, every later merge read waits for the port to empty.
     - Not covered: the drain proofs model a merge read taken within 2 cycles
     - Open
   * - 23
     - At 16 MSHRs with snoops at their highest rate, up to 122 of the 128 cycles go
       to the fill and the 64-cycle hold. A snoop response that starts at the
       release goes ahead of the acknowledgement, and with the L2 taking each
       transfer within 2 cycles the acknowledgement can land past 128 cycles.
     - Medium
     - Not fixed. An acknowledgement whose hold has expired could go ahead of a snoop
       response that has not started.
     - Not covered: no test runs dense snoops with snoop response backpressure at 16
       MSHRs
     - Open
   * - 24
     - The fill checker's loss counters skip every cycle with a snoop read, also when
       the snoop reads the other half of the line, so a fourth urgent loss in
       such a cycle would not be counted.
     - Low
     - The checker skips only the cycles whose snoop read takes the banks of the
       fill beat's half.
     - ``flg_mshr_checker`` (``a_fill_beat_wait``, ``a_fill_urgent_losses``)
       in every test
     - Done
   * - 25
     - An SC or AMO takes an SQ entry and resolves its address through the store-
       address pipe. A younger load in DATA meets it and trains the predictor
       with the store set of an unrelated store that last used that SQ entry,
       or with state that reset never wrote.
     - Medium
     - Not fixed. A bit per SQ and LQ entry that marks plain loads and stores,
       written at allocation, would drop such a training. The older violation
       path has the same gap. Only timing is affected, never a loaded value.
     - Not covered: no test or checker detects such a training
     - Open
   * - 26
     - A split load's first part is held in WB while a store resolves over it. The
       table of requests that meet says the load and the store train the
       predictor, but the dependence predictor section and the RTL train only
       DATA and WB stage passes.
     - Low
     - None in the design. The table of requests that meet and the dependence
       predictor section of the interface specification state that a held
       first part replays without training, as the RTL does.
     - Not covered: no test makes a held first part meet a resolving store
       while the predictor model runs
     - Done
   * - 27
     - An uncached read or a fill of a load is answered with an error, and the
       load's next pass is cancelled by a way mispredict of the load ahead of
       it on its pipe. The entry returns to ready without its fault, and the
       load never writes back.
     - High
     - An entry keeps its answered fault, and the part that faulted, across
       every pass that does not complete.
     - Passes: ``error_cancel_uncached`` and ``error_cancel_fill``, with
       ``a_fault_kept`` of the LQ checker in every test
     - Done
   * - 28
     - A flush that keeps the oldest marked load comes one cycle before a
       fence r,r, an lr.aq or an AMO with aq completes. The flush clears the register of the
       oldest marked load, so the completion raises no flush request for the
       load that it exposed.
     - High
     - The oldest marked load is dropped only when the flush discards it.
     - Passes: ``expose_fence_flush``, ``expose_fence_flush_min``,
       ``expose_lr_flush``, ``expose_lr_flush_min``, ``expose_amo_flush`` and
       ``expose_amo_flush_min``, with
       ``a_oldest_marked_kept`` of the LQ checker in every test
     - Done
   * - 29
     - A GetM answered with an error drops the first store-buffer entry of a
       fence epoch, and with it the epoch's boundary, so the younger epoch's
       stores to lines held in M drain ahead of the older epoch.
     - High
     - Each entry records the valid entries of closed epochs at allocation and
       waits for them.
     - Passes: ``epoch_getm_error``, with the epoch assertions of the store
       buffer checker in every test
     - Done
   * - 30
     - A flush of operations younger than a waiting SFENCE.VMA withdraws its
       request before ``sfence_req_ready`` takes it.
     - Medium
     - The request state returns to idle only when the flush discards the
       head.
     - Passes: ``sfence_flush_waiting``
     - Done
   * - 31
     - A snoop of a clean line held in E is answered with data.
     - Medium
     - The write gate holds store-buffer and atomic writes off the snooped set
       pair in the probe answer cycle, and off a line whose state write takes
       it out of E or M, so a line found in E is still clean at the snoop's
       state write. The answer carries data only for a line in M or in a
       writeback entry.
     - Passes: ``snoop_clean_e`` and ``snoop_clean_e_min``, and the L2 model's
       check of every snoop answer in every single-hart test
     - Done
   * - 32
     - An error answer to an atomic's own GetM is counted by
       ``evt_store_error``.
     - Low
     - A grant error counts only when it drops store-buffer entries.
     - Passes: ``atomic_getm_error`` and ``atomic_getm_error_min``
     - Done
   * - 33
     - An atomic's merge read meets a long urgent spell of the fill port and
       the atomic holds its line past ``ATOMIC_HOLD_BOUND``.
     - High
     - An atomic's merge read passes an urgent fill port when the urgent beat
       leaves its bank free (row 20).
     - Passes: ``atomic_hold_fills``, with ``a_hold_bounded`` of the atomics
       checker in every test
     - Done
   * - 34
     - Two checkers stop legal runs. The load pipe checker expects a writeback
       in t+5 after a way mispredict for every pass, and the store buffer
       checker stops a GetM that waits 512 cycles for an MSHR while the request
       channel is stalled or Gets are answered late.
     - Low
     - The t+5 rule applies only to passes that return data. The GetM wait is
       counted only in cycles in which a busy MSHR works on its own.
     - ``getm_wait_closed``, ``getm_wait_closed_min``, ``getm_wait_late`` and
       ``getm_wait_late_min`` pass. ``load_fault_mispredict_sv48`` fails its
       own reach count
     - Not done: ``load_fault_mispredict_sv48`` fails its reach count,
       because the case that it aims at cannot happen (known issues, Failing
       tests)
   * - 35
     - A minimum input delay that counts the launching flop's clock
       insertion, which the capturing flop on the same balanced tree also
       has, credits hold with time that does not exist.
     - Medium
     - Every input takes the block's minimum input delay of 12 ps, the
       launching flop's clock-to-QN time less a hold uncertainty
       (implementation guide, Port constraints). The budget run reads it from
       ``syn/constraint.sdc`` and passes it to ``scripts/unit_sdc.py``, which
       has no default of its own.
     - Every unit and child SDC of ``syn/`` is written with it by the budget
       run of the present join. The layouts that the README gives as signed
       off are timed against those SDCs at WC and BC and meet hold
     - Not done: not every config has a layout timed against the present
       SDCs (README, Layout results)
   * - 36
     - A store of a set is dispatched on a wrong path and flushed, and a
       younger store or fence takes its SQ position. A later load of the set
       is tied to that position and waits for an operation that depends on it.
       Separately, a store whose address and data complete before its LFST
       write leaves a valid entry for a store that has left.
     - Medium
     - The specification states the LFST rules that the design follows. A
       flush clears every LFST entry at or after ``flush_sq_tail`` and drops a
       discarded store's write in the lookup cycle. A lookup that finds a
       position older than the SQ head, or a store completing in that cycle,
       gives no tie. A store's LFST write comes a cycle after dispatch and its
       completion at least two cycles later, so the second case cannot occur.
     - Not covered by a test. ``store_flush`` and ``store_flush_min`` run
       random flushes among loads and stores with the predictor on under the
       watchdog, but no test aims a flush at a live LFST entry
     - Done
   * - 37
     - A load is flushed while its LFST lookup is in flight, its LQ entry is
       reallocated, and its tie lands on the new load.
     - Medium
     - The specification states that a flush drops the lookup and the tie
       of a discarded load, and removes its recorded tie and park, that the
       allocation of an LQ entry clears its tie, and that ``evt_mdp_wait``
       counts a tie in the cycle after its lookup.
     - Not covered by a test
     - Done
   * - 38
     - A load and a store of its set are dispatched in one cycle, or the store
       a cycle earlier. The specification does not say whether the load is
       tied.
     - Low
     - The specification states that the LFST is written a cycle after a
       store's dispatch and that a load takes a store of its set from an
       older slot of its own dispatch cycle.
     - ``mdp_model_producer`` and ``mdp_model_slow_producer`` compare the ties
       with a model of the store sets, but neither aims at one dispatch cycle
     - Done
   * - 39
     - A tied load is issued in the cycle after its store's address while the
       data is already there. Two readings of the specification disagree on
       whether it is parked.
     - Low
     - The specification gives the park test as a cycle: a core issue is
       parked when its AG cycle is no later than the later of a+3 and s+1.
     - Not covered by a test
     - Done
   * - 40
     - A tied load on pipe 1 also loses its bank to pipe 0, or its tag port to
       a snoop. The ready output, the retry and the events are undefined.
     - Low
     - The specification states that the park wins: no retry,
       ``ld_issue_ready`` stays high and no bank conflict or replay is
       counted. A parked split load keeps the pipe's next cycle and its
       second part makes no request.
     - Not covered by a test
     - Done
   * - 41
     - Three loads tied to one store are released in one cycle, and only two
       pipes can take them in the stated cycle.
     - Low
     - The specification states the cycle after the release as the
       earliest replay, and gives the pick bound and the starvation limit of
       the replay selector.
     - The proofs ``replay_bound`` and ``lq_replay`` (``make formal``) state
       the pick bound and the starvation rule
     - Done
   * - 42
     - A load is tied to a split store whose second part misses the DTLB, so
       the release point differs between the two parts.
     - Low
     - The specification states that the first part's third cycle
       releases the load, which then meets the second part as any younger
       load meets a resolving store. Only timing is affected.
     - Not covered by a test
     - Done
   * - 43
     - The specification does not say which way is predicted, nor when a
       write to ``WAYPRED_EN`` takes effect.
     - Low
     - The specification states that the predicted way is free, so either
       hit row may apply, and that the write takes effect for every load
       whose TLB stage comes after the cycle that accepts it.
     - Not covered by a test
     - Done
   * - 44
     - The snoop read spacing read as 7 cycles from pair start to pair start
       lets 20 read beats lengthen the fill at 16 MSHRs, and the fill and the
       hold then take 130 cycles, past the 128-cycle limit.
     - Low
     - The specification gives the spacing that the snoop unit has: one
       snoop at a time, so a snoop's first read beat comes at least 10 cycles
       after the one before. At most 12 beats then fit, and the sum is 122
       cycles. Row 23 stands with that figure.
     - Not covered by a test: no test runs snoop reads at their highest rate
       at 16 MSHRs
     - Done
   * - 45
     - A snoop's probe answer holds a store-buffer merge write off in its
       reserved slot, so the store is lost or the snoop and the write wait for
       each other.
     - Low
     - The specification states that a merge write in its reserved slot
       is never held off, that the gate holds merge reads instead, and that a
       probe answer reports a line between merge read and merge write as
       locked.
     - ``sb_snoop_min`` and ``sb_snoop_default`` (row 6) and ``snoop_clean_e``
       and ``snoop_clean_e_min`` (row 31)
     - Done
   * - 46
     - A stream of missing snoops to one set pair holds an atomic's write off
       for longer than ``ATOMIC_HOLD_BOUND``.
     - Low
     - The specification states that the gate never holds the line that
       an atomic holds, and gives the snoop probe spacing, so a lane write to
       the pair is held in at most every second cycle.
     - ``atomic_hold_fills`` with ``a_hold_bounded`` of the atomics checker in
       every test
     - Done
   * - 47
     - ``ATOMIC_HOLD_BOUND`` counted from the grant of an atomic's GetM
       includes the wait for the fill, which can pass 12 cycles.
     - Low
     - The specification counts the hold from the MSHR's wakeup after the
       install, or from the cycle after the probe answer.
     - ``atomic_hold_fills`` with ``a_hold_bounded`` of the atomics checker in
       every test
     - Done
   * - 48
     - The coherence protocol holds an acknowledgement for any store-buffer
       entry that may drain at the grant, while the interface ties the hold to
       a mark on the entry's own GetM. A checker written from either fails on
       the other.
     - Medium
     - The coherence protocol states the mark rule that the design and the
       interface specification follow. A load's GetS granted in E holds
       nothing for a store-buffer entry.
     - ``a_store_ack_held`` of ``mshr_entry_join`` (``make formal``) and
       ``flg_sb_drain_checker`` in every test
     - Done
   * - 49
     - A store probe between a fill's last beat and its install finds the line
       absent, and the entry's GetM would be a second Get for the line.
     - Low
     - The specification states that a GetM waits while a busy MSHR holds
       its line, and that the GetM's MSHR finds the installed line and gives
       it to the store buffer without a request.
     - Not covered by a test
     - Done
   * - 50
     - An error answer to an upgrade GetM leaves the fill-pending S way
       undefined, so the hart could keep a copy that the directory does not
       record.
     - Low
     - The specification states that the way taken for the fill, the S
       way of an upgrade included, is left invalid.
     - Not covered by a test: no test sends an error to an upgrade
     - Done
   * - 51
     - Hart 0's oldest entry needs two merge reads of a held line. Its first
       merge write in an urgent spell stops every later merge read until the
       fill port empties, and a steady stream of hart 0's own misses keeps the
       port from emptying without a lost beat. The held acknowledgement
       expires at 64 cycles with the entry unwritten, the line goes to
       another hart, and the same happens on every later grant in the spell,
       so the oldest entry can lose its line more than 10 times.
     - Medium
     - Not fixed. Clearing the flag when the port stops being urgent, or
       holding loads off after a fixed number of urgent cycles, would bound
       the wait.
     - ``sb_drain_fill_stream`` and its second seed run fill streams of up to
       112 beats with the other agent asking for the store lines, and see no
       loss of an oldest store's line, but the ports do not show whether the
       case was met, and the second seed misses its reach count
     - Open
   * - 52
     - Both pipes read in every cycle while lines fill. A predictor's buffer
       then sits at 7 entries, so every update takes it to 8 and takes one
       read for the write and often one more for the fetch of a fill's row.
       Both predictors take every update, so one fill leaves 2 to 4 loads
       without a row from the macro. Such a load that hits in a way the
       buffer does not hold takes 5 cycles and cancels the next load of its
       pipe. At 0.1 fills a cycle two busy pipes would complete about 1.7 to
       1.8 loads a cycle, and fewer at the L2's fill rate.
     - Medium
     - Not fixed. Completing an entry from a read of its set by either pipe,
       or splitting the macro by groups of ways so that a fill needs no
       fetch, would cut the taken reads. No target of the requirements sets
       loads per cycle beside a miss stream.
     - No test counts the loads whose read was taken
     - Open
   * - 53
     - A buffered write of set S takes the read of a load to S and retires the
       entry. The load then finds neither the entry nor a fresh row in its
       TLB stage and is not predicted.
     - Low
     - Not fixed. The buffer is searched in the TLB stage (interface
       specification, Way predictor). Counting the write of the load's own
       set as its read would keep the prediction, at the cost of a set
       compare ahead of the macro's write enable.
     - Not covered by a test
     - Open
   * - 54
     - An update to a set whose entry is written in the same cycle, or whose
       fetched row returns in that cycle, could be lost if the entry were
       freed once written or the fetched row overwrote the update.
     - Low
     - The entry stays and is written again, and a fetched row fills only the
       ways that the entry does not hold (interface specification, Way
       predictor).
     - Not covered by a test. The way predictor phases of ``unit_l1`` allow
       no way mispredict after warm-up, but do not show that the case is met
     - Done
   * - 55
     - Two lines of one set share a partial tag. Loads of the second line on
       pipe 0 mispredict and train in every round without changing the row,
       and pipe 0's training is taken first, so a line on pipe 1 whose
       DATA stages fall in the same cycles never trains and mispredicts for
       as long as the loop runs.
     - Low
     - Not fixed. Skipping a training whose hit way already matched, and
       alternating the training slot between the pipes, would remove it.
       Loaded values are not affected.
     - Not covered by a test
     - Open
   * - 56
     - The atomics unit lowers ``nonspec_busy`` in the cycle its result
       appears on the writeback port. A core that flushes the atomic in that
       cycle drops the writeback of an AMO that has already changed memory,
       and the AMO dispatched again applies its operation a second time.
     - High
     - ``nonspec_busy`` stays high through the result's cycle, and the
       atomics checker asserts it there (``a_busy_through_result``).
     - Passes: ``atomic_error_flush``, ``atomic_error_flush_min`` and
       ``atomic_error_flush_max``, with ``a_busy_through_result`` of the
       atomics checker in every test
     - Done

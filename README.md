# Flagler-LSU

Flagler-LSU is an out-of-order load-store unit for an RV64GC efficiency core
under the RISC-V weak memory model. It has two load pipes, a store-address pipe
and a store-data port, a 48-entry DTLB, a 64 KiB 8-way L1 data cache on ASAP7
SRAM macros with a way predictor, a 72-entry load queue, a 48-entry store queue
with a 16-entry committed store buffer, store-to-load forwarding, and 16 MSHRs
on a MESI coherence interface. It is written in SystemVerilog and targets
360 MHz with a 4-cycle load-to-use latency.

```
             dispatch x3   issue: ld0 ld1 sta std        commit, flush
                  |             |    |    |   |               |
        +---------v-------------v----v----v---v---------------v---------+
        |  +------------+   +-----------+ +-----------+   +-----------+  |
        |  | load queue |<->| load pipe | | load pipe |   | store     |  |
        |  | and replay |   |     0     | |     1     |   | queue and |  |
        |  +------------+   +--+--+--+--+ +--+--+--+--+   | sta pipe  |  |
        |        ^  ordering   |  |  |       |  |  |      +-----+-----+  |
        |        +-------------|--|--|-------|--|--|------------+        |
        |  +--------+          |  |  |       |  |  |   forwarding|        |
        |  |  DTLB  |<---------+  |  +-------|--|--+-->+----------v-----+ |
        |  | 48 ent |<------------|----------+  |      | store buffer   | |
        |  +---+----+             v             v      | 16 lines       | |
        |      |          +--------------------------+ +--------+-------+ |
        |      |          | L1 data cache: tags,     |<---------+         |
        |      |          | 8 banks, way predictor,  |                    |
        |      |          | line state, PLRU         |<--+                |
        |      |          +--------------------------+   |                |
        |      |          +--------------------------+   |                |
        |      |          | MSHRs, fill buffer,      |---+                |
        |      |          | writeback, snoops        |                    |
        |      |          +------------+-------------+                    |
        +------|-----------------------|----------------------------------+
               v                       v
           L2 TLB           request / response / snoop / snoop response
```

The ports, timing, faults and registers are specified in
[doc/interface.rst](doc/interface.rst), and the coherence protocol in
[doc/coherence.rst](doc/coherence.rst). The design review table is
[doc/design_review.rst](doc/design_review.rst) and the test plan
[doc/test_plan.rst](doc/test_plan.rst). The CSR addresses and fields are in the
C header [sw/flg_lsu_regs.h](sw/flg_lsu_regs.h).

## Features that work

- Three-wide dispatch into the load and store queues, out-of-order issue on two
  load pipes, in-order commit, flush with tail restore and flush requests.
- Address generation with Sv39 and Sv48 canonical checks, bank selection and
  bank arbitration with same-line sharing.
- DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs and global entries, four
  outstanding misses to the L2 TLB, SUM, MXR, MPRV, Svade A and D faults and
  SFENCE.VMA that takes effect only after the L2 TLB has applied it.
- L1 data cache with single-way reads through a 16-bit partial-tag way
  predictor, a one-cycle way mispredict, pseudo-LRU replacement, alias probes
  and the 32-bit-lane data layout.
- LR, SC and AMO at the L1 with a line reservation and a lock-out window from
  `lsuctrl.LOCKOUT`, the nine AMO operations on words and doublewords, and the
  faults of the atomics table. Loads whose line is invalidated or evicted before
  commit are marked and re-executed when an older load, a fence with R after it,
  an acquire atomic or an LR completes.
- Miss handling with line-tracking MSHRs, secondary-miss merging, direct MSHR
  hand-over, dirty writebacks, a fill buffer, in-order snoops and held grant
  acknowledgements with a 64-cycle bound.
- Load queue with replay states, wake events, a starvation bound, and the
  store-address ordering check over completed loads and loads in the pipes.
- Store queue, store-address pipe, byte-granular store-to-load forwarding from
  the store queue and store buffer, and a coalescing store buffer that drains in
  M state with fence epochs, FENCE, FENCE.TSO, FENCE.I and SFENCE.VMA.
- A store-set dependence predictor (2,048-entry SSIT in three single-port
  macro copies, 64-entry LFST) that holds a load trained by an ordering
  violation until its store's address and data have arrived, with the periodic
  and write-triggered clears and the enable of `lsuctrl`.
- Line-address filters that let the load queue skip its search for snoops and
  for store-address checks, and the store buffer its search for snoops, when no
  entry can hold the line. Queue entries load their payload registers only under
  a named write enable, and bound checkers assert that a payload holds without
  it.
- The CSRs pmpcfg0, pmpcfg2, pmpaddr0 to 15 and the block's control register,
  with the 16-entry PMP check of every load and store address in the DATA stage.
- Misaligned loads and stores split into two parts across words, lines and
  pages, each translated and checked on its own.
- The PMA map of four regions set by top parameters, with non-cacheable and
  non-idempotent I/O accesses sent one at a time as uncached reads and writes.
  An I/O load runs only as the oldest operation, and uncached stores reach the
  L2 in program order without coalescing.

## Build and test

The test command is `make ci`. It runs six targets, and `.ci/run` took 31 minutes on 8 cores on a fresh clone:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and at both ends of every parameter range. Every waiver is in `lint/verilator_waivers.vlt` with its reason |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | The one-line RTL mutants of `dv/mutants/table.tsv` for the units listed in `dv/mutants/ci_units.txt`, each applied to a copy and run against its test. It fails on a survivor that is not listed in `dv/mutants/known_survivors.txt`. The table is generated by `python3 scripts/mutants.py draw` (shuf with a fixed random source); since the draw, one row that does not elaborate and two rows whose lines are gone (33 and 45, rewritten when the atomics and uncached outputs became registers) were removed, the test named by ten rows was changed to the test that kills them or, for rows 46 and 47, to the predictor's directed test, row 3 was moved with the queue-position compare into `rtl/flg_pkg.sv` with the same operator, row 29 follows its statement one line down, below the store buffer's new event port, and row 2 follows the WB stage of the load pipe into `rtl/flg_load_pipe_writeback.sv` with row 4 a few lines up in `rtl/flg_load_pipe.sv` |
| `make test` | The top-level testbench on three builds (default, the minimum and the maximum of every range), the compiled programs replayed against their QEMU traces, the four-hart top with its litmus, coherence and atomics tests, the unit testbenches of the L1 and miss handling, the atomics and the PMP, and the L2 model's self-test. It ends with a line `N passed, N failed` |
| `make formal` | The SymbiYosys proofs of `dv/formal/` at small sizes: forwarding selection, store order in the store buffer, the line state's way into M, MSHR entry progress and the replay pick bound (see the formal proofs of the test plan for each depth and engine). It prints one line per proof and `N passed, N failed`, and fails on any proof that fails, errors, times out or is undecided. It took about 4 minutes on a loaded 8-core machine |
| `make coverage` | The default and minimum builds with Verilator's line and user coverage run the tests of `dv/coverage/tests.txt`, and the atomics unit bench runs beside them. `scripts/coverage.py` merges the coverage files with `verilator_coverage`, prints line and branch coverage for every file in `rtl/` (not the checkers or the macro models), removes the lines of `dv/coverage/exclusions.txt`, each with its reason, and counts the cover points of `dv/coverage/cover_points.txt`. It fails under 90% of lines or branches, on a missed cover point that `dv/coverage/known_misses.txt` does not list with its reason, on an exclusion that matches nothing, or on a failed test |

Targets outside CI:

| Target | What it runs |
|---|---|
| `make model` | The Murphi models of the coherence messages, of the L1 pipeline and of two-hart memory ordering with rumur (Debian package `rumur`) |
| `make synth` | The OpenROAD flow's synthesis of the full block on ASAP7, and a setup-timing report at the slow corner |

The tools are those of the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, and the OpenROAD flow scripts in `$FLOW_HOME`. The compiled test
programs also need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`, which `.ci/run` installs. Spike is not served by any package
registry reachable here, so the programs' reference traces come from QEMU's
RISC-V user-mode emulator instead. `scripts/program_traces.py` runs each
program one instruction per translation block with register logging, decodes
each memory instruction from the ELF, and takes its address from the registers
before it and its result from the registers after it.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Load-to-use latency, way-predicted hit | 4 cycles | 4 | `make test` (test `latency`) |
| Load-to-use latency, way mispredict | 5 cycles | 5 | `make test` (test `latency`) |
| Load-to-use latency, forwarded load | 4 cycles | 4 | `make test` (test `latency`) |
| Load-to-use latency, pipe 1 of a bank conflict | none | 5 (10 before the AG-stage retry) | `make test` (test `bank_pairs`) |
| Loads per cycle, L1-resident trace (one store per four loads, random banks) | at least 1.8 | 1.845 | `make test` (test `figure_resident`) |
| Data-way reads per load, directed workloads with stores of every size | at most 1.15 | 1.083 | `make test` (test `figure_way_reads`) |
| Misses outstanding, streaming workload (one 8-byte load to each new line, clean victims, 40-cycle L2) | at least 14 | 14.83 | `make test` (test `figure_streaming`) |
| Misses outstanding, same workload on the L1 and miss-handling unit | at least 14 | 15.86 | `make test` (unit suite `unit_l1`) |
| Store misses outstanding, memset of 600 lines with eight doubleword stores each, 40-cycle L2 | none | 13.46 (0.98 with one MSHR kept for stores) | `make test` (test `figure_store_streaming`) |
| Full LQ searches per snoop, other agents' traffic over held and dropped lines | at most 25% | 24.5% | `make test` (test `figure_snoop_filter`) |
| Murphi models, message model states (both harts load) | | 1,237,634, no error | `make model` |
| Murphi memory ordering model, litmus shapes without a forbidden outcome | MP, CoRR, SB, LR/SC | 7 of 7 shapes, no error | `make model` |
| Line coverage of `rtl/` (27 tests on the default and minimum builds, and the atomics unit bench) | at least 90% | 98.7% (4,203 of 4,257 lines, 6 default arms excluded) | `make coverage` |
| Branch coverage of `rtl/`, same run | at least 90% | 97.5% (1,689 of 1,732 arms) | `make coverage` |
| Test plan cover points hit, same run | all 21 | 21 of 21 | `make coverage` |
| Mutants killed by their test | all but at most two waived | 40 of 48 killed, 5 proved equivalent, 3 waived (missed, one over the limit) | `make mutants` |
| Worst setup slack at the slow corner, 2.78 ns, after synthesis without placement | 0 or more | -0.39 ns (missed), 681,998 cells, measured before the registered victim choice, the dependence predictor and the registered port offers. No later run has finished (see Known issues) | `make synth` |

## Known issues

Limits of the atomics and the load marks:

- An LR completion names the oldest marked load whatever its address, and a
  downgrade of an owned line or an upgrade of a shared one marks loads as an
  invalidation does, so all three can cause re-executions that the read-read
  rule does not need. An upgrade marks them even when the GetM is answered
  without a write by another hart in between. The LQ search for a line lost to
  an eviction or an upgrade passes the filter as a snoop's does, and
  `evt_lq_full_search` counts only the searches for snoops.
- The read-read exposure check compares both parts of a completed split load
  with both parts of a load in WB, which is four word compares per entry and
  pipe. Their cost in area and in the WB-stage timing has not been measured.
- A load is marked two cycles after the line state write that takes its line
  away, because loss notices leave the miss handling from registers and the LQ
  registers them again before its search.

Limits of the split path:

- A split store never forwards. A younger load that needs one of its bytes
  waits until the store has left the store queue. Its second part is matched on
  the page offset alone, so a load can wait for a split store it does not
  overlap.
- A split load that misses in the L1 replays once before its miss is sent,
  because an MSHR is taken only after both parts have passed their checks.
- After a way mispredict of either part, a split load replays with its parts
  two cycles apart and writes back in t+6 or t+7 without a wakeup. With the way
  predictor off, every split load that hits takes this path.
- A completed split load records no forwarding, so an older store that resolves
  later flushes it whenever it overlaps, even when the load took those bytes
  from a younger store.

Verification not done yet:

- `make formal` proves the required properties on the units that own them, not
  on the whole block, and under environment rules taken from the interface
  specification (listed with each proof in the test plan). These are not
  proved:
  - Store order and exactly-once delivery are proved on the store buffer
    alone, not on the SQ and store buffer together, and only by bounded proofs
    of 6 and 8 cycles with at most 3 of the 16 entries in use. These reach one
    or two stores to a byte, but no GetM, grant or loss before a second write.
    The store buffer has a fixed 16 entries, and the solver did not finish a
    run of 10 cycles in 15 minutes. The SQ's push of committed stores in
    program order is covered only by simulation.
  - A line written only while held in M is proved for the store buffer's drain
    gate against a line-state model and for the line-state flops, but not for
    the L1's own write gate in `flg_dcache`. A proof of that gate was not tried,
    because it needs the whole L1 with its data and tag macros. The gate is
    checked in simulation by `a_store_write_owned`. The store buffer proof assumes a loss reaches the
    store buffer in the cycle the L1 gives the line up.
  - Forwarding is proved for the selection in `flg_stlf` only. The merge of the
    forwarded bytes with the L1 data in the load pipe, split stores, and stores
    that resolve between a load's TLB and DATA stages are covered only by
    simulation.
  - Progress is proved for one MSHR entry and the replay pick, each with bounded
    answers from its environment. That the LQ re-marks a replayed load ready
    within a bound, and the starvation count that makes a load urgent, are not
    proved.
  - The proofs run at 4 SQ and 4 LQ entries. The store buffer has a fixed 16
    entries and the MSHR count cannot go below 4, so the store-buffer proofs
    keep at most 3 entries in use, and the MSHR proof takes one entry, which
    holds for any count. The allocation and hand-over across MSHRs
    (`flg_mshr`) is not proved.
- The SymbiYosys mutant miters under `dv/mutants/proofs/` are not run by
  `make formal` or `make mutants`.
- `make pnr` (layout) has not been run.

Coverage:

- The cover point `c_inval_marks_two_loads` (an invalidation that marks two
  completed loads of one line, or one and a load in its WB stage, before they
  commit) was never hit while the snoop flag of a loss notice was read a cycle
  late. It is now hit 186 times in the coverage run.
- No load pass ever ends with the alias outcome, so the arm for it in the LQ's
  outcome decode is dead. The line figure counts it as hit only because the
  decode runs on the pipe's outcome whether or not the pass is valid. Alias
  replays come through the miss handling's wake, which `c_replay_alias` watches.
- The four-hart top is not in the coverage run, because its coverage build
  needs more than 3 GB and was killed for memory while other builds ran. The
  atomics unit bench covers the atomics points instead, and a program
  (`program_amo_store_flood`) fills the store buffer ahead of acquire AMOs on
  the single-hart top.
- The files that miss most are `rtl/flg_amo.sv` (92.6% of lines, 93.9% of
  arms, mostly an SC that finds its line not owned or not reserved, and a line
  lost in the two cycles after an atomic's probe answer), `rtl/flg_snoop.sv`
  (92.9%, 87.7%) and `rtl/flg_sta_pipe.sv` (94.4%, 95.2%). The missed lines
  and arms of a run are in `build/coverage/missed.txt`.
- `make coverage` took about 9 minutes on 8 cores while a mutant run and a
  synthesis shared the machine.

Tests that fail, listed in `dv/tests/known_failures.txt`:

- `figure_snoop_filter_dropped` fails its check of at most 25% full LQ
  searches per snoop (520 for 853 snoops). Its workload was meant to snoop
  mostly lines the hart has dropped, but 740 of the 853 snoops reach a line that
  a load in flight reads, and the LQ filter's checker finds an entry for 811 of
  the 818 searches it lets through. Those searches are required, so the check
  cannot pass on this workload with any filter that meets the specification.
  The test passed only while `evt_lq_full_search` read the snoop flag of a loss
  a cycle late and never pulsed. Its workload or its check must change.

Figures and measured weaknesses:

- The store streaming figure counts busy MSHRs, and a store's MSHR stays busy
  while it holds the grant acknowledgement for the entry that drains first, so
  the figure is higher than the number of GetMs waiting for the L2.
- The resident-trace figure of 1.845 loads per cycle is measured with the core
  model issuing the oldest ready load first. With the core model's random pick
  the oldest load waits long enough to fill the LQ, and the figure is 1.75 to
  1.78.
- Retrying a load that loses its bank in the AG stage in the next cycle of its
  pipe lowered loads per cycle on the resident trace from 1.853 to 1.846,
  because the retry takes that pipe's next issue cycle at once. It also raised
  replays behind a slow store from 2.27 to 2.32, before the dependence
  predictor was merged.
  The likely cause is that a retried load reaches the DATA stage sooner and so
  more often reads before its store data is there, which has not been checked.
- Registering the victim choice a cycle before the take lowered the streaming
  figure from 14.80 to 14.65. A take now needs its set offered three cycles in
  a row (tag read, choice, take), so MSHRs that compete for the victim port
  wait longer.
- A load issued one cycle after the address of an older store to the same bytes
  is always flushed and re-executed, even when the store data is present
  (`stl_distance_p1_*`). Values are correct. It costs a flush.
- Behind a store with a slow data producer a load replays 1.20 times on
  average with the dependence predictor on and 2.66 with it off, with 175 and
  1,375 ordering flushes per 1,000 loads (tests `figure_slow_producer` and
  `figure_slow_producer_mdp_off`). On `figure_mdp_on` and `figure_mdp_off` the
  predictor cuts the flushes from 522 to 5.6 per 1,000 loads and raises the
  replays from 0.06 to 0.35 per load, because the held pass in the TLB stage
  counts as a replay.
- Offering the miss-handling, writeback and store-buffer requests to the L1
  ports from registers adds a cycle between each request and its port. On the
  same tests just before that change, `figure_slow_producer` measured 1.02
  replays and 50 ordering flushes per 1,000 loads, and
  `figure_slow_producer_mdp_off` 2.21 replays and 1,225 flushes. Why the
  flushes behind a slow store rose this much has not been checked. The
  streaming figure rose from 14.67 to 14.83 (the unit's from 15.57 to 15.86),
  because each MSHR is held a few cycles longer while the workload finished in
  6,166 cycles instead of 6,183. The memset of `figure_store_streaming` took
  5,282 cycles instead of 5,210, and loads per cycle on the resident trace went
  from 1.846 to 1.845.
- The dependence predictor drops a training whose SSIT writes find the
  four-entry write queue full, and a load dispatched in a cycle in which the
  SSIT is written finds no set. The SSIT macros are 2,048 x 39, of which 6 bits
  are used, because no narrower 2,048-row ASAP7 macro exists.
- The line filters recompute their bucket maps (four maps of 256 bits in the
  LQ, three of 64 in the store buffer) from every entry each cycle, which costs
  logic of about the size of a decoder per entry. With three maps of 128 bits
  the LQ searched on 26.5% of the snoops of `figure_snoop_filter`, over the
  target, and the figure of 24.5% with four maps of 256 leaves little margin. The LQ filter hashes two lines per entry, because a
  completed split load can hold two. A snoop to a line that a completed load
  holds still searches, so workloads whose snoops hit the hart's recent loads
  search on most snoops (192 of 211 on `sb_snoop_min`). These counts take the
  snoop flag of a loss notice from the same cycle as the notice. Before that
  was fixed, the flag was read a cycle late and the count gave 19.3% on
  `figure_snoop_filter`, and 0 once the loss notices were registered.
- The way predictor's update buffer drops updates when both pipes leave it few
  free cycles. Predictions stay correct, only their accuracy falls.
- Timing at 2.78 ns is not closed. The last synthesis of the full block that
  finished (`make synth`, slow corner, ideal clock, no placement) gave a worst
  setup slack of -0.39 ns and a total negative slack of -1,556 ns, down from
  -4.82 ns. It ran on the design with the victim taken a step after the probe
  answer, line losses sent from registers and store-buffer writes drained from
  a request register, but before the MSHR sharing, the bank retry, the
  registered victim choice, the dependence predictor, the line filters and the
  registered port offers. Its 3,000 worst endpoints were all line-state flops,
  MSHR entry steps and target sets, writeback entry lines, and
  `evt_data_way_reads` (-0.30 ns). Registers in the other units met timing, the
  store buffer's with the least margin (+0.23 ns) and then the LQ's (+0.32 ns).
  The forwarding result registers had +1.2 ns. The worst path ran from an MSHR
  entry's step through the victim arbiter, the victim set, the replacement
  walk, the victim take and the line-state write (3.15 ns). The registered
  victim choice has since taken the replacement walk out of that path, and the
  victim offer register has taken out the victim arbiter and the victim set
  mux.
- `make synth` fails on the current design, so it has no timing figure. The
  flow keeps the hierarchy (`SYNTH_HIERARCHICAL = 1`), and its final
  `check -assert` finds 1,352 problems, all nets with two drivers: the child
  modules that the LQ and the load pipe were split into (`flg_lq_head`,
  `flg_lq_update`, `flg_lq_dependence`, `flg_lq_ordering`,
  `flg_load_pipe_writeback`) each take their parent's whole interface modport,
  so every output of the modport is a port of several children, although only
  one of them drives it. The run took 58 minutes and 13 GB before the check.
  Each child needs a modport of its own with only the signals it drives and
  reads. `make elab` does not see this, because `read_slang` there inlines the
  hierarchy before `check -assert`. Two earlier runs, on the design with the
  dependence predictor and the line filters but before the split, were stopped
  by the out-of-memory killer inside Yosys at 7.2 GB while other jobs held the
  rest of the machine's 24 GB.
- Every request that the miss handling and the store buffer make of the
  tag-port claim and the data bank arbiter now comes from a register or from
  the decode of a step register. The MSHR entries' tag probes, victim reads,
  line-state and tag writes and fill beats are each offered from a register in
  the MSHRs' port arbiter, the writeback entries' line reads from a register in
  the writeback unit, and the store buffer's tag probes from a register in the
  store buffer. Snoop requests still come straight from the snoop unit's step
  register and go ahead of an offer.
- The store buffer's requests reach the L1 through the atomics unit's port
  mux, a 2:1 select whose choice is a register. The atomics unit's
  own requests and the choice are registers, and so is the uncached unit's
  accept of an uncached store, which it raises in the cycle its uncached write
  request is first offered to the L2. A register on the store buffer's side of the mux would
  cost one request every two cycles, because the buffer counts a lane as
  written only in the cycle the L1 takes it (forwarding and the drop of a
  request whose line was lost rely on this). A register without that cost needs
  the store buffer to present its next request to the mux, which has not been
  done.

Known corner cases in the design, found by reading and not yet covered by a
failing test:

- A DTLB fault kept for a page can be claimed by a wrong-path load. The real
  load then walks again and takes the fault later, which is slower but correct.
  The tests `fault_flush_sv39` and `fault_flush_sv48_min` flush such loads
  after the L2 TLB has answered with a fault, both before and after they claim
  it, and check the cause and tval of each re-fetched load's trap against the
  reference model. Every load flushed after its claim walked again.
- The direct MSHR hand-over of a load whose alias flip is set is rare. The tests
  `alias_handover_min` and `alias_handover_default` fill the MSHRs at 4 and 16
  with loads through two names of each page that differ in VA bit 12, and fail
  unless such a hand-over happens. It happened in 5 of 530 hand-overs at 4
  MSHRs and in 11 of 191 at 16, and the values and the L1 checker's one-copy
  assertions pass.

Verification gaps:

- The mutant table has 48 rows in CI: the 29 first drawn (row 18 was removed
  because it does not elaborate), five rows each for the uncached path with the
  PMA map and for the split path with the PMP check, five for the atomics and
  the load marks, and three each for the dependence predictor and the line
  filters. Rows 33 and 45 left the table when their lines were rewritten. Rows
  9, 10 and 35 survive their tests and are proved equivalent with eqy. Rows 15
  and 19 are proved equivalent with SymbiYosys miters (`python3
  scripts/mutants.py prove`). Row 19 is equivalent only up to the power-up
  contents of the way predictor's macro, which are never reset. Row 28 is
  proved at the forwarding port and the load pipe, and the step into the load
  queue is by reading, so it is waived. Row 38 is killed by `split_alias_first`.
  Rows 46 and 47 of the dependence predictor survive every predictor test and
  are listed as survivors until a test is written, which makes three waivers
  where the limit is two. Row 46 (the SSIT copies never enabled) needs a test
  with two trained pairs whose stores resolve at different times, and row 47
  (the LFST kept across a clear) a violation while a store from before the
  clear still waits (`dv/mutants/known_survivors.txt` gives each proof command
  and reason).
- The row 28 miter (`dv/mutants/proofs/row28_stlf.sby`) no longer elaborates,
  because it leaves the load pipe's atomic writeback port unconnected since
  that port was added. Its proof has not been rerun since then.
- The flushed-miss and hand-over tests run at 4 and 16 MSHRs, the ends of the
  parameter range. The formal size of 2 MSHRs is not simulated.
- The reset tests that run below M mode (`load_reset`, `store_reset`,
  `pmp_reset`) send only CSR accesses in the first cycle after a reset, because
  the core model writes the PMP before it dispatches. The `reset_first_*` tests
  dispatch a load, store, LR or AMO, or I/O access in that cycle and issue it in
  the next, in bare M mode only. Atomics after a reset run on the single-hart
  top, whose reference model computes LR and AMO results but not SC outcomes.
- The dependence predictor model of `mdp_*` compares `evt_mdp_wait` only in
  cycles whose dispatches are not near a clear, a training or a flush, because
  the specification does not fix the cycle of a periodic clear or of the SSIT
  writes. Each run prints how many cycles it compared and skipped. A load left
  waiting when `MDP_EN` is cleared is not tested, because the core model runs a
  CSR write only as the oldest operation, when no load can be waiting.
- `figure_snoop_filter` prints full LQ searches per snoop but does not fail
  above the 25% target. `figure_snoop_filter_dropped`, whose snoops go mostly
  to dropped lines, fails above it.
- Lint waivers are listed with their reasons in `lint/verilator_waivers.vlt`.
  The bound checkers, which hold the concurrent assertions, are not read by
  `make elab`, because Yosys does not take concurrent assertions.

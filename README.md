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
[doc/interface.rst](doc/interface.rst), the coherence protocol in
[doc/coherence.rst](doc/coherence.rst), and the memory ordering model of two
harts in [doc/memory_model.rst](doc/memory_model.rst). The design review table is
[doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst) and the known issues
[doc/known_issues.rst](doc/known_issues.rst). The implementation guide
[doc/implementation.rst](doc/implementation.rst) describes how the block is
synthesized, budgeted, laid out and simulated as a netlist, and what CI costs.
The CSR addresses and fields are in the C header
[sw/flg_lsu_regs.h](sw/flg_lsu_regs.h).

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
  store-address ordering check over completed loads, with each word of a
  completed split load judged on its own forwarded bytes. A load still in a
  pipe when an older store's address resolves over it forwards there or
  replays, and is never flushed for it.
- Store queue, store-address pipe, and byte-granular store-to-load forwarding
  from the store queue and store buffer. Each part of a split store forwards on
  its own physical word. A coalescing store buffer of `SB_ENTRIES` entries
  (16 by default) drains in M state with fence epochs, FENCE, FENCE.TSO,
  FENCE.I and SFENCE.VMA.
- A store-set dependence predictor (2,048-entry SSIT packed eight sets to a row
  in three single-port 256x64 macros, one per dispatch slot, trained by
  read-modify-write, and a 64-entry LFST). A load trained by an ordering
  violation or an in-pipe replay is parked at issue without a pipe pass and
  replays once its store's address and data have arrived. The predictor has
  the periodic and write-triggered clears and the enable of `lsuctrl`.
- Line-address filters that let the load queue skip its search for snoops and
  for store-address checks (a 12-bit partial line tag per load and split
  part), and the store buffer its search for snoops (a 12-bit tag per entry),
  when no entry can hold the line. Both use one filter module
  (`flg_line_tag_filter`), which also holds each comparator bank's lookup
  line, so a skipped search does not toggle the comparators. The LQ's line
  comparators are a module of their own (`flg_lq_line_match`). Queue entries
  load their payload registers only under a named write enable, and bound
  checkers assert that a payload holds without it.
- The CSRs pmpcfg0, pmpcfg2, pmpaddr0 to 15 and the block's control register,
  with the 16-entry PMP check of every load and store address, made in the TLB
  stage on the DTLB's physical address and used from a register in the DATA
  stage.
- Misaligned loads and stores split into two parts across words, lines and
  pages, each translated and checked on its own.
- The PMA map of four regions set by top parameters, with non-cacheable and
  non-idempotent I/O accesses sent one at a time as uncached reads and writes.
  An I/O load runs only as the oldest operation, and uncached stores reach the
  L2 in program order without coalescing.

## Build and test

The test command is `make ci`. It runs `make builds` first, beside lint and
elab, then test, mutants, formal and coverage, all under one make jobserver
with a slot per core (`CI_JOBS`, the output of `nproc` unless you set it).
No check is left out of `make ci` to save time, and the test runner's line
`N passed, N failed` is its last line. `.ci/run` installs what the run needs
on a fresh clone and then runs `make ci`.

You run the tests whose names match a regular expression with the test
runner, which builds only the configurations that those tests need:

```
python3 dv/run_tests.py --only 'latency' --jobs 2 --no-units
```

The last `.ci/run`, on a fresh clone of 6372ab7 (`CI=true`, an empty HOME,
no standard input) on an 8-core machine that ran two to four layouts beside
it, passed every check (340 tests passed and 0 failed, six known failures not
counted) in 47 min 48 s and 216.2 CPU minutes, which misses its aims of
30 minutes and 200 CPU minutes (see the implementation guide, CI). The
commits after 6372ab7 change only documents.

| Target | In `make ci` | What it runs |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the default build and at both ends of every parameter range, slang on the testbenches around those builds, on the two- and four-hart tops and on the unit benches, and the Verible format check. Every waiver is in `lint/verilator_waivers.vlt` with its reason |
| `make elab` | yes | Yosys reads the whole design with its hierarchy kept, as the synthesis flow does, and checks it for latches, combinational loops, undriven and multiply driven nets, then flattens it and checks again |
| `make builds` | yes | The default, minimum and maximum single-hart tops and the two- and four-hart tops, Verilated without grouping and compiled at `-O0` (the Verilator runtime of the multi-hart tops at `-O1`) through ccache. The default, minimum and two-hart builds carry line and user coverage. Each build prints its wall and CPU time and how many of its objects came from ccache |
| `make mutants` | yes | The one-line RTL mutants of `dv/mutants/table.tsv` for the units of `dv/mutants/ci_units.txt`, except the rows of `dv/mutants/pending_rows.txt`, each applied to a copy of `rtl/` and run against its test, up to one row per core and per 4 GB of memory at once (3 GB under `make ci`, where every build and test waits for a jobserver slot), the multi-hart rows first, each row once the unmutated build of its configuration is done, with the equivalence proofs of `dv/mutants/proofs.txt` beside them once the unmutated builds are done. An eqy proof tries Yosys's SAT induction on each partition before SymbiYosys. Each row's line gives its build time and how many objects ccache served from that unmutated build. A row is killed only when its test fails. It fails on a survivor that `dv/mutants/known_survivors.txt` does not list, on a row whose line is gone, on a build failure, wall-clock limit or runner error, on a proof that does not pass, and on more than two waived survivors |
| `make test` | yes | The top-level testbench on the default, minimum and maximum builds, the compiled programs checked against Spike's commit log, the two-hart top with the one- and two-hart litmus, coherence and atomics tests, the four-hart top with the three- and four-hart tests, the unit testbenches of the L1 and miss handling, the atomics and the PMP, and the L2 model's self-test. Every test on a coverage build and the atomics bench write a coverage file. A failed test counts as a known failure only when `dv/tests/known_failures.txt` lists it and every error line of its run contains one of the texts quoted in its listing. `dv/run_tests.py --only` with a pattern that matches no test fails |
| `make formal` | yes | The SymbiYosys proofs of `dv/formal/proofs_ci.txt` at the formal size (4 LQ and 4 SQ entries, 4 store-buffer entries, 2 MSHRs, the L1 at 4 ways), at most four at a time. It prints one line per proof with its wall and CPU seconds and `N passed, N failed`, and fails on any proof that fails, errors, runs past 600 s or is undecided, on an unreached cover, and on a proof file that no list names. `FORMAL_JOBS` sets the proofs run at once, and `FORMAL_ONLY` (a regular expression of proof names) runs part of the list |
| `make coverage` | yes | The default, minimum and two-hart builds, which carry Verilator's line and user coverage, run the tests of `dv/coverage/tests.txt`, and the atomics unit bench runs beside them. Under `make ci` the target runs `make coverage-from-test` instead, which waits for `make test`, checks in its log that those tests and the bench passed, and takes the files that run wrote. `scripts/coverage.py` merges the files, prints line and branch coverage for every file in `rtl/` (not the checkers or the macro models), removes the lines of `dv/coverage/exclusions.txt` with their reasons, and counts the cover points of `dv/coverage/cover_points.txt`. It fails under 90% of lines or branches, on a missed cover point that `dv/coverage/known_misses.txt` does not list, on an exclusion that matches nothing, or on a failed test |
| `make formal-long` | no | The proofs of `dv/formal/proofs_long.txt`, which run past CI's time limit: committed stores over the SQ with its store buffer from the commit port to the L1 write port, the whole busy time of an MSHR at 2 MSHRs, and the store buffer's drain bound (3,600 s each) |
| `make mutants-all` | no | Every row of the mutant table, the rows of `dv/mutants/pending_rows.txt` included (row 53 at present) |
| `make model` | no | The Murphi models of the coherence messages, of the L1 pipeline and of two-hart memory ordering with rumur (Debian package `rumur`) |
| `make synth` | no | The OpenROAD flow's synthesis of the block on ASAP7 by units (see the implementation guide, Synthesis): one flow run per unit instance and one for the top's own logic, several at once, the netlists joined, the whole block timed in OpenSTA at the slow corner, and the area table |
| `make area` | no | The area table (`scripts/area_report.py`) of the joined netlist of the last `make synth` |
| `make netlist-sim` | no | The joined netlist of `make synth`: the test `latency` of the default build in Verilator, on the netlist turned into plain logic by yosys and built unit by unit into libraries, and a reset from X in Icarus with the ASAP7 cell models that checks every control output of `flg_lsu`. `NETLIST_SIM_ARGS` can put one unit netlist in place of its RTL (`--substitute`) or reset each unit netlist alone (`--units`) |
| `make pnr` | no | The stock flow through detailed route on one unit or child (`UNIT=amo` by default, or any config of `syn/` but `config.mk` and `unit.mk`), from `syn/<unit>.mk` and `syn/<unit>.sdc`, with a report of slack at both corners, area, routing, DRC count, power, run time and peak memory |
| `make unit-synth` | no | The flow's synthesis of one unit alone (`UNIT=amo` by default, or any config of `syn/` that has its SDC) and a setup-timing report of its netlist at the slow corner without placement |
| `make module-synth` | no | Yosys synthesis of one module alone (`MODULE=flg_sb` by default), mapped by ABC on the slow-corner RVT cells with yosys's own script or, with `ABC=speed`, the flow's speed script, under a wall-clock limit, with its time, cell counts and logic depth |
| `make filter-area` | no | Yosys and ABC on the ASAP7 slow-corner libraries synthesize each line filter and the line comparators that it gates, each alone, at the LQ's size and at the store buffer's. It prints the flops, cells and area of each and fails unless each filter is below its comparators |

The tools are those of the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, and the OpenROAD flow scripts in `$FLOW_HOME`.
`.ci/run` installs the Debian packages `gcc-riscv64-unknown-elf`,
`device-tree-compiler`, `qemu-user`, `ccache` and `time`, and Spike from the
Python package `spike` 0.0.5.dev20 with pip into `build/spike`.
`scripts/program_traces.py` builds each program bare-metal, runs it in Spike
until it writes `tohost`, and builds its trace from Spike's `--log-commits`
log. Every committed load value and the final memory are checked against that
log. The misaligned program is traced in QEMU's user-mode emulator instead,
because Spike in this package traps on misaligned accesses.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Load-to-use latency, way-predicted hit | 4 cycles | 4 | `make test` (test `latency`) |
| Load-to-use latency, way mispredict | 5 cycles | 5 | `make test` (test `latency`) |
| Load-to-use latency, forwarded load | 4 cycles | 4 | `make test` (test `latency`) |
| Load-to-use latency, pipe 1 of a bank conflict | none | 5, on 6 bank-conflict pairs issued in one cycle. The test fails when fewer than 4 pairs of a kind issue in one cycle, when a pipe-1 load that lost its bank conflict takes 4 cycles or fewer, and when any other load of a pair takes longer than 4 | `make test` (test `bank_pairs`) |
| Loads per cycle, L1-resident trace (256 lines or 16 KiB warmed by its first 3,000 operations, 8-byte loads to random lines and banks, an 8-byte store every fifth operation, three dispatches a cycle, commits of up to three loads and three stores a cycle, oldest ready load first), each of 16 draws | at least 1.8 on every draw | 1.850 to 1.875 over 16 draws: 1.854 to 1.871 on eight seeds of the Sv39 trace (6,000 timed operations, `figure_resident` 1.868 over 2,569 timed cycles), 1.850 to 1.875 on eight seeds of 256 lines packed upward from 128 MiB in bare mode with line i moved up by (i mod 3) MiB (9,000 timed operations). Each test asserts at least 1.8 loads per cycle and at most 1.15 data-way reads per load in its timed window. Each also fails on a way mispredict or a cycle of dispatch held by a full SQ in its timed window, and none occurred on any draw | `make test` (tests `figure_resident`, `figure_resident_seed2` to `_seed8`, `figure_resident_bare_seed1` to `_seed8`) |
| Data-way reads per load, directed workloads with stores of every size | at most 1.15 | 1.118 | `make test` (test `figure_way_reads`) |
| Misses outstanding, streaming workload (one 8-byte load to each new line, clean victims, 40-cycle L2) | at least 14 | 14.79 | `make test` (test `figure_streaming`) |
| Misses outstanding, same workload on the L1 and miss-handling unit | at least 14 | 14.61 | `make test` (unit suite `unit_l1`) |
| Store misses outstanding, memset of 600 lines with eight doubleword stores each, 40-cycle L2 | none | 13.23 | `make test` (test `figure_store_streaming`) |
| Full LQ searches per snoop, other agents' traffic over held and dropped lines | at most 25% | 23.0% (59 of 256 snoops) | `make test` (test `figure_snoop_filter`) |
| Full LQ searches per snoop, snoops to lines no load reads | at most 25% | 1.6% (5 of 317 snoops) | `make test` (test `figure_snoop_filter_dropped`) |
| Full LQ searches per snoop, summed over every single-hart test with snoops | at most 25% | 21.9% (2,381 of 10,892 snoops over 78 tests, the known failures left out). Tests that aim snoops at lines that loads hold search on most of them, 93.5% of 690 in `sb_snoop_upgrade_min` and every one of 32 to 60 snoops in `inval_window`, `flush_race_exposed` and the `expose_*_flush` tests, and `figure_sb_filter` gives 26.2% | `make test` (check `figure_snoop_sum`, in the `.ci/run` of 6372ab7) |
| LQ line filter, with its held comparator operands, against the LQ line comparators that it gates, 144 line slots and 2 lookups | filter below the comparators | 100 flops, 7,441 cells, 1,045.6 um2 against 0 flops, 20,191 cells, 2,752.3 um2 (the comparators read 7,200 line-address bits held in the LQ entries). In a run on the RTL of f47a113, Yosys and ABC took 4 s of wall clock on the filter and 7 s on the comparators, with a load average of about 9 on 8 cores | `make filter-area` |
| Store buffer line filter, with its held comparator operand, against the same comparators at 16 line slots and 1 lookup | filter below the comparators | 50 flops, 887 cells, 120.6 um2 against 0 flops, 1,169 cells, 155.3 um2 | `make filter-area` |
| Full store buffer searches per snoop, stores to 12 lines and snoops to other lines | none (the test's bound from the filter's tags is 0.022) | 0.003 (1 search for 363 snoops) | `make test` (test `figure_sb_filter`) |
| Full store buffer searches per snoop, 30% of snoops to the 12 stored lines | none (bound 0.300) | 0.066 | `make test` (test `sb_filter_held`) |
| Cycles in which a comparator bank's lookup operand changed, against its full searches and against the changes of the lookup line itself (what the comparators would see without the held operand) | none, and no change in a cycle whose lookup the filter skipped | `figure_snoop_filter`: LQ loss bank 66 changes for 67 searches (492 line changes), LQ store-address bank 53 for 53 (353), store buffer 2 for 2 (1,620). `figure_sb_filter`: 96 for 96 (411), 182 for 255 (816), 1 for 1 (1,585). `filter_races`: 136 for 154 (154), 908 for 1,126 (1,122), 80 for 95 (539) | `make test` (tests `figure_snoop_filter`, `figure_sb_filter`, `filter_races`) |
| Ordering flushes per 1,000 loads behind a slow store producer, predictor on and off | none | 0 and 7.5 | `make test` (tests `figure_slow_producer`, `figure_slow_producer_mdp_off`) |
| Replays per load behind a slow store producer, predictor on and off | none (the check `figure_slow_producer_ratio` asks for on at most a tenth of off) | 0.122 and 1.291 over 400 rounds | `make test` (same tests) |
| Replays per load from the early store match at equal page offsets in other pages, page-aligned copies and a stack frame copied to the heap | none (the design keeps the match on the page offset while this is at most 2%, see the known issues) | 0.7% (9 of 1,353 loads). The test fails above 2% and when no load met an older store at its page offset in another page | `make test` (test `figure_page_offsets`) |
| SSIT macro area, three 256x64 macros | none | 2,063.9 um2, the macro area of `u_mdp` in the area table, from the slow-corner Liberty area of 687.971 um2 a macro. The LEF outline of each macro is 16.72 by 42.0 um, which gives 2,106.7 um2 for the three | `make synth` (area table, also printed by `make area`) |
| Murphi models, message model states (both harts load) | | 1,237,634, no error | `make model` |
| Murphi memory ordering model, litmus shapes without a forbidden outcome | MP, CoRR, SB, LR/SC | 7 of 7 shapes, no error | `make model` |
| Line coverage of `rtl/`, default, minimum and two-hart builds and the atomics unit bench | at least 90% | 99.3% (4,653 of 4,688), 21 of 21 cover points, in the `.ci/run` of 6372ab7 | `make coverage` |
| Branch coverage of `rtl/`, same run | at least 90% | 97.9% (1,825 of 1,864) | `make coverage` |
| Mutants killed by their test | all but at most two waived | 63 killed, 0 unlisted survivors, 11 known survivors (9 proved equivalent in the run, 2 waived with a partial proof, rows 28 and 71), in 35.7 minutes of the `.ci/run` of 6372ab7. Row 53 is held out in `dv/mutants/pending_rows.txt`. The target is not met, because row 53 survives its test and is neither killed nor proved equivalent, which leaves three unresolved rows against the limit of two (see the known issues) | `make mutants` (row 53 in `make mutants-all`) |
| Formal proofs of the CI list | all pass | 32 of 32 passed in the `.ci/run` of 6372ab7 (20.6 min beside the other targets, 5.6 CPU minutes) | `make formal` |
| Worst setup slack at the slow corner, 2.78 ns, after synthesis without placement | 0 or more | +199.3 ps, TNS 0, on the path from `ld_issue_lq_index` to the tag macros' address pins, in the present join (see Synthesis results) | `make synth` |
| Netlist simulation of the present join | one top-level test passes on the netlist, and every control output is known after reset from X | On the joined netlist of a `make synth` of the present RTL (run on 3b3abd4, whose area table and slacks equal the present join's), `latency` passes in Verilator (4 cycles on a predicted hit and on a forwarded load, 5 on a way mispredict), and the netlist leaves reset from X in Icarus with all 41 control outputs of `flg_lsu` known in the 8 cycles after the reset (26 of them unknown before the first clock edge). The atomics unit's netlist alone leaves reset from X with its 18 control outputs known. The largest step is the Icarus compile, 117 s at 11.21 GB | `make netlist-sim` (`--only verilator`; `--only icarus --memory-limit 13`; `--only icarus --units u_amo`) |

## Synthesis results

`make synth` synthesizes the block on ASAP7 unit by unit and joins the unit
netlists. The present join comes from one whole `make synth` of the RTL of
365345c. The only later change under `rtl/` is to the MSHR's bound checker,
which synthesis does not read, so the join is that of the present RTL. The join meets 2.78 ns at the slow corner
before placement (see Measured results). Its worst hold slack before placement
is -5.4 ps (the timing step of `make synth` with the present block SDC), on the
CSR inputs `satp_asid` that go straight to the DTLB's flops. The block is timed
with an ideal clock, and the flow's hold repair in each unit layout pads such
paths against the unit's own SDC.
The run time of each unit and the worst paths are in the implementation
guide, Synthesis. The area table of the join (`make area`, slow-corner
Liberty areas):

| Instance | Module | Std cells | Flops | Std-cell area | Macros | Macro area |
|---|---|---|---|---|---|---|
| `u_load_pipe0` | `flg_load_pipe` | 16,649 | 1,219 | 2,017.3 um2 | 0 | 0 |
| `u_load_pipe1` | `flg_load_pipe` | 16,649 | 1,219 | 2,017.3 um2 | 0 | 0 |
| `u_lq` | `flg_lq` | 398,710 | 21,429 | 47,083.2 um2 | 0 | 0 |
| `u_sq` | `flg_sq` | 267,577 | 25,369 | 33,412.6 um2 | 0 | 0 |
| `u_amo` | `flg_amo` | 5,826 | 606 | 733.6 um2 | 0 | 0 |
| `u_dtlb` | `flg_dtlb` | 47,579 | 5,619 | 6,853.8 um2 | 0 | 0 |
| `u_mdp` | `flg_mdp` | 50,224 | 4,989 | 6,130.1 um2 | 3 | 2,063.9 um2 |
| `u_csr` | `flg_lsu_csr` | 25,411 | 2,851 | 3,189.5 um2 | 0 | 0 |
| `u_dcache` | `flg_dcache` | 192,623 | 11,173 | 21,521.5 um2 | 130 | 28,722.8 um2 |
| `u_mshr` | `flg_mshr` | 98,858 | 10,628 | 12,806.0 um2 | 0 | 0 |
| `u_uncached` | `flg_uncached` | 2,052 | 434 | 306.4 um2 | 0 | 0 |
| Total | | 1,122,176 | 85,540 | 136,074.4 um2 | 133 | 30,786.7 um2 |

## Layout results

The block is laid out unit by unit, and the four largest units child by
child, each from its own config and SDC in `syn/` (see the implementation
guide, Layout). Every layout below ran `make pnr UNIT=<config>` (through
`syn/run_pnr.sh`) with `PNR_NETLIST` set to a unit netlist of `make synth` of
the present RTL, from which the flow takes the child, except the store
buffer's line filter and the L1 data array, which the flow synthesizes alone.
The LQ children at the smallest build took the LQ's netlist at 32 entries
from `make unit-synth UNIT=lq UNIT_SIZE=min`. Each was timed at WC and BC
against the config's SDC in `syn/`, which the budget run of the present join
writes with the block's minimum input delay of 12 ps, and each meets setup
and hold at both corners with no negative slack, no DRC violation and every
signal pin touched by a routed shape of its net, as `make pnr` reports it
(the report does not trace connectivity, see the known issues). Cells are
counted after synthesis and after layout (buffers, clock-tree and tap cells
added), and utilization counts standard cells and macros against the core.
"Dense pins" means the pins sit on every track of two layers per edge. Peak
memory is in GiB. Several layouts ran at once with 1 to 4 threads each on an
8-core machine, so run times depend on the load.

### Signed off on the present netlists and SDCs

The 52 configs below are signed off. The layouts of `dcache_bank_arb`,
`dcache_lookup`, `dcache_return`, `dcache_write_gate`, `lq_alloc`,
`lq_control`, `lq_expose_match`, `lq_head` (smallest build), `lq_pipe_read`
(smallest build), `lq_va`, `mshr_alloc`, `mshr_dc_arb`, `mshr_snoop` and
`sq_sb_entries` were made before the present SDCs were written and were timed
again against them with `syn/run_pnr.sh --report-only`, which gives their
slacks, while their run time and peak memory are those of the layout run.
Those layouts and that of `amo` took the netlists of an earlier `make synth`
of the present RTL, with the same area table as the present join.
The layout of `csr` was resumed by `make pnr` from the steps that an earlier
run of the same netlist and SDC, stopped for memory in detailed route, had
finished, so its run time covers only the steps after those.

| Unit | Size | Cells, synthesis / layout | Core area, utilization | Standard-cell area | Macro area | Setup WNS, TNS at WC | Setup WNS, TNS at BC | Hold WNS at WC, BC | DRC | Power at WC | Peak memory | Run time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| L1 bank arbiter (`make pnr UNIT=dcache_bank_arb`) | default, 50% utilization, dense pins | 4,927 / 5,263 | 991 um2, 53.1% | 527 um2 | none | +432.4 ps, 0 ps | +539.3 ps, 0 ps | +93.4 ps, +50.3 ps | 0 | 0.13 mW | 2.2 GB | 42 min 53 s |
| L1 data array (`make pnr UNIT=dcache_data`) | default, 42% utilization, 64 macros in a grid of 4 by 16 | 0 / 5,312 with 64 macros | 53,404 um2, 43.0% | 486 um2 | 22,472 um2 | +491.4 ps, 0 ps | +609.7 ps, 0 ps | +68.2 ps, +43.9 ps | 0 | 70.90 mW | 9.1 GB | 25 min 44 s |
| L1 lookup stages (`make pnr UNIT=dcache_lookup`) | default, 34.5% utilization, dense pins | 25,703 / 30,605 | 7,757 um2, 39.8% | 3,084 um2 | none | +122.4 ps, 0 ps | +634.2 ps, 0 ps | +92.3 ps, +48.7 ps | 0 | 2.67 mW | 8.8 GB | 97 min 55 s |
| L1 return stages (`make pnr UNIT=dcache_return`) | default, 50% utilization, dense pins | 21,697 / 21,728 | 4,116 um2, 50.7% | 2,088 um2 | none | +768.4 ps, 0 ps | +898.6 ps, 0 ps | +29.5 ps, +20.9 ps | 0 | 1.36 mW | 6.3 GB | 69 min 25 s |
| L1 line state (`make pnr UNIT=dcache_state`) | default, 50% utilization, dense pins | 35,968 / 37,937 | 9,511 um2, 53.6% | 5,094 um2 | none | +551.4 ps, 0 ps | +791.8 ps, 0 ps | +41.5 ps, +24.5 ps | 0 | 3.93 mW | 16.0 GB | 93 min 11 s |
| L1 tag array (`make pnr UNIT=dcache_tags`) | default, 20% utilization, 64 macros in a grid of 8 by 8 | 541 / 4,896 with 64 macros | 22,038 um2, 21.6% | 414 um2 | 4,358 um2 | +59.5 ps, 0 ps | +396.7 ps, 0 ps | +90.7 ps, +51.7 ps | 0 | 70.80 mW | 8.2 GB | 20 min 27 s |
| L1 store write gate (`make pnr UNIT=dcache_write_gate`) | default, 50% utilization, dense pins | 10,033 / 11,477 | 1,848 um2, 56.4% | 1,042 um2 | none | +460.8 ps, 0 ps | +538.8 ps, 0 ps | +54.9 ps, +31.1 ps | 0 | 0.40 mW | 3.2 GB | 38 min 11 s |
| Load pipe 0 (`make pnr UNIT=load_pipe0`) | default, 12% utilization | 16,649 / 19,426 | 16,761 um2, 13.6% | 2,276 um2 | none | +48.0 ps, 0 ps | +194.9 ps, 0 ps | +75.5 ps, +48.0 ps | 0 | 2.24 mW | 11.3 GB | 23 min 24 s |
| Load pipe 1 (`make pnr UNIT=load_pipe1`) | default, 12% utilization | 16,649 / 19,424 | 16,761 um2, 13.6% | 2,273 um2 | none | +74.4 ps, 0 ps | +204.1 ps, 0 ps | +23.6 ps, +8.6 ps | 0 | 2.23 mW | 11.3 GB | 28 min 48 s |
| LQ allocation and pointers (`make pnr UNIT=lq_alloc`) | default, 50% utilization, dense pins | 16,655 / 18,531 | 4,611 um2, 54.9% | 2,531 um2 | none | +210.3 ps, 0 ps | +367.1 ps, 0 ps | +63.4 ps, +31.3 ps | 0 | 3.79 mW | 6.2 GB | 54 min 31 s |
| LQ entry control state (`make pnr UNIT=lq_control`) | default, 43.8% utilization, dense pins | 14,144 / 18,773 | 4,386 um2, 53.2% | 2,333 um2 | none | +206.2 ps, 0 ps | +270.8 ps, 0 ps | +67.4 ps, +33.7 ps | 0 | 2.32 mW | 5.1 GB | 67 min 34 s |
| LQ dependence holds (`make pnr UNIT=lq_dependence`) | default, 50% utilization | 10,517 / 10,417 | 2,724 um2, 51.0% | 1,390 um2 | none | +598.4 ps, 0 ps | +743.4 ps, 0 ps | +69.0 ps, +51.8 ps | 0 | 1.15 mW | 6.8 GB | 24 min 28 s |
| LQ exposure picks (`make pnr UNIT=lq_expose`) | default, 50% utilization, dense pins | 9,283 / 10,123 | 1,975 um2, 53.8% | 1,063 um2 | none | +15.7 ps, 0 ps | +538.4 ps, 0 ps | +91.2 ps, +53.9 ps | 0 | 0.41 mW | 5.4 GB | 52 min 44 s |
| LQ exposure compare (`make pnr UNIT=lq_expose_match`) | default, 11.7% utilization, dense pins | 12,057 / 20,999 | 14,255 um2, 16.3% | 2,319 um2 | none | +1,155.5 ps, 0 ps | +1,653.5 ps, 0 ps | +230.4 ps, +148.7 ps | 0 | 0.83 mW | 5.6 GB | 80 min 17 s |
| LQ line filter (`make pnr UNIT=lq_filter`) | default, 10.5% utilization, dense pins | 7,156 / 10,839 | 9,948 um2, 13.3% | 1,326 um2 | none | +181.6 ps, 0 ps | +365.5 ps, 0 ps | +89.7 ps, +52.7 ps | 0 | 0.89 mW | 6.4 GB | 24 min 18 s |
| LQ head offer (`make pnr UNIT=lq_head UNIT_SIZE=min`) | smallest build (LQ 32), 6.8% utilization, dense pins | 12,036 / 16,956 | 15,066 um2, 9.3% | 1,395 um2 | none | +759.3 ps, 0 ps | +1,171.8 ps, 0 ps | +24.4 ps, +20.1 ps | 0 | 0.60 mW | 9.8 GB | 58 min 8 s |
| LQ line comparators (`make pnr UNIT=lq_line_match`) | default, 15.6% utilization, dense pins | 10,160 / 17,256 | 9,479 um2, 21.1% | 2,002 um2 | none | +552.3 ps, 0 ps | +982.1 ps, 0 ps | +252.3 ps, +182.4 ps | 0 | 0.69 mW | 4.1 GB | 31 min 18 s |
| LQ invalidation marks (`make pnr UNIT=lq_loss`) | default, 50% utilization, dense pins | 1,072 / 1,961 | 268 um2, 74.8% | 200 um2 | none | +1,054.2 ps, 0 ps | +1,131.7 ps, 0 ps | +16.2 ps, +16.0 ps | 0 | 0.09 mW | 1.2 GB | 11 min 51 s |
| LQ ordering status (`make pnr UNIT=lq_order_status`) | default, 7.6% utilization, dense pins | 1,207 / 2,359 | 1,276 um2, 14.2% | 181 um2 | none | +586.3 ps, 0 ps | +632.4 ps, 0 ps | +46.0 ps, +29.7 ps | 0 | 0.04 mW | 1.0 GB | 11 min 29 s |
| LQ reads for a load pipe (`make pnr UNIT=lq_pipe_read UNIT_SIZE=min`) | smallest build (LQ 32), 5.2% utilization, dense pins | 8,486 / 11,157 | 13,820 um2, 6.6% | 917 um2 | none | +131.4 ps, 0 ps | +363.1 ps, 0 ps | +49.0 ps, +30.3 ps | 0 | 0.30 mW | 4.2 GB | 39 min 36 s |
| LQ replay selector (`make pnr UNIT=lq_replay`) | default, 50% utilization | 3,742 / 4,096 | 707 um2, 54.6% | 386 um2 | none | +256.3 ps, 0 ps | +453.6 ps, 0 ps | +69.9 ps, +41.2 ps | 0 | 0.25 mW | 1.5 GB | 19 min 56 s |
| LQ store-address search (`make pnr UNIT=lq_search`) | default, 20.9% utilization, dense pins | 8,059 / 12,498 | 4,067 um2, 29.0% | 1,178 um2 | none | +64.3 ps, 0 ps | +513.4 ps, 0 ps | +88.7 ps, +61.0 ps | 0 | 0.40 mW | 7.9 GB | 32 min 38 s |
| LQ entry status (`make pnr UNIT=lq_status UNIT_SIZE=min`) | smallest build (LQ 32), 6.1% utilization, dense pins | 5,219 / 10,957 | 7,261 um2, 11.9% | 864 um2 | none | +671.5 ps, 0 ps | +815.4 ps, 0 ps | +44.5 ps, +44.5 ps | 0 | 0.34 mW | 3.1 GB | 38 min 12 s |
| LQ pass resolution (`make pnr UNIT=lq_update_pass`) | default, 50% utilization, dense pins | 1,149 / 953 | 247 um2, 45.2% | 112 um2 | none | +183.6 ps, 0 ps | +395.5 ps, 0 ps | +44.7 ps, +36.1 ps | 0 | 0.07 mW | 0.9 GB | 8 min 13 s |
| LQ result write (`make pnr UNIT=lq_update_result UNIT_SIZE=min`) | smallest build (LQ 32), 31% utilization, dense pins | 15,210 / 18,576 | 4,319 um2, 36.4% | 1,573 um2 | none | +576.1 ps, 0 ps | +799.6 ps, 0 ps | +153.0 ps, +105.9 ps | 0 | 0.72 mW | 3.0 GB | 39 min 41 s |
| LQ entry step (`make pnr UNIT=lq_update_step`) | default, 37.5% utilization, dense pins | 23,633 / 27,536 | 5,859 um2, 42.9% | 2,510 um2 | none | +26.2 ps, 0 ps | +322.8 ps, 0 ps | +125.4 ps, +92.9 ps | 0 | 0.81 mW | 7.7 GB | 52 min 42 s |
| LQ address write (`make pnr UNIT=lq_update_va`) | default, 49.4% utilization, dense pins | 21,858 / 24,258 | 4,046 um2, 52.2% | 2,113 um2 | none | +483.1 ps, 0 ps | +698.6 ps, 0 ps | +243.5 ps, +164.6 ps | 0 | 0.97 mW | 3.5 GB | 44 min 58 s |
| LQ wake match (`make pnr UNIT=lq_update_wake`) | default, 29.8% utilization, dense pins | 8,655 / 13,038 | 3,866 um2, 38.4% | 1,483 um2 | none | +210.3 ps, 0 ps | +411.3 ps, 0 ps | +197.8 ps, +149.7 ps | 0 | 0.52 mW | 2.4 GB | 22 min 34 s |
| LQ virtual addresses (`make pnr UNIT=lq_va`) | default, 19.1% utilization, dense pins | 14,832 / 23,837 | 15,198 um2, 23.7% | 3,607 um2 | none | +578.8 ps, 0 ps | +785.2 ps, 0 ps | +102.6 ps, +50.8 ps | 0 | 4.32 mW | 10.6 GB | 74 min 37 s |
| MSHR allocator (`make pnr UNIT=mshr_alloc`) | default, 50% utilization, dense pins | 13,050 / 14,174 | 3,010 um2, 53.5% | 1,610 um2 | none | +81.7 ps, 0 ps | +343.5 ps, 0 ps | +55.3 ps, +30.8 ps | 0 | 1.19 mW | 4.6 GB | 64 min 4 s |
| MSHR coherence channels (`make pnr UNIT=mshr_coh_port`) | default, 50% utilization, dense pins | 6,309 / 8,329 | 1,629 um2, 60.6% | 988 um2 | none | +476.1 ps, 0 ps | +983.3 ps, 0 ps | +67.4 ps, +50.4 ps | 0 | 0.91 mW | 2.8 GB | 26 min 7 s |
| MSHR L1 port arbiter (`make pnr UNIT=mshr_dc_arb`) | default, 50% utilization, dense pins | 6,691 / 7,902 | 1,456 um2, 57.3% | 834 um2 | none | +429.0 ps, 0 ps | +503.3 ps, 0 ps | +65.2 ps, +9.6 ps | 0 | 1.43 mW | 2.7 GB | 26 min 9 s |
| MSHR entry (`make pnr UNIT=mshr_entry`) | default, 50% utilization, dense pins | 1,431 / 2,120 | 392 um2, 64.0% | 251 um2 | none | +395.1 ps, 0 ps | +611.1 ps, 0 ps | +36.0 ps, +24.0 ps | 0 | 0.43 mW | 1.2 GB | 12 min 14 s |
| MSHR fill buffer (`make pnr UNIT=mshr_fill_buffer`) | default, 50% utilization | 10,637 / 10,649 | 3,046 um2, 52.0% | 1,583 um2 | none | +1,097.2 ps, 0 ps | +1,319.8 ps, 0 ps | +30.1 ps, +19.2 ps | 0 | 1.64 mW | 3.7 GB | 25 min 21 s |
| MSHR wakeups and grants (`make pnr UNIT=mshr_notify`) | default, 50% utilization, dense pins | 2,597 / 3,469 | 544 um2, 62.9% | 342 um2 | none | +66.9 ps, 0 ps | +571.1 ps, 0 ps | +43.1 ps, +26.9 ps | 0 | 0.69 mW | 4.4 GB | 32 min 44 s |
| MSHR snoop handler (`make pnr UNIT=mshr_snoop`) | default, 50% utilization, dense pins | 5,876 / 7,141 | 1,497 um2, 57.5% | 861 um2 | none | +1,181.7 ps, 0 ps | +1,264.4 ps, 0 ps | +40.1 ps, +25.1 ps | 0 | 1.00 mW | 2.5 GB | 29 min 40 s |
| MSHR writeback entries (`make pnr UNIT=mshr_writeback`) | default, 50% utilization | 31,634 / 31,081 | 8,108 um2, 51.5% | 4,178 um2 | none | +1,170.9 ps, 0 ps | +1,273.2 ps, 0 ps | +41.4 ps, +18.0 ps | 0 | 5.53 mW | 9.3 GB | 32 min 39 s |
| SQ entry addresses (`make pnr UNIT=sq_address`) | default, 50% utilization, dense pins | 37,856 / 41,522 | 9,905 um2, 54.8% | 5,427 um2 | none | +447.0 ps, 0 ps | +891.4 ps, 0 ps | +104.4 ps, +51.7 ps | 0 | 6.03 mW | 12.7 GB | 46 min 5 s |
| SQ allocation and pointers (`make pnr UNIT=sq_alloc`) | default, 50% utilization | 614 / 816 | 126 um2, 63.9% | 81 um2 | none | +540.6 ps, 0 ps | +771.0 ps, 0 ps | +53.3 ps, +34.1 ps | 0 | 0.04 mW | 0.9 GB | 7 min 29 s |
| SQ entry data (`make pnr UNIT=sq_data`) | default, 50% utilization, dense pins | 33,844 / 33,985 | 7,948 um2, 51.8% | 4,116 um2 | none | +268.1 ps, 0 ps | +820.2 ps, 0 ps | +108.0 ps, +55.5 ps | 0 | 4.96 mW | 10.6 GB | 46 min 10 s |
| SQ entry flags (`make pnr UNIT=sq_entries`) | default, 50% utilization | 14,427 / 13,954 | 3,320 um2, 50.7% | 1,682 um2 | none | +474.0 ps, 0 ps | +847.7 ps, 0 ps | +67.8 ps, +40.1 ps | 0 | 1.54 mW | 4.2 GB | 37 min 35 s |
| SQ head and completions (`make pnr UNIT=sq_head`) | default, 50% utilization, dense pins | 4,388 / 4,175 | 1,036 um2, 49.7% | 515 um2 | none | +152.7 ps, 0 ps | +487.7 ps, 0 ps | +25.8 ps, +21.7 ps | 0 | 0.41 mW | 3.4 GB | 18 min 48 s |
| Store buffer lane writes (`make pnr UNIT=sq_sb_drain`) | default, 50% utilization, dense pins | 2,223 / 2,980 | 593 um2, 60.8% | 360 um2 | none | +340.2 ps, 0 ps | +575.0 ps, 0 ps | +18.1 ps, +15.8 ps | 0 | 0.55 mW | 1.2 GB | 14 min 31 s |
| Store buffer entry state (`make pnr UNIT=sq_sb_entries`) | default, 50% utilization, dense pins | 15,846 / 17,193 | 4,426 um2, 53.8% | 2,379 um2 | none | +109.4 ps, 0 ps | +486.0 ps, 0 ps | +51.0 ps, +39.8 ps | 0 | 1.98 mW | 7.4 GB | 88 min 34 s |
| Store buffer line filter (`make pnr UNIT=sq_sb_filter`) | default, 50% utilization, dense pins | 652 / 1,136 | 206 um2, 67.2% | 138 um2 | none | +378.1 ps, 0 ps | +773.4 ps, 0 ps | +77.0 ps, +44.0 ps | 0 | 0.09 mW | 0.9 GB | 7 min 38 s |
| Store buffer GetM offer (`make pnr UNIT=sq_sb_getm`) | default, 50% utilization, dense pins | 3,132 / 4,223 | 827 um2, 60.1% | 497 um2 | none | +514.1 ps, 0 ps | +590.2 ps, 0 ps | +66.1 ps, +38.4 ps | 0 | 0.35 mW | 1.7 GB | 23 min 31 s |
| Store buffer tag probes (`make pnr UNIT=sq_sb_probe`) | default, 50% utilization, dense pins | 6,659 / 7,895 | 1,441 um2, 57.5% | 829 um2 | none | +165.9 ps, 0 ps | +382.1 ps, 0 ps | +55.5 ps, +36.2 ps | 0 | 1.48 mW | 6.3 GB | 39 min 25 s |
| Store buffer uncached offer (`make pnr UNIT=sq_sb_uncached`) | default, 50% utilization, dense pins | 2,037 / 3,174 | 494 um2, 68.8% | 340 um2 | none | +623.6 ps, 0 ps | +675.3 ps, 0 ps | +26.8 ps, +22.1 ps | 0 | 0.30 mW | 1.3 GB | 23 min 59 s |
| SQ store-address pipe (`make pnr UNIT=sq_sta_pipe`) | default, 50% utilization, dense pins | 10,535 / 12,077 | 2,508 um2, 55.4% | 1,391 um2 | none | +135.5 ps, 0 ps | +390.6 ps, 0 ps | +55.5 ps, +31.9 ps | 0 | 1.13 mW | 3.5 GB | 33 min 36 s |
| Atomics unit (`make pnr UNIT=amo`) | default, 50% utilization | 5,826 / 6,733 | 1,456 um2, 55.8% | 812 um2 | none | +243.7 ps, 0 ps | +294.5 ps, 0 ps | +26.6 ps, +26.6 ps | 0 | 0.55 mW | 2.5 GB | 24 min 13 s |
| CSR unit (`make pnr UNIT=csr`) | default, 35% utilization | 25,411 / 24,173 | 9,063 um2, 35.2% | 3,192 um2 | none | +1,192.4 ps, 0 ps | +1,712.5 ps, 0 ps | +41.0 ps, +24.3 ps | 0 | 2.12 mW | 9.1 GB | 23 min 10 s |
| Uncached path (`make pnr UNIT=uncached`) | default, 50% utilization | 2,052 / 2,603 | 606 um2, 58.4% | 354 um2 | none | +1,025.2 ps, 0 ps | +1,127.7 ps, 0 ps | +15.4 ps, +14.8 ps | 0 | 0.40 mW | 1.2 GB | 16 min 6 s |

### Configs without a signed-off layout

| Configs | State |
|---|---|
| DTLB (`dtlb`) | Missed after two attempts (`make pnr UNIT=dtlb`). Both ended their first detailed-route iteration with more than 24,000 violations, mostly end-of-line keep-outs and shorts on M2, at up to 16.8 GB. The best figure is 20,384 violations, in the second iteration of the run at the present config (40% utilization, a density of 0.50) |
| LQ pass results at the smallest build (`lq_results`) | Missed after two runs (`make pnr UNIT=lq_results UNIT_SIZE=min`), both ended in detailed route with violations left. The best figure is 1 violation, a short on M6 between the port pins of `pass_next[4350]` and `pass_q[3376]` at the left edge of the die, after 3 h 24 min at a peak of 11.9 GB |
| SQ forwarding unit (`sq_stlf`) | Too large for the router's memory even at the smallest build (15,243 port pins, a core of about 43,100 um2) |
| Units `dcache`, `lq`, `sq`, `mshr` | Too large even at their smallest builds, so laid out child by child |
| Not laid out on the present netlists and SDCs: `dcache_probe`, `dcache_way_pred`, `dcache_way_pred1`, `lq_handover`, `mdp`, `sq_sb_data`, `sq_sb_read` | No layout has been run on the present netlists and SDCs. Each is a config of 13,500 to 50,000 cells after synthesis, whose layout takes about one to two hours and up to about 16 GB, and the machine time for them was not available. The way predictors' configs ask for 30% utilization and two sites of padding beside every cell in global placement and one in detailed placement, and the predictor's (`mdp`) the same padding at a density of 0.72 |

## Known issues

Every missed target, failing test, unproved property and measured weakness is
listed with its reason in [doc/known_issues.rst](doc/known_issues.rst). The
main ones are the DTLB, whose layout does not pass detailed route, the units
and children without a layout on the present netlists,
the open design review cases, the undecided long proofs and the cost of `.ci/run`.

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
[doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst) and the known issues
[doc/known_issues.rst](doc/known_issues.rst). The CSR addresses and fields are
in the C header [sw/flg_lsu_regs.h](sw/flg_lsu_regs.h).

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
  for store-address checks (a 12-bit partial line tag per load and split part),
  and the store buffer its search for snoops (a 12-bit tag per entry), when no
  entry can hold the line. Both use one filter module (`flg_line_tag_filter`),
  which also holds each comparator bank's lookup line, so a skipped search
  does not toggle the comparators. The LQ's line comparators are a module of
  their own (`flg_lq_line_match`). Queue
  entries load their payload registers only under a named write enable, and
  bound checkers assert that a payload holds without it.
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
Every Verilator build and C++ compile, unit bench compile, test, mutant row
and proof waits for a free slot, so the cores are kept busy and never
oversubscribed, on 8 cores as on 2. The five builds take their slots longest
first, the four-hart top before the others, and each build's C++ compile
spreads over the slots that are free. The multi-hart tests start first among
the tests, because they take longest. A configuration that two targets need
is built once: the second waits on the build folder's lock and then finds the
build up to date. The default, minimum
and two-hart builds carry coverage, so `make test` runs every test once and
the coverage target of `make ci` only merges the files of that run. Each
output line carries its target's name, and each target prints its own time.
No check is left out of `make ci` to save time.

The aim for `.ci/run` on a fresh clone is 30 minutes on a quiet 8-core
machine and at most 200 CPU minutes summed over its jobs, so that it ends
within the limit of 120 minutes on 2 cores. Every build, test, unit suite,
mutant row and proof adds its user and system time to `build/ci/jobs.tsv`, and
at the end `scripts/ci_times.py` prints the CPU time by job, largest first, the
time of each target, the run's wall time from the start of `.ci/run` and its
summed CPU time. The test runner's line `N passed, N failed` stays the last
line.

The last `.ci/run` was made on 9c41788, on a fresh clone (`CI=true`, an
empty HOME, no standard input, 8 cores), with no other job on the machine for
most of its run. It passed every check (296 tests passed and 0 failed) in
46 min 9 s and 319.5 CPU minutes, so both aims are missed, and at 320 CPU
minutes a run would take about 160 minutes on 2 cores, past the limit of 120.
The commits after 9c41788 change only the documents. The figures under
Measured results that name a `.ci/run` come from that run, and the tables
below are from it.

| Target | Wall time | CPU minutes |
|---|---|---|
| builds | 5.3 min | 25.9 |
| test | 40.7 min | 121.8 |
| mutants | 34.4 min | 158.5 |
| coverage (merge of the test run's files) | 0.1 min | 0.1 |
| formal | 22.4 min | 10.7 |
| lint | 1.2 min | 0.9 |
| elab | 2.0 min | 1.5 |

The largest jobs of the same run, from `scripts/ci_times.py`:

| Job | Jobs | CPU minutes |
|---|---|---|
| Mutant rows on the default build | 59 | 99.3 |
| Tests on the default build | 191 | 57.0 |
| Tests on the two-hart build | 38 | 33.8 |
| Equivalence proof of mutant row 19 | 1 | 21.4 |
| Mutant rows on the two-hart build | 5 | 18.0 |
| Mutant rows on the minimum build | 10 | 15.7 |
| Tests on the minimum build | 42 | 11.0 |
| Tests on the four-hart build | 6 | 10.6 |
| Four-hart build | 1 | 9.3 |
| Two-hart build with coverage | 1 | 6.4 |

The mutant rows take almost half of the CPU time. Each row Verilates the
whole top again and runs its test at `-O0`. Swapping the SMT solver of the two
largest cover proofs gained nothing (`sb_cover` took 79.5 s of CPU with
bitwuzla, 71.4 s with yices and 158.6 s with boolector), so the proofs keep
their engines. Row 63 is proved by a SymbiYosys miter of `flg_lq_mark` (about
30 s of CPU), because an eqy proof of the file with its split comparators did
not get past the partition step in 40 minutes.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and at both ends of every parameter range, slang on the testbenches around those builds, on the two- and four-hart tops and on the unit benches, and the Verible format check. Every waiver is in `lint/verilator_waivers.vlt` with its reason |
| `make elab` | Yosys reads the whole design with its hierarchy kept, as the synthesis flow does, and checks it for latches, combinational loops, undriven and multiply driven nets, then flattens it and checks again |
| `make builds` | The default, minimum and maximum single-hart tops and the two- and four-hart tops, Verilated without grouping and compiled at `-O0` (the Verilator runtime of the multi-hart tops at `-O1`) through ccache. The default, minimum and two-hart builds carry line and user coverage. Each build prints its wall and CPU time and how many of its objects came from ccache |
| `make mutants` | The one-line RTL mutants of `dv/mutants/table.tsv` for the units of `dv/mutants/ci_units.txt`, except the rows of `dv/mutants/pending_rows.txt`, each applied to a copy of `rtl/` and run against its test, up to one row per core and per 4 GB of memory at once (3 GB under `make ci`, where every build and test waits for a jobserver slot), the multi-hart rows first, each row once the unmutated build of its configuration is done, with the equivalence proofs of `dv/mutants/proofs.txt` beside them once the unmutated builds are done. An eqy proof tries Yosys's SAT induction on each partition before SymbiYosys. Each row's line gives its build time and how many objects ccache served from that unmutated build. A row is killed only when its test fails. It fails on a survivor that `dv/mutants/known_survivors.txt` does not list, on a row whose line is gone, on a build failure, wall-clock limit or runner error, on a proof that does not pass, and on more than two waived survivors |
| `make test` | The top-level testbench on the default, minimum and maximum builds, the compiled programs checked against Spike's commit log, the two-hart top with the one- and two-hart litmus, coherence and atomics tests, the four-hart top with the three- and four-hart tests, the unit testbenches of the L1 and miss handling, the atomics and the PMP, and the L2 model's self-test. Every test on a coverage build and the atomics bench write a coverage file. A failed test counts as a known failure only when `dv/tests/known_failures.txt` lists it and every error line of its run contains one of the texts quoted in its listing. `dv/run_tests.py --only` with a pattern that matches no test fails |
| `make formal` | The SymbiYosys proofs of `dv/formal/proofs_ci.txt` at the formal size (4 LQ and 4 SQ entries, 4 store-buffer entries, 2 MSHRs, the L1 at 4 ways), at most four at a time. It prints one line per proof with its wall and CPU seconds and `N passed, N failed`, and fails on any proof that fails, errors, runs past 600 s or is undecided, on an unreached cover, and on a proof file that no list names. `FORMAL_JOBS` sets the proofs run at once, and `FORMAL_ONLY` (a regular expression of proof names) runs part of the list |
| `make coverage` | The default, minimum and two-hart builds, which carry Verilator's line and user coverage, run the tests of `dv/coverage/tests.txt`, and the atomics unit bench runs beside them. Under `make ci` the target runs `make coverage-from-test` instead, which waits for `make test`, checks in its log that those tests and the bench passed, and takes the files that run wrote. `scripts/coverage.py` merges the files, prints line and branch coverage for every file in `rtl/` (not the checkers or the macro models), removes the lines of `dv/coverage/exclusions.txt` with their reasons, and counts the cover points of `dv/coverage/cover_points.txt`. It fails under 90% of lines or branches, on a missed cover point that `dv/coverage/known_misses.txt` does not list, on an exclusion that matches nothing, or on a failed test |

Targets outside CI:

| Target | What it runs |
|---|---|
| `make formal-long` | The proofs of `dv/formal/proofs_long.txt`, which run past CI's time limit: committed stores over the SQ with its store buffer from the commit port to the L1 write port, the whole busy time of an MSHR at 2 MSHRs, and the store buffer's drain bound (3,600 s each) |
| `make mutants-all` | Every row of the mutant table, the rows of `dv/mutants/pending_rows.txt` included (row 53 at present) |
| `make model` | The Murphi models of the coherence messages, of the L1 pipeline and of two-hart memory ordering with rumur (Debian package `rumur`) |
| `make synth` | The OpenROAD flow's synthesis of the block on ASAP7 by units (see Synthesis below): one flow run per unit instance and one for the top's own logic, several at once, the netlists joined, the whole block timed in OpenSTA at the slow corner, and the area table |
| `make area` | The area table (`scripts/area_report.py`) of the joined netlist of the last `make synth` |
| `make netlist-sim` | The joined netlist of `make synth`: the test `latency` of the default build in Verilator, on the netlist turned into plain logic by yosys and built unit by unit into libraries, and a reset from X in Icarus with the ASAP7 cell models that checks every control output of `flg_lsu`. `NETLIST_SIM_ARGS` can put one unit netlist in place of its RTL (`--substitute`) or reset each unit netlist alone (`--units`) |
| `make pnr` | The stock flow through detailed route on one unit or child (`UNIT=amo` by default, or any config of `syn/` but `config.mk` and `unit.mk`), from `syn/<unit>.mk` and `syn/<unit>.sdc`, with a report of slack at both corners, area, routing, DRC count, power, run time and peak memory |
| `make unit-synth` | The flow's synthesis of one unit alone (`UNIT=amo` by default, or any config of `syn/` that has its SDC) and a setup-timing report of its netlist at the slow corner without placement |
| `make module-synth` | Yosys synthesis of one module alone (`MODULE=flg_sb` by default), mapped by ABC on the slow-corner RVT cells with yosys's own script or, with `ABC=speed`, the flow's speed script, under a wall-clock limit, with its time, cell counts and logic depth |
| `make filter-area` | Yosys and ABC on the ASAP7 slow-corner libraries synthesize each line filter and the line comparators that it gates, each alone, at the LQ's size and at the store buffer's. It prints the flops, cells and area of each and fails unless each filter is below its comparators |

The tools are those of the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, and the OpenROAD flow scripts in `$FLOW_HOME`.
`.ci/run` installs the Debian packages `gcc-riscv64-unknown-elf`,
`device-tree-compiler`, `qemu-user` and `ccache`, and Spike from the Python
package `spike` 0.0.5.dev20 with pip into `build/spike`.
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
| Load-to-use latency, pipe 1 of a bank conflict | none | 5 | `make test` (test `bank_pairs`) |
| Loads per cycle, L1-resident trace (256 lines or 16 KiB warmed by its first 3,000 operations, 8-byte loads to random lines and banks, an 8-byte store every fifth operation, three dispatches and commits a cycle, oldest ready load first) | at least 1.8 | 1.868 over 2,569 timed cycles, with no cycle of dispatch held by a full SQ | `make test` (test `figure_resident`) |
| Data-way reads per load, directed workloads with stores of every size | at most 1.15 | 1.124 | `make test` (test `figure_way_reads`) |
| Misses outstanding, streaming workload (one 8-byte load to each new line, clean victims, 40-cycle L2) | at least 14 | 14.79 | `make test` (test `figure_streaming`) |
| Misses outstanding, same workload on the L1 and miss-handling unit | at least 14 | 14.56 | `make test` (unit suite `unit_l1`) |
| Store misses outstanding, memset of 600 lines with eight doubleword stores each, 40-cycle L2 | none | 13.23 | `make test` (test `figure_store_streaming`) |
| Full LQ searches per snoop, other agents' traffic over held and dropped lines | at most 25% | 20.5% (63 of 307 snoops) | `make test` (test `figure_snoop_filter`) |
| Full LQ searches per snoop, snoops to lines no load reads | at most 25% | 2.0% (6 of 304 snoops) | `make test` (test `figure_snoop_filter_dropped`) |
| Full LQ searches per snoop, summed over every single-hart test with snoops | at most 25% | 23.4% (2,297 of 9,798 snoops over 65 tests, the known failure left out). Tests that aim snoops at lines that loads hold give up to 93.5% each (`sb_snoop_upgrade_min`), `figure_sb_filter` 26.8% | `make test` (check `figure_snoop_sum`, in the `.ci/run` of 9c41788) |
| LQ line filter, with its held comparator operands, against the LQ line comparators that it gates, 144 line slots and 2 lookups | filter below the comparators | 100 flops, 7,441 cells, 1,045.6 um2 against 0 flops, 20,191 cells, 2,752.3 um2 (the comparators read 7,200 line-address bits held in the LQ entries). Yosys and ABC took 12 s on the filter and 29 s on the comparators, on a loaded machine | `make filter-area` |
| Store buffer line filter, with its held comparator operand, against the same comparators at 16 line slots and 1 lookup | filter below the comparators | 50 flops, 887 cells, 120.6 um2 against 0 flops, 1,169 cells, 155.3 um2 (820.8 um2, 5,811 cells and 243 flops for the earlier bucket-map filter) | `make filter-area` |
| Full store buffer searches per snoop, stores to 12 lines and snoops to other lines | none (the test's bound from the filter's tags is 0.005) | 0.002 (1 search for 411 snoops, 0.002 with the earlier bucket-map filter) | `make test` (test `figure_sb_filter`) |
| Full store buffer searches per snoop, 30% of snoops to the 12 stored lines | none (bound 0.309) | 0.039 | `make test` (test `sb_filter_held`) |
| Cycles in which a comparator bank's lookup operand changed, against its full searches and against the changes of the lookup line itself (what the comparators saw before the filters held their operand) | none, and no change in a cycle whose lookup the filter skipped | `figure_snoop_filter`: LQ loss bank 71 changes for 72 searches (541 line changes), LQ store-address bank 61 for 62 (354), store buffer 1 for 1 (1,764). `figure_sb_filter`: 118 for 118 (436), 212 for 276 (817), 1 for 1 (1,715). `filter_races`: 166 for 182 (184), 1,154 for 1,452 (1,498), 86 for 106 (636) | `make test` (tests `figure_snoop_filter`, `figure_sb_filter`, `filter_races`) |
| Ordering flushes per 1,000 loads behind a slow store producer, predictor on and off | none | 0 and 7.5 | `make test` (tests `figure_slow_producer`, `figure_slow_producer_mdp_off`) |
| Replays per load behind a slow store producer, predictor on and off | none (the check `figure_slow_producer_ratio` asks for on at most a tenth of off) | 0.122 and 1.291 over 400 rounds | `make test` (same tests) |
| Replays per load from the early store match at equal page offsets in other pages, page-aligned copies and a stack frame copied to the heap | none (the match stays on the page offset while this is at most 2%) | 0.7% (10 of 1,344 loads) | `make test` (test `figure_page_offsets`) |
| SSIT macro area, three 256x64 macros | none | 2,106.7 um2 (10,160.9 um2 for the earlier three 2048x39 macros), from the LEF sizes | `make synth` (macro list `syn/macros.txt`) |
| Store buffer (`flg_sb`) synthesized alone, yosys's own ABC script | none | 66,627 cells, ABC 76 s, 120 s of CPU and 5 min 24 s in all on a loaded machine, logic depth 82 generic gates (86 before the GetM offer, used notice and merge write word were registered). With the flow's speed script (`ABC=speed`), 73,887 cells and ABC 820 s of CPU, 41 min 46 s in all on a machine at a load of 18 to 26. Both runs came before the probe offer change, which the known issues give | `make module-synth MODULE=flg_sb`, `make module-synth MODULE=flg_sb ABC=speed` |
| L1 line state with its pseudo-LRU (`flg_dcache_state` and `flg_plru`) synthesized alone, the flow's speed script | none | 35,709 cells, ABC 80 s, 4 min 26 s in all (42,915 cells, ABC 181 s and 7 min 54 s before the victim row was read through a one-hot set select and the PLRU touches were decoded per set), on a machine at a load near 20 | `make module-synth MODULE=flg_dcache_state ABC=speed` |
| Forwarding unit (`flg_stlf`) synthesized alone and flattened, the flow's speed script (`ABC=speed`) | none | 53,003 generic and 46,662 mapped cells, generic logic depth 55, ABC 881 s of CPU, 25 min 46 s in all, measured before the compares moved into `flg_stlf_match`, which the script's flattening undoes (the same 53,003 generic cells). Before its selects and encoders were restructured, 53,551 and 46,103 cells, depth 159, ABC 1,013 s and 32 min 54 s. Both on a machine at a load near 20 | `make module-synth MODULE=flg_stlf ABC=speed` |
| Murphi models, message model states (both harts load) | | 1,237,634, no error | `make model` |
| Murphi memory ordering model, litmus shapes without a forbidden outcome | MP, CoRR, SB, LR/SC | 7 of 7 shapes, no error | `make model` |
| Line coverage of `rtl/`, default, minimum and two-hart builds and the atomics unit bench | at least 90% | 99.3% (4,651 of 4,684), 21 of 21 cover points, in the `.ci/run` of 9c41788 | `make coverage` |
| Branch coverage of `rtl/`, same run | at least 90% | 98.1% (1,828 of 1,864) | `make coverage` |
| Mutants killed by their test | all but at most two waived | 63 killed, 0 unlisted survivors, 11 known survivors (9 proved equivalent in the run, 2 waived with a partial proof, rows 28 and 71), in 34.1 minutes of the `.ci/run` of 9c41788. Row 53 is held out in `dv/mutants/pending_rows.txt` | `make mutants` |
| Formal proofs of the CI list | all pass | 32 of 32 passed in the `.ci/run` of 9c41788 (22.4 min, 10.7 CPU minutes) | `make formal` |
| Worst setup slack at the slow corner, 2.78 ns, after synthesis without placement | 0 or more | +199.3 ps, TNS 0, on the path from `ld_issue_lq_index` to the tag macros' address pins, in the join of 9f9d2ef described under Synthesis | `make synth` |
| Worst setup slack of the L1 data cache synthesized alone (154,990 cells with 130 macros, 45,288 um2), slow corner, 2.78 ns, interim port budget of 30% of the period on each port | 0 or more | +169.6 ps, TNS 0. The closest endpoints are the outputs `fill.read_ready` (+169.6 ps), `load1.tlb_cancel` (+222.5 ps) and `load1.ag_grant` (+254.7 ps). 12 min, 0.7 GB | `make unit-synth UNIT=dcache` |
| Worst setup slack of the DTLB synthesized alone (47,579 cells, 6,854 um2), same conditions | 0 or more | +74.5 ps, TNS 0. The worst endpoints are `wake.tlb_refill_id[0]` (+74.5 ps) and `lookup0.miss` (+82.5 ps). The miss ids that a lookup returns, which missed by up to 100.7 ps before they were chosen late from every miss pattern, have +136.0 ps or more. 41 min on a loaded machine with 2 cores (ABC 397 s of CPU), 0.4 GB | `make unit-synth UNIT=dtlb` |
| Worst setup slack of the SQ synthesized alone (281,747 cells, 34,608 um2), same conditions | 0 or more | +84.7 ps, TNS 0. The worst endpoints are the store buffer's `uncached.quiet` register (+84.7 ps) and `sq_free_count` (+90.6 ps). The forwarding ports' `tlb_no_read` has +231.9 ps, and `flush_req_rob_id` +311.8 ps. 27 min 30 s (1,103 s of CPU) on a machine at a load near 20 | `make unit-synth UNIT=sq` |

## Synthesis

`make synth` synthesizes the block by units, because ABC maps the kept modules
of one flow run one after another, and a run of the whole block with its
hierarchy kept did not finish in 2 hours 22 minutes. Each unit instance of
`flg_lsu` is synthesized in a flow run of its own from its config in `syn/`
(every config includes `syn/unit.mk`), with its interface ports kept as flat
ports named as the pins of the instance (for example `load1.ag_grant`). A unit
keeps its default parameters, which are the values that the default build
passes, except `PIPE_INDEX` of the two load pipes. The top's own logic is one
more run, in which every unit module is replaced by a stub with the same
parameters and ports and an empty body, written into `build/synth/top` by
`syn/unit_netlist.py`. The runs start together, one per core and per 1.5 GB of
available memory (`SYNTH_JOBS` sets the number), the slowest units of the last
run first, and each run has a limit of 7,000 s (`SYNTH_UNIT_LIMIT`).

The join replaces every stub of the top netlist by its unit netlist and renames
the children of each unit after the instance path (for example
`flg_pma$flg_lsu.u_load_pipe0.u_pma`), so that the two load pipes and the units
that share child modules do not clash. Every pin of every unit instance must
link to a port of the unit netlist with the same direction and width. OpenSTA
then times the joined netlist (`build/synth/flg_lsu.v`) at the slow corner with
the platform's RVT NLDM Liberty files and the macro Liberty files of
`syn/macros.txt`, against `syn/constraint.sdc`, with an ideal clock and without
placement. The reset is a false path before placement, because it is not
buffered yet.

As each run finishes, the script prints its time, peak memory and ABC time. It
then lists the units whose ABC mapping took more than 20 minutes, with the
slowest modules, from the time-stamped flow log of each run
(`build/synth/units/<config>/synth.log`). Such a unit must be restructured in
the RTL. The script fails on a unit without a netlist, a run that did not
finish, an unlinked pin, a missing slack line in the timing report or a missing
unit in the area table. You can rerun some of the configs with `SYNTH_UNITS`
(for example `SYNTH_UNITS="lq top"`), and the join takes the other netlists
from the last run. `SYNTH_JOIN_ONLY=1` joins and times the netlists of the
last run without a flow run. With `SYNTH_PARTIAL=1` the block is joined and timed even
when units have no netlist, with their stubs left in place, so the paths
through them are not timed. That run still fails.

Every port of `flg_lsu` has its own minimum and maximum delay in
`syn/constraint.sdc`, by group, and the SDC stops on a port that has no group:

| Group | Ports | Maximum delay | Minimum delay | Reason |
|---|---|---|---|---|
| Issue, in | `ld_issue_*`, `sta_issue_*`, `std_issue_*` except the readies | 40% | 32 ps | The issue queues drive valid and operands after their select logic |
| Dispatch, in | `dispatch_*` except `dispatch_ready` | 30% | 32 ps | Rename drives dispatch from its flops across the core |
| Commit and flush, in | `commit_*`, `oldest_rob_id`, `flush_*` except the flush request | 30% | 32 ps | The ROB drives them from its flops |
| CSR state and access, in | `priv`, `satp_*`, `status_*`, `csr_*` except the response | 20% | 32 ps | The CSR file near the block drives them from flops |
| L2 TLB, in | `ptw_req_ready`, `ptw_resp_*`, `sfence_req_ready`, `sfence_done` | 25% | 32 ps | The L2 TLB answers from its output flops |
| Coherence, in | `creq_ready`, `cresp_*` except `cresp_ready`, `snp_*` except `snp_ready`, `srsp_ready` | 30% | 32 ps | The cluster interface drives its channels from flops at the core's edge |
| Reset | `rst` | 20% | 32 ps | The reset synchronizer of the core drives it |
| Wakeup and issue ready, out | `wakeup_*`, `cancel_*`, `ld_issue_ready`, `sta_issue_ready`, `std_issue_ready` | 40% | 0 | The issue queues compare wakeup tags and select in the same cycle |
| Writeback, out | `wb_*`, `st_done_*`, `flush_req_*`, `nonspec_busy` | 30% | 0 | The ROB and the register file write port capture them |
| Dispatch, out | `dispatch_ready`, `lq_tail`, `lq_free_count`, `sq_tail`, `sq_free_count` | 30% | 0 | Rename reads them before it allocates |
| CSR response, out | `csr_resp_*` | 20% | 0 | The CSR file captures the response |
| L2 TLB, out | `ptw_req_*` except the ready, `sfence_req_*` except the ready | 25% | 0 | The L2 TLB captures its requests in input flops |
| Coherence, out | `creq_*` except the ready, `cresp_ready`, `snp_ready`, `srsp_*` except the ready | 30% | 0 | The cluster interface captures its channels at the core's edge |
| Events, out | `evt_*` | 20% | 0 | The performance counters register every event before they count it |

A maximum input delay is the share of the 2.78 ns period spent outside the
block before the port, and a maximum output delay the share left to the logic
after it. The minimum input delay of 32 ps is the clock-to-QN time of the
launching flop alone (DFFHQNx1, the fastest arc of the fast-corner Liberty),
because the capturing flop hangs from the same balanced clock tree. A minimum
output delay of 0 means that the
capturing flop's hold time is covered by its own clock insertion.

### Results

The figures below come from a whole `make synth` of 11ddbd0, then from a unit
run (`SYNTH_UNITS="dcache sq load_pipe0 load_pipe1"`) of the four units whose
RTL changed after it, joined with the other netlists of the whole run. The
joined block is therefore the RTL of 9f9d2ef, and the RTL has changed only in
formatting since. Both ran with four flow runs at once (`SYNTH_JOBS=4`) on the
shared 8-core machine beside tests and other builds, at a load of 12 to 22,
so the times are longer than on a quiet machine.

The whole run took 37 min 28 s from the first flow run to the last, and the
unit run 12 min 50 s. No flow run held more than 1.33 GB.

| Instance | RTL | Run time | Peak memory | ABC time | Slowest modules in ABC |
|---|---|---|---|---|---|
| `u_load_pipe0` | 9f9d2ef | 2 min 6 s | 0.32 GB | 30 s | `flg_pmp` 15 s, `flg_load_pipe` 10 s |
| `u_load_pipe1` | 9f9d2ef | 2 min 7 s | 0.32 GB | 34 s | `flg_pmp` 15 s, `flg_load_pipe` 13 s |
| `u_lq` | 11ddbd0 | 27 min 36 s | 1.33 GB | 1,144 s | `flg_lq_expose_match` 114 s, `flg_lq_handover` 98 s, `flg_lq_update_step` 96 s |
| `u_sq` | 9f9d2ef | 12 min 31 s | 0.96 GB | 496 s | `flg_stlf` 128 s and 93 s, `flg_sq_data` 60 s |
| `u_amo` | 11ddbd0 | 2 min 15 s | 0.30 GB | 15 s | `flg_amo` 9 s, `flg_amo_alu` 6 s |
| `u_dtlb` | 11ddbd0 | 19 min 5 s | 0.43 GB | 985 s | `flg_dtlb` 969 s |
| `u_mdp` | 11ddbd0 | 7 min 32 s | 0.39 GB | 213 s | `flg_mdp` 212 s |
| `u_csr` | 11ddbd0 | 7 min 27 s | 0.33 GB | 226 s | `flg_lsu_csr` 226 s |
| `u_dcache` | 9f9d2ef | 12 min 49 s | 0.96 GB | 503 s | `flg_way_pred` 206 s and 113 s, `flg_dcache_state` 59 s |
| `u_mshr` | 11ddbd0 | 5 min 59 s | 0.53 GB | 212 s | `flg_mshr_alloc` 102 s, `flg_writeback` 22 s |
| `u_uncached` | 11ddbd0 | 2 min 12 s | 0.28 GB | 5 s | `flg_uncached` 5 s |
| top with stubs | 11ddbd0 | 0 min 45 s | 0.31 GB | 0 s | |

Every unit of the join mapped within 20 minutes of ABC. In the whole run of
11ddbd0 the SQ took 1,350 s (`flg_sq_data` 307 s, `flg_stlf` 306 s), which
`make synth` flagged, and the same unit took 496 s in the unit run at a lower
load with the store buffer's probe change, so its margin depends on the load
of the machine.

The join (every pin of all eleven units linked, 1,123,733 cells) meets
2.78 ns at the slow corner with a worst setup slack of +199.3 ps and a TNS of
0. The worst setup paths start at the `ld_issue_lq_index` input and end at the
tag macros' address pins (`u_dcache/u_tags/g_bank[0].g_copy[1]`,
`addr_in[2]`). The worst hold slack with ideal clocks and the 32 ps minimum
input delay is +14.6 ps, from `satp_asid` to the DTLB's ASID register.

The area table of the join (`make area`), in the slow-corner Liberty areas:

| Instance | Module | Std cells | Flops | Std-cell area | Macros | Macro area |
|---|---|---|---|---|---|---|
| `u_load_pipe0` | `flg_load_pipe` | 16,649 | 1,219 | 2,017.3 um2 | 0 | 0 |
| `u_load_pipe1` | `flg_load_pipe` | 16,649 | 1,219 | 2,017.3 um2 | 0 | 0 |
| `u_lq` | `flg_lq` | 398,710 | 21,429 | 47,083.2 um2 | 0 | 0 |
| `u_sq` | `flg_sq` | 267,577 | 25,369 | 33,412.6 um2 | 0 | 0 |
| `u_amo` | `flg_amo` | 5,841 | 606 | 737.1 um2 | 0 | 0 |
| `u_dtlb` | `flg_dtlb` | 47,579 | 5,619 | 6,853.8 um2 | 0 | 0 |
| `u_mdp` | `flg_mdp` | 50,224 | 4,989 | 6,130.1 um2 | 3 | 2,063.9 um2 |
| `u_csr` | `flg_lsu_csr` | 25,411 | 2,851 | 3,189.5 um2 | 0 | 0 |
| `u_dcache` | `flg_dcache` | 194,165 | 11,171 | 21,601.4 um2 | 130 | 28,722.8 um2 |
| `u_mshr` | `flg_mshr` | 98,858 | 10,628 | 12,806.0 um2 | 0 | 0 |
| `u_uncached` | `flg_uncached` | 2,052 | 434 | 306.4 um2 | 0 | 0 |
| Total | | 1,123,733 | 85,538 | 136,157.7 um2 | 133 | 30,786.7 um2 |

The children of the L1 data cache (`flg_dcache`) in the same table. The flow
flattened `flg_dcache_data` below its size limit, so its row holds only its
RAM macros. Each way predictor holds a 16-entry update buffer, which makes it
about four times the size of the earlier 4-entry one:

| Instance | Module | Std cells | Flops | Std-cell area | Macros | Macro area |
|---|---|---|---|---|---|---|
| `g_pipe[0].u_way_pred` | `flg_way_pred` | 31,001 | 2,312 | 3,771.2 um2 | 1 | 1,375.9 um2 |
| `g_pipe[1].u_way_pred` | `flg_way_pred` | 31,088 | 2,312 | 3,733.0 um2 | 1 | 1,375.9 um2 |
| `u_bank_arb` | `flg_bank_arb` | 4,927 | 4 | 502.8 um2 | 0 | 0 |
| `u_data` | `flg_dcache_data` | flattened | | | 64 | 22,015.0 um2 |
| `u_lookup` | `flg_dcache_lookup` | 25,731 | 1,070 | 2,682.3 um2 | 0 | 0 |
| `u_probe` | `flg_dcache_probe` | 33,277 | 167 | 3,079.4 um2 | 0 | 0 |
| `u_return` | `flg_dcache_return` | 21,697 | 191 | 2,074.9 um2 | 0 | 0 |
| `u_state` | `flg_dcache_state` | 35,842 | 5,024 | 4,766.9 um2 | 0 | 0 |
| `u_tags` | `flg_dcache_tags` | 541 | 12 | 58.9 um2 | 64 | 3,955.8 um2 |
| `u_write_gate` | `flg_dcache_write_gate` | 10,033 | 79 | 928.5 um2 | 0 | 0 |
| own logic | `flg_dcache` | 28 | 0 | 3.4 um2 | 0 | 0 |

The LQ's line filter and the LQ line comparators whose search it gates, one
comparator module per lookup, found below `u_lq` by module name
(`flg_line_tag_filter` and `flg_lq_line_match`; `--filters` and
`--comparators` of `scripts/area_report.py` name others):

| Instance | Module | Std cells | Flops | Std-cell area |
|---|---|---|---|---|
| `u_lq/u_ordering/u_filter` | `flg_line_tag_filter` | 7,156 | 100 | 1,048.9 um2 |
| `u_lq/u_ordering/g_line_match[0].u_line_match` | `flg_lq_line_match` | 10,160 | 0 | 1,485.7 um2 |
| `u_lq/u_ordering/g_line_match[1].u_line_match` | `flg_lq_line_match` | 10,160 | 0 | 1,485.7 um2 |

The filter has fewer cells than the two comparators together (20,320). Its
100 flops hold the comparators' lookup operand, and the comparators hold none,
so `make area` prints the flop comparison as a miss.

`make netlist-sim` (`syn/netlist_sim.py`) simulates the netlists of
`make synth`. In Verilator it builds the default testbench around the joined
netlist and runs the test `latency`, and in Icarus it resets the joined netlist
from X.

A Verilator lint of the testbench around a 420,000-cell netlist with the
platform's cell models did not finish in 20 minutes, and Verilator takes about
5.7 KB a gate of plain logic (5.2 GB for the LQ's 917,443 gates and flops), so
the 2.7 million gates and flops of the block do not fit in one Verilator process on
these machines. The script therefore first turns the netlist into plain
logic. Yosys reads the slow-corner RVT Liberty files with their logic
functions, so that every cell becomes a few gates or a flop, flattens the cells
into the netlist's modules and writes these as plain Verilog. The modules and
the RAM macro instances are kept, and the project's macro models stand behind
the macros. Escaped names become plain identifiers with `__` in place of each
dot (the pin `load1.ag_grant` becomes `load1__ag_grant`). One yosys run reads
at most 60,000 cells (`--batch-cells`), because its Verilog reader takes about
10 KB a cell. Each unit of `flg_lsu` is then verilated and compiled into a
library of its own (`verilator --lib-create`), largest first, and the
testbench build reads only the top's own logic and the wrappers of the
libraries. No Verilator process holds more than one unit.

With `--substitute <instance>` the test runs instead on the RTL of the block
with the netlist of one unit from `build/synth/units` in place of that unit
(`--substitute all` takes every unit in turn). A generated wrapper with the
unit's RTL header connects the interface signals to the flat ports of the
netlist. Both load pipes are `flg_load_pipe`, so their wrapper takes the
netlist for the `PIPE_INDEX` of the unit's config and a renamed copy of the RTL
for the other pipe.

The bound checkers of `rtl/checkers` are left out of every netlist build. The
testbench reads a few signals inside the RTL hierarchy (MSHR entries, the store
buffer's write and the LQ's hand-over). Where that hierarchy is a netlist, the
wrapper holds these signals at 0, so only tests that do not depend on them are
valid there (`latency` does not).

In Icarus the script simulates the netlist itself with the platform's RVT cell
models, `empty.v` and the project's macro models. It starts from X, every flop
and macro output unknown, holds `rst` for 16 cycles with every input at 0, and
fails if any control output of `flg_lsu` (the valids, readies, busy flags,
queue tails and free counts, and events) is unknown in the 8 cycles after the
reset falls. The check also fails when nothing is unknown before the first
clock edge, because then it could not have found an X. With `--units` the same
check runs on every unit netlist of `build/synth/units` alone (or on the units
named after it), where the grants count as control outputs too.

Every step has a limit of 3,600 s (`--timeout`) and of 8 GB over all its
processes (`--memory-limit`, sampled every second), and prints its time and
peak memory. The target fails on a missing netlist, a step that fails or
reaches a limit, a wrapper port whose width differs from the netlist's, and a
test or check that does not print its pass line.

The results below come from `make netlist-sim` with
`NETLIST_SIM_ARGS="--synth-dir <folder>"` naming the results of the whole
`make synth` of 66ff5fa (1,061,583 cells), on the shared 8-core machine with
two jobs, except where a row names a later RTL. No netlist simulation has run
on the netlists of 9f9d2ef.

| Simulation | Result | Make target |
|---|---|---|
| Test `latency` in Verilator on the joined netlist | passed, 519 cycles, with 4 cycles load-to-use on a way-predicted hit and on a forwarded load and 5 on a way mispredict. Yosys made 2,699,524 gates and flops (81,528 flops) in 251 s, at most 1.25 GB a run. The units took 1,591 s to build into libraries, the LQ 325 s to verilate at 5.21 GB and 275 s to compile, the SQ 299 s at 3.90 GB and 156 s. The testbench build and the run took 38 s. 31 min 24 s in all | `make netlist-sim NETLIST_SIM_ARGS="--only verilator"` |
| Test `latency` in Verilator on the RTL with one unit netlist in place of its unit | passed for each of the 11 units alone, each unit built as a library as above, in five runs of `--substitute` with the units named. The LQ took 351 s to verilate at 5.19 GB, the SQ 256 s at 3.90 GB and the L1 data cache 129 s at 2.26 GB | `make netlist-sim NETLIST_SIM_ARGS="--substitute all"` |
| Reset from X in Icarus, joined netlist of the RTL before the LQ, SQ and MSHR were split (1,053,545 cells) | passed: 26 of 41 control outputs of `flg_lsu` unknown before the first clock edge, all known after reset. `iverilog` took 117 s at 10.35 GB and the simulation 66 s at 3.67 GB. The default limit of 8 GB a run stops the compile, so the run raised it. With that limit, a run on the netlist of 66ff5fa was stopped after 110 s | `make netlist-sim NETLIST_SIM_ARGS="--only icarus --memory-limit 15"` |
| Reset from X in Icarus, each unit netlist alone | passed for all 11 unit netlists of 66ff5fa, in two runs as the netlists appeared, the SQ's among them (13 of its 28 control outputs unknown before the first clock edge, all known after reset). The largest compiles were the LQ's (54 s, 3.48 GB) and the SQ's (38 s, 2.83 GB) | `make netlist-sim NETLIST_SIM_ARGS=--units` |
| Reset from X in Icarus, the unit netlists of the RTL before the split that changed after 66ff5fa | passed for the LQ, the SQ, the L1 data cache and the miss handling unit (4 of 4), the LQ compiled in 49 s at 3.52 GB and the SQ in 43 s at 2.78 GB | `make netlist-sim NETLIST_SIM_ARGS="--units u_lq u_sq u_dcache u_mshr"` |
| Reset from X in Icarus, the unit netlists of the present join that changed since (the split LQ and SQ of 28178d0 and 290880a, the split miss handling unit of 290880a and both load pipes of 28178d0) | passed, 5 of 5. The LQ compiled in 60 s at 3.83 GB, the SQ in 53 s at 2.78 GB | `make netlist-sim NETLIST_SIM_ARGS="--units u_lq u_sq u_mshr u_load_pipe0 u_load_pipe1"` |

## Layout

The full block cannot be laid out on these machines. Routing about 60,000
cells on ASAP7 takes about 18 GB, and the machines have 24 GB. The block is
therefore laid out unit by unit, as the requirements allow for a block past
40,000 cells. Each unit instance of `flg_lsu` has a config in `syn/` named
after it (for example `syn/mdp.mk`), which sets the unit module and its
floorplan and includes the shared config `syn/unit.mk`, and an SDC of the
same name (`syn/mdp.sdc`). The shared config gives every layout the same
platform settings (`CORNERS = WC BC`, `MACRO_PLACE_HALO = 2 2`,
`SYNTH_HDL_FRONTEND = slang`, `SYNTH_ARGS = -noabc`). A unit config sets an
aspect ratio of 1, a core margin of 2 um, a placement density of 0.60 and a
core utilization of 50%, unless its own config gives a reason for other
values.

You lay out one unit with `make pnr UNIT=<config>`. `syn/run_pnr.sh` runs the
OpenROAD flow through detailed route and the final step in
`build/pnr/<config>`, times the routed layout at both corners with its
extracted parasitics (`syn/pnr_report.tcl`), and prints the figures
(`scripts/pnr_report.py`). A layout passes when:

- setup and hold slack are not negative at WC and at BC, at 2.78 ns,
- the router reports no DRC violation,
- every signal net with two or more pins has a wire,
- every macro signal pin is reached by a routed shape of its net, a wire on
  one of the pin's layers or a via, that overlaps the pin.

The report fails when one of its figures or files is missing or a line of the
corner report cannot be parsed. Besides those figures it gives the netlist
that was laid out, the last commit that changed `rtl/` in the tree that made
the netlist, and the cells of that netlist.

With `PNR_NETLIST=<file>` the flow lays out an existing netlist (for example a
unit netlist of `make synth`, in
`build/synth/units/<config>/results/asap7/<design>/synth/1_2_yosys.v`) instead
of synthesizing the unit again. A unit under about 50,000 cells is laid out at
its default size. A larger unit is laid out at the smallest build of the
parameter ranges (LQ 32, SQ 24, 4 MSHRs, 4 L1 ways) when that brings it under
about 50,000 cells. You select that build with `UNIT_SIZE=min` (for example
`make pnr UNIT=mshr UNIT_SIZE=min`), and it runs in `build/pnr/<config>_min`.

Where even the smallest build is too large, the unit's children are laid out
one at a time, each from a config named after the unit and the child (for
example `syn/mshr_writeback.mk`). A child config names no unit instance, so
`make synth` does not synthesize it, and it names the child's instance path
in its unit (`UNIT_CHILD`, for example `g_pipe[0].u_way_pred`). When
`PNR_NETLIST` is the netlist of the unit, `syn/run_pnr.sh` takes the child
module and the modules below it out of that netlist with Yosys, so the child
is not synthesized again. The flow merges the L1 data array
(`flg_dcache_data`), which only wires its 64 macros, into `flg_dcache`, so its
config (`syn/dcache_data.mk`) synthesizes the module alone.

The L1 tag and data arrays place their macros in a fixed grid
(`syn/macro_grid.tcl`, with the rows, columns and edge ring set in the
config), because the flow's macro placer stops on an assertion in the data
array, which has no standard cells, and put the tag macros against the core
edges, where the buffers of the 2,816 tag outputs found no room. The script
places each macro through the macro placer's `place_macro`, which snaps it so
that its pins sit on the routing tracks of their layer. Without that snap
most of the macro pins were off the M4 tracks, and the detailed router found
no path to some of them (DRT-0255).

Four units are too large even at their smallest build: the L1 data cache, the
LQ, the SQ and the miss handling unit. Each of their top modules holds only
the wiring between its children (the MSHR also holds a two-cell compare), and
every child that is laid out alone has a config. The LQ's entry update
(`flg_lq_update`), its ordering and mark modules and the SQ's store buffer
(`flg_sb`) hold only wiring too, and the flow merges them into their unit, so
their children are laid out from their own configs. Where a module has
several instances (the LQ's line and exposure matches, its two pipe reads,
the MSHR entries and the forwarding units), one config lays out the first
instance, and the way predictors have one config each. Children with many
port pins take a low core utilization, set in their configs from the pin
count, because the pin placer finds about 10 pin positions per um of core
edge.

### Port budgets

Every unit SDC is generated by `scripts/unit_sdc.py` from the joined block
netlist of `make synth`. You write the SDCs of several configs with one pair
of timing runs of that netlist, for example of every config (the SDCs now in
`syn/` came from such a run on the join of 9f9d2ef, two timing runs side by
side of about 6 minutes at 4.2 GB each). A config that sets `UNIT_BUDGET =
interim` (the store buffer's line filter, which the flow merges into its unit)
keeps the interim budget:

```
UNIT="$(ls syn/*.mk | sed 's|syn/||;s|\.mk$||' | grep -vx -e config -e unit)" \
  BLOCK_NETLIST=build/synth/flg_lsu.v syn/run_pnr.sh --budget
```

OpenSTA (`syn/unit_budget.tcl`) times the block twice against
`syn/constraint.sdc`, with an ideal clock and without placement: with the
slow-corner (SS) Liberty files for the maximum delays and with the fast-corner
(FF) files for the minimum delays. The two runs go side by side. Each takes
the times at the block-side pins of each unit pin, following the nets into
the other units:

| Delay | Figure | Corner |
|---|---|---|
| Input maximum | Latest arrival at the block-side driver | slow |
| Input minimum | Earliest arrival at the block-side driver | fast |
| Output maximum | Period less the earliest setup required time at the block-side loads | slow |
| Output minimum | Latest hold required time at the block-side loads, sign inverted | fast |

Each bus takes the worst figure of its bits. A port that no timed path
reaches (a constant input or an unused output) takes a fixed budget. An
input takes 30% of the period (834 ps) as its maximum delay and the block's
minimum input delay, 32 ps, as its minimum. An output that drives nothing in the block takes 0 as both delays,
so that it must only arrive within the cycle. The reset keeps the block's
reset budget.

The block is timed with an ideal clock, so its figures count no clock
insertion delay, while a layout propagates its own clock tree from clock tree
synthesis on. With an ideal launch and a propagated capture, every input that
goes straight to a flop or macro pin would show a hold violation that no
neighbour on the block's clock tree could cause. Every delay of a unit SDC is
therefore given relative to the clock at one sink of the unit's own tree
(`-reference_pin`), so the flop that launches an input and the flop that
captures an output take the unit's own insertion delay at each corner. This
stands for a block whose clock tree is balanced across the units, and only
the skew between the reference and the capturing pin is left in the slack.
The SDC picks the reference when the flow reads it: the clock pin of the most
common kind of sink in the layout (macro or flop) that starts a path to an
output, the first by name. A sink that reaches an output is never removed
as dead logic, which the flow does after it reads the SDC. The flow's own
SDCs of the later steps name the pin. A child without a clock pin (the L1
bank arbiter) gets a clock without a source, against which its paths from
inputs to outputs are timed, and it needs no reference because both ends of
such a path are flops of other units.

The flow's synthesis keeps child modules, so a child config is timed in the
same way at its own pins: it names its unit's instance (`UNIT_PARENT`, for
example `u_dcache`) beside its path in the unit (`UNIT_CHILD`), and `--budget`
times the pins of that instance. The L1 data array, which the flow merges
into `flg_dcache`, has no pins of its own in the block netlist. Its ports are
wired straight to its 64 macros, so its config maps each macro pin to its
port (`UNIT_MACRO_PORTS`, for example `rd_out=rdata[*]`), and each port takes
the times at the macro pins below `u_dcache/u_data`. A config whose module
can be found in neither way gets the interim budget of `unit_sdc.py
--interim` (30% of the period on every port, 32 ps minimum input delay, the
same clock reference). No config uses it at present.

### Results

The layouts below were run through `make pnr UNIT=<config>` with
`PNR_NETLIST` set to a unit netlist of `make synth` (`NUM_CORES=4`, beside
other work). Load pipe 0 takes its netlist and SDC from the synthesis and
join of 9f9d2ef. The L1 tag array takes its netlist from the `make synth` of
2fb7966 and its SDC from a budget run of that join with the 32 ps minimum
input delay. Its RTL has not changed since, and the SDC now in `syn/` differs
from that one by at most 16.6 ps in any input arrival. Cells are counted
after synthesis and after layout (the layout adds buffers, clock-tree cells
and tap cells). Utilization counts standard cells and macros against the
core.

| Unit | Size | Cells, synthesis / layout | Core area, utilization | Standard-cell area | Macro area | Setup WNS, TNS at WC | Setup WNS, TNS at BC | Hold WNS at WC, BC | DRC | Power at WC | Peak memory | Run time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| L1 tag array (`make pnr UNIT=dcache_tags`) | default, 64 macros in a grid of 8 by 8, 20% utilization | 584 / 4,954 | 22,038 um2, 21.7% | 419 um2 | 4,358 um2 | +62.9 ps, 0 ps | +361.9 ps, 0 ps | +106.9 ps, +48.9 ps | 0 | 70.80 mW | 8.2 GB | 39 min 12 s |
| Load pipe 0 (`make pnr UNIT=load_pipe0`) | default, 12% utilization for its 3,645 port pins | 16,649 / 19,423 | 16,761 um2, 13.6% | 2,273 um2 | none | +48.4 ps, 0 ps | +195.1 ps, 0 ps | +69.5 ps, +41.9 ps | 0 | 2.22 mW | 11.3 GB | 50 min 52 s |

Every signal net of both layouts is routed (21,905 in the load pipe and
7,868 in the tag array), and every one of the tag array's 6,272 macro signal
pins is reached.

Earlier layouts with the interim budget (the atomics unit, the uncached path,
the L1 bank arbiter, way predictor of load pipe 0 and store write gate, and
the MSHR coherence arbiter, one entry and snoop handler) passed at the time,
but they rest on that budget and are not counted as laid out. None has been
run again with the present SDCs.

Units and children not laid out:

| Unit or child | Cells after synthesis | Reason |
|---|---|---|
| L1 data array (`UNIT=dcache_data`) | no standard cells, 64 macros | Not laid out. With the SDC from the join of bde3607, clock tree synthesis found no hold and no setup violation (+401.5 ps, then +478.9 ps at WC). The first run, with the macros in a grid up to the core edges, stopped in detailed route because the router found no path to pins of the corner macro (DRT-0255), most macro pins being off the M4 tracks (22 min 19 s, 13.8 GB). With the pins snapped to the tracks and a 10 um ring, detailed route reached 192 violations at 50% of its first iteration, and the kernel stopped it for lack of memory at 15.6 GB (48 min 52 s). A run in between was stopped in global placement for the off-track pins |
| DTLB (`UNIT=dtlb`) | 47,579 | Not run with the present SDC. Earlier runs: The first run, with its SDC from the join of 66ff5fa, reached detailed route with no violation at 20% of the first iteration, and the kernel stopped it for lack of memory at 10.8 GB, when four layouts and several builds shared the machine. The second run of the same netlist and SDC was still running when this was written (in detailed route, its first iteration at 30% with 6,575 violations after about 40 minutes of routing at 4 threads, beside the last `.ci/run`) |
| Dependence predictor (`UNIT=mdp`) | 50,027 and 3 SSIT macros | Not run, with the present SDC either. Its netlist has +718.1 ps before placement with the SDC from the join of 66ff5fa (`make unit-synth UNIT=mdp PNR_NETLIST=<unit netlist>`, which times the given netlist without synthesizing it again). An earlier run with the interim budget was stopped after global route, where timing repair found no setup or hold violation |
| CSR unit (`UNIT=csr`) | 25,411 | Not run with the present SDC. Two earlier attempts with older budgets missed: The first, at 50% utilization and a density of 0.60, stalled in detailed route at 1,711 violations after two hours. The second, at 35% and 0.50 with its SDC from the join of 66ff5fa, had no global-route overflow (18.5% of the routing resources used), but the first detailed-route iteration ended with 8,733 violations after about 65 minutes on the shared machine, and the run was stopped in the second iteration to free memory for the DTLB. Its netlist has +1,583.0 ps before placement |
| Load pipe 1 (`UNIT=load_pipe1`) | 16,649 | Not run. Its config takes the load pipe 0 utilization of 12% |
| L1 lookup stages (`UNIT=dcache_lookup`) | 25,375 | Not finished. The first run stopped at pin placement (PPL-0024), because 6,718 port pins need a die perimeter of about 645 um, so its config now sets 7% utilization from the pin count. The second run was stopped in global placement to free memory, and the third was stopped in detailed placement so that the last `.ci/run` had the cores, because it could not have finished before this was written. Its netlist has +428.1 ps before placement with the SDC of the first runs |
| L1 return stages (`UNIT=dcache_return`) | 23,252 | Not finished. The first run was stopped in detailed route to free memory, and the second was still running when this was written (its first detailed-route iteration ended with 10,237 violations, and the second stood at 7,934 at 30%). Its 2,611 port pins take about 97% of the pin positions of a core at 50% utilization, which is the likely cause. Its netlist has +763.6 ps before placement with the SDC of the first run |
| L1 line state (`UNIT=dcache_state`), probe (`UNIT=dcache_probe`) and the way predictor of load pipe 1 (`UNIT=dcache_way_pred1`) | 36,082 (with its PLRU), 33,000 and 7,890 | Not run. Their netlists have +793.4 ps, +145.6 ps and -2.5 ps before placement with the SDCs from the join of the RTL before the LQ's AG read was changed. The state and probe configs now set their utilization from their 4,221 and 7,234 port pins |
| Miss handling children (`UNIT=mshr_writeback`, `mshr_alloc`, `mshr_fill_buffer`, `mshr_dc_arb`, `mshr_coh_port`, `mshr_notify`) | 31,304, 13,050, 10,637, 6,729, 6,309 and 2,597 | Not run. The first four have +672.6 ps, +200.5 ps, +1,120.1 ps and +285.6 ps before placement with the SDCs from the join of the RTL before the LQ's AG read was changed. The L1 port arbiter's earlier first attempt stopped in clock tree synthesis at the buffer limit of hold repair (RSZ-0060), on RTL that has changed since |
| LQ children (22 configs `syn/lq_*.mk`) and SQ children (15 configs `syn/sq_*.mk`) | see the tables below | Not run. Their SDCs were written from the present join. Many of them carry whole entry arrays on their ports, so their configs set core utilizations of 0.3% to 9% from their pin counts (`flg_lq_pipe_read` has 19,987 port pins, `flg_lq_results` 21,241, `flg_stlf` 19,830), and whether such cores route is not known |
| L1 data cache, LQ, SQ and miss handling as units (`UNIT=dcache`, `lq`, `sq`, `mshr`) | 148,464 and 130 macros, 377,305, 271,178 and 98,804 | Too large even at their smallest builds (80,780 cells for the L1 at 4 ways, 63,172 for the miss handling unit at 4 MSHRs; the LQ at 32 entries and the SQ at 24 were not synthesized), so they are laid out child by child (see below) |

### Children of the large units

The tables give each child's cells at the default size in the unit netlists
of the `make synth` runs under Synthesis (RTL 359aa30 for the L1, 28178d0 for
the LQ, 290880a for the SQ and the miss handling unit). The flow keeps each
listed child as its own module.

L1 data cache (`flg_dcache`, 148,464 cells with 130 macros):

| Module | Instance | Cells | Macros | Contents |
|---|---|---|---|---|
| `flg_dcache_state` | `u_state` | 36,082 with its `flg_plru` (10,761) | none | Line state and lock flops, the victim set's registered row, pseudo-LRU trees |
| `flg_dcache_probe` | `u_probe` | 33,000 | none | Probe answers and the victim choice |
| `flg_dcache_lookup` | `u_lookup` | 25,375 | none | TLB and DATA stages of both load pipes, tag compare |
| `flg_dcache_return` | `u_return` | 23,252 | none | Re-read and WB stages, merge and line read answers, way-read count |
| `flg_dcache_write_gate` | `u_write_gate` | 9,118 | none | Store write gate, merge write reservations, victim guards |
| `flg_way_pred` | `g_pipe[0].u_way_pred`, `g_pipe[1].u_way_pred` | 7,618 and 7,890 | 1 each | Way predictors |
| `flg_bank_arb` | `u_bank_arb` | 5,533 | none | Data bank arbitration |
| `flg_dcache_tags` | `u_tags` | 582 | 64 | Dual-read tag arrays |
| `flg_dcache_data` | `u_data` | none | 64 | Data arrays, merged into `flg_dcache` by the flow |
| `flg_dcache` | | 14 | none | Wiring |

Load queue (`flg_lq`, 377,305 cells):

| Module | Config | Instance | Cells | Contents |
|---|---|---|---|---|
| `flg_lq_update_result` | `lq_update_result` | `u_update.u_result` | 34,625 | Next physical word, byte masks, forwarding record and split second part of every entry |
| `flg_lq_results` | `lq_results` | `u_results` | 34,128 | Pass results of every entry |
| `flg_lq_head` | `lq_head` | `u_head` | 26,925 | Offers of the head entries at commit |
| `flg_lq_update_step` | `lq_update_step` | `u_update.u_step` | 23,392 | Control step of every entry and its write enables |
| `flg_lq_update_va` | `lq_update_va` | `u_update.u_va` | 21,858 | Next virtual address of every entry |
| `flg_lq_pipe_read` | `lq_pipe_read` | `u_read0`, `u_read1` | 19,246 each | Entry fields read for a load pipe's AG stage |
| `flg_lq_handover` | `lq_handover` | `u_handover` | 18,520 with its pick | MSHR hand-over offer |
| `flg_lq_alloc` | `lq_alloc` | `u_alloc` | 16,573 | Allocation and pointers |
| `flg_lq_va` | `lq_va` | `u_va` | 14,832 | Virtual addresses |
| `flg_lq_control` | `lq_control` | `u_control` | 14,144 | Entry control state |
| `flg_lq_dependence` | `lq_dependence` | `u_dependence` | 13,778 | Store dependence |
| `flg_lq_expose_match` | `lq_expose_match` | four under `u_ordering.u_mark` | 11,999 each | Exposure compare of a load against a marked line |
| `flg_lq_status` | `lq_status` | `u_status` | 11,665 | Entry status |
| `flg_lq_line_match` | `lq_line_match` | two under `u_ordering` | 10,160 each | Line compare of every entry for a snoop or store |
| `flg_lq_expose` | `lq_expose` | `u_ordering.u_mark.u_expose` | 9,163 with its picks | Read-read exposure pick |
| `flg_lq_update_wake` | `lq_update_wake` | `u_update.u_wake` | 8,689 | Wake match of waiting entries |
| `flg_lq_search` | `lq_search` | `u_ordering.u_search` | 8,091 with its pick | Store-address ordering search |
| `flg_line_tag_filter` | `lq_filter` | `u_ordering.u_filter` | 6,811 | Line filter ahead of the search |
| `flg_replay` | `lq_replay` | `u_replay` | 3,847 with its picks | Replay selector |
| `flg_lq_order_status` | `lq_order_status` | `u_ordering.u_status` | 1,260 | Ordering status |
| `flg_lq_update_pass` | `lq_update_pass` | `u_update.u_pass` | 1,122 | Pass and hand-over outcomes |
| `flg_lq_loss` | `lq_loss` | `u_ordering.u_mark.u_loss` | 1,072 | Invalidation marks |
| `flg_lq` | | | 2 | Wiring |

Store queue (`flg_sq`, 271,178 cells):

| Module | Config | Instance | Cells | Contents |
|---|---|---|---|---|
| `flg_stlf` | `sq_stlf` | `u_stlf0`, `u_stlf1` | 44,278 and 45,033 with `flg_stlf_match` | Forwarding units |
| `flg_sq_address` | `sq_address` | `u_address` | 37,856 | Word address, byte mask, offset and VA bit of both parts of every entry |
| `flg_sq_data` | `sq_data` | `u_data` | 33,844 | Store data, aligned once the address is known |
| `flg_sb_data` | `sq_sb_data` | `u_sb.u_data` | 32,689 | Store buffer byte masks and line data, push write |
| `flg_sb_entries` | `sq_sb_entries` | `u_sb.u_entries` | 14,778 | Store buffer entry state, age and same-line order, retire |
| `flg_sq_entries` | `sq_entries` | `u_entries` | 14,427 | Entry kind, ROB id, flags and lifetime, their read ports |
| `flg_sb_read` | `sq_sb_read` | `u_sb.u_read` | 13,542 | Store buffer lane words, drain and uncached words |
| `flg_sta_pipe` | `sq_sta_pipe` | `u_sta_pipe` | 10,535 with `flg_pmp` | Store-address pipe |
| `flg_line_tag_filter` | `sq_sb_filter` | `u_sb.u_filter` | not measured | Store buffer line filter |
| `flg_sb_probe` | `sq_sb_probe` | `u_sb.u_probe` | 5,857 | Tag probe offer |
| `flg_sq_head` | `sq_head` | `u_head` | 4,345 | Fences, SFENCE.VMA, store buffer push, completions, flush requests |
| `flg_sb_getm` | `sq_sb_getm` | `u_sb.u_getm` | 3,132 | GetM offer |
| `flg_sb_drain` | `sq_sb_drain` | `u_sb.u_drain` | 2,223 | Drain pick and the L1 write and merge ports |
| `flg_sb_uncached` | `sq_sb_uncached` | `u_sb.u_uncached` | 2,037 | Uncached offer |
| `flg_sq_alloc` | `sq_alloc` | `u_alloc` | 614 | Dispatch slots, pointers, free count |
| `flg_sq` | | | 0 | Wiring |

Miss handling (`flg_mshr`, 98,804 cells):

| Module | Config | Instance | Cells | Contents |
|---|---|---|---|---|
| `flg_writeback` | `mshr_writeback` | `u_writeback` | 31,304 | Writeback entries, their line data and PutM beats |
| `flg_mshr_alloc` | `mshr_alloc` | `u_alloc` | 13,050 | Allocation from the load pipes, the hand-over and store-buffer GetMs |
| `flg_fill_buffer` | `mshr_fill_buffer` | `u_fill_buffer` | 10,637 | Fill beats from the L2 |
| `flg_mshr_dc_arb` | `mshr_dc_arb` | `u_dc_arb` | 6,729 | Entry and snoop access to the L1 ports |
| `flg_mshr_coh_port` | `mshr_coh_port` | `u_coh_port` | 6,309 with `flg_coh_arb` | Get and acknowledgement picks, response routing, coherence arbiter |
| `flg_snoop` | `mshr_snoop` | `u_snoop` | 6,146 | Snoop processing |
| `flg_mshr_notify` | `mshr_notify` | `u_notify` | 2,597 | LQ wakeups and announcements, store-buffer grants, events |
| `flg_mshr_entry` | `mshr_entry` | `g_entry[0]` to `g_entry[15]` | about 1,383 each | One MSHR each |
| `flg_mshr` | | | 2 | Wiring and the dirty-victim compare |

## Formal proofs

Every proof runs at the formal size on the unit that owns its property, in a
wrapper whose environment rules are given in the test plan's formal section.
The depth of an unbounded proof is its induction depth k, and that of a
bounded proof or a cover run is its number of cycles from reset. The times are
wall-clock seconds of one `make formal` run with two proofs at a time on a
loaded machine (`FORMAL_JOBS=2`). The rows of the forwarding, load value, SQ
push, SQ with store buffer and replay proofs come from a later run of the same
kind, after their wrappers took the shared environment modules. The proofs of
`make formal-long` were not run for this table.

| Proof | Property | Engine | Depth | Time |
|---|---|---|---|---|
| `stlf_select` | Each byte of a load comes from the youngest older store to it in the SQ, else in the store buffer, else from the L1, with split stores and a store resolving in the load's TLB stage | smtbmc bitwuzla, k-induction | unbounded (k = 2) | 81 s |
| `stlf_select_cover` | Reaches a byte forwarded from a split store's second part and one from a store resolving in the load's TLB stage | smtbmc bitwuzla, cover | 6 | 18 s |
| `load_value` | A load returns the youngest older overlapping store or the coherent value, with split stores and a store resolving in its TLB stage | smtbmc bitwuzla, k-induction | unbounded (k = 6) | 89 s |
| `load_value_cover` | Reaches values forwarded from the SQ, the store buffer, a split store's second part and a store resolving in the TLB stage, read from the L1, merged, and re-read after a way mispredict, and a partial-forward replay | smtbmc yices, cover | 10 | 31 s |
| `load_value_split` | A load returns the youngest older overlapping store or the coherent value, split loads included | smtbmc bitwuzla, bounded | 8 | 158 s |
| `load_value_split_cover` | Reaches split loads written back with the tracked byte in either part | smtbmc yices, cover | 12 | 31 s |
| `sq_push_once` | The SQ pushes each committed store to a byte once, oldest first, into the store buffer, and keeps every push rule that the store-buffer proofs assume | smtbmc bitwuzla, k-induction | unbounded (k = 3) | 126 s |
| `sq_push_reaches` | An SQ without committed stores has pushed every committed store | smtbmc bitwuzla, k-induction | unbounded (k = 3) | 60 s |
| `sq_push_cover` | Reaches two pushes to the tracked byte and a split store's second part | smtbmc bitwuzla, cover | 11 | 20 s |
| `sb_store_once` | The store buffer writes each store to the L1 at most once and after every older store to its byte | smtbmc bitwuzla, k-induction | unbounded (k = 4) | 60 s |
| `sb_store_reaches` | An empty store buffer has written the youngest store to every byte | smtbmc bitwuzla, k-induction | unbounded (k = 4) | 63 s |
| `sb_cover` | Reaches coalescing, a GetM grant before a write, a loss of the line between two writes, and a drained buffer | smtbmc bitwuzla, cover | 20 | 324 s (100 s CPU), run by sby alone on a loaded machine after the GetM register |
| `sb_write_owned` | The store buffer writes and merges only into lines held in E or M | smtbmc bitwuzla, k-induction | unbounded (k = 4) | 57 s |
| `sq_sb_cover` | Reaches an L1 write of a committed store, alone and coalesced, over the SQ with its store buffer | smtbmc bitwuzla, cover | 14 | 579 s on a loaded machine |
| `dcache_write_owned` | The L1 writes a line's data, other than a fill, only while the line is in E or M | smtbmc bitwuzla, k-induction | unbounded (k = 2) | 39 s |
| `dcache_write_cover` | Reaches a merge write and a whole-lane write | smtbmc bitwuzla, cover | 8 | 31 s |
| `dcache_state_m` | A line becomes M only by a store write in E or a state write after a grant | smtbmc bitwuzla, k-induction | unbounded (k = 2) | 10 s |
| `mshr_entry_bound` | An MSHR entry spends at most 3 cycles of its own in a step, 63 in its completion, and takes at most 12 steps | abc pdr | unbounded | 41 s CPU, run alone |
| `mshr_entry_join` | The same with every wait up to 15 cycles, which covers the waits that the other parts of the MSHR bound prove, with a store grant's acknowledgement held for an entry that may drain | abc pdr | unbounded | 22 s CPU, beside one other job |
| `mshr_arb_fair_2`, `mshr_arb_fair_8` | The round-robin arbiter passes a waiting requester over at most once for each other requester | abc pdr | unbounded | 1 s each, run alone |
| `coh_arb_bound` | A Get waits at most 7 cycles, a PutM beat 5 and a grant acknowledgement 7 in the coherence arbiter | abc pdr | unbounded | 2 s, run alone |
| `mshr_dc_arb_bound` | At 2 MSHRs the L1 ports grant an entry's probe, victim, state write and fill beat within 3, 6, 4 and 14 cycles, and a probe is answered within 2 cycles of its grant | abc pdr | unbounded | 34 s CPU, run by sby beside a test build |
| `bank_arb_fill` | The bank arbiter takes a fill beat within 12 cycles of its offer, and loses at most 4 cycles while the fill port is urgent, without snoops | abc pdr | unbounded | 2 s, run by sby beside a test build |
| `mshr_surround` | At 2 MSHRs every shared port grants an entry within 15 cycles and the L2 answers its Get within 23 | smtbmc yices | 24 | 42 s |
| `mshr_bound_cover` | Reaches both MSHRs busy, a secondary merge, the hand-over, a store GetM and an MSHR freed after 20 busy cycles | smtbmc yices, cover | 26 | 16 s |
| `sb_drain_cover` | Reaches an empty store buffer after a loss of a buffered line, and an entry that stays more than 12 cycles | smtbmc bitwuzla, cover | 20 | 36 s |
| `replay_bound` | The oldest ready load is picked within three cycles | abc pdr | unbounded | 2 s |
| `lq_replay` | A replayed load is ready within a bound of its wake, and one replayed past the starvation limit is starved and picked first | smtbmc yices, k-induction | unbounded (k = 4) | 64 s |
| `lq_replay_cover` | Reaches a fill, a DTLB and a store wake, a wake caught by the window, and a load replayed twice | smtbmc yices, cover | 16 | 93 s |
| `line_tag_filter_search` | The line filter searches for every line a valid slot holds and holds its comparators' operand when it skips, at 4 slots with 9-bit lines folded into 3-bit tags | abc pdr | unbounded | 1 s, run alone |
| `line_tag_filter_sb` | The same at the store buffer's size, 16 slots with 50-bit lines folded into 12-bit tags | smtbmc bitwuzla, k-induction | unbounded (depth 2) | 2 s, run alone |
| `sq_sb_store_once` | The L1 receives each committed store once and in order, from the commit port (`make formal-long`) | smtbmc yices | 14 | not run |
| `sq_sb_store_reaches` | An empty SQ and store buffer have written the youngest committed store (`make formal-long`) | smtbmc yices | 14 | not run |
| `mshr_busy_bound` | At 2 MSHRs every MSHR frees within 667 cycles of its allocation, the MSHR bound of the parts, one property over the whole unit (`make formal-long`) | abc pdr | unbounded | stopped undecided after 1,800 s at the earlier bound of 665 cycles, beside test builds |
| `sb_drain_bound` | Every store-buffer entry drains within 143 cycles, with losses outside the held acknowledgement free (`make formal-long`) | abc pdr | unbounded | not run in this environment, undecided after 540 s in the earlier one |
| `writeback_bound` | A writeback entry's read offer and PutM are bounded and at most 7 others go ahead of it (`make formal-long`) | abc pdr | unbounded | stopped undecided after 600 s, run alone |
| `sb_drain_step` | The oldest store-buffer entry changes state or writes a bank at least every 16 cycles, with any number of losses outside the held acknowledgement (`make formal-long`) | abc pdr | unbounded | stopped undecided after 600 s, run beside one other job |
| `sb_drain_losses` | The oldest store-buffer entry loses its line at most 3 times (`make formal-long`) | abc pdr | unbounded | stopped undecided after 900 s, run beside one other job |

## Known issues

Every missed target, failing test, unproved property and measured weakness is
listed in [doc/known_issues.rst](doc/known_issues.rst). The main ones are:

- The joined netlist of 9f9d2ef meets 2.78 ns at the slow corner before
  placement (+199.3 ps, TNS 0, `make synth`). In the whole run the SQ took
  1,350 s of ABC, over the limit of 20 minutes, and 496 s in its later unit
  run at a lower load.
- No netlist simulation has run on the netlists of the present RTL. The
  joined netlist of 66ff5fa passed the test `latency` in Verilator, as plain
  logic in two-state simulation and without the bound checkers, and every
  unit netlist of an earlier RTL left reset from X with its control outputs
  known in Icarus.
- `load_fault_mispredict_sv48` fails its own reach count. The case it aims at
  (a page fault written back by a pass that mispredicted its way) cannot
  happen in this design, because a page fault resolves its pass in the TLB
  stage and the L1 makes no tag compare for a resolved pass.
- Full LQ searches per snoop summed over every single-hart test with snoops
  are 22.1% (`make test`, check `figure_snoop_sum`), against at most 25%, so
  the margin is small.
- Of the units and children, only load pipe 0 and the L1 tag array have been
  laid out with port budgets that carry the 32 ps minimum input delay (see
  Layout). The L1 data array and the CSR unit miss after two attempts each.
  The DTLB, the dependence predictor, load pipe 1, the other L1 and MSHR
  children and every LQ and SQ child have not been laid out, and the
  earlier layouts of the atomics unit, the uncached path and five L1 and MSHR
  children rest on the interim budget.
- Committed-store delivery is proved in two unbounded parts joined at the
  store buffer's push port. `sq_push_once` asserts every push rule that the
  store-buffer proofs assume, from the one module `flg_sb_push_rules` that the
  store-buffer wrapper takes as its assumptions. The end-to-end proofs over both units
  are undecided at their depth and run outside CI (`make formal-long`). The MSHR
  bound of 667 cycles at 2 MSHRs is proved in parts, but the writeback
  entry's part (`writeback_bound`) is undecided and the L1 arrays' answer
  times are assumed. The store buffer drains under contention because the grant
  acknowledgement is held for the entry that may drain, but the proofs of the
  oldest entry's progress and losses (`sb_drain_step`, `sb_drain_losses`) are
  undecided, and a load of the same hart that refills the line in E can take
  it from the hold.
- Mutant rows 28 and 71 are proved only in part and are the two waivers that
  the table allows.
- `.ci/run` misses its aims of 30 minutes and 200 CPU minutes. Its last run,
  on 9c41788, took 46 min 9 s and 319.5 CPU minutes, which would be about 160
  minutes on 2 cores, past the limit of 120. The mutant rows took 158.5 of
  those CPU minutes.
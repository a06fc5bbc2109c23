#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: pick lines with shuf (fixed random source), apply the first operator of
the fixed list that fits each line, and append the rows to the table.
run: apply each row of the units listed for CI to a copy of rtl/ and run the
row's test against it; the row is killed when that test fails.
"""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import JobSlots, record_job, run_measured, unaccounted_environment  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
CI_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.txt")
PENDING = os.path.join(ROOT, "dv", "mutants", "pending_rows.txt")
KNOWN_SURVIVORS = os.path.join(ROOT, "dv", "mutants", "known_survivors.txt")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.txt")
MAX_WAIVED = 2
SEED_TEXT = "flagler-lsu mutant draw"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", r"(?<![<\s])\s<\s(?!=)", " <= "),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("plus_to_minus", r"(?<=\w)\s\+\s(?=\w)", " - "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitor_to_bitand", r"(?<=\w)\s\|\s(?=\w)", " & "),
    ("bitand_to_bitor", r"(?<=\w)\s&\s(?=\w)", " | "),
    ("xor_to_or", r"\s\^\s", " | "),
]

CONTROL_HINT = re.compile(
    r"\b(if|case|valid|ready|state|grant|wait|ready|done|busy|full|empty|"
    r"hit|miss|kill|flush|cancel|claim|owned|lock|older|oldest)\b|&&|\|\||==|!="
)

# Units, their files, and the top-level test that exercises each file
UNIT_FILES = {
    "load_pipe": {
        "rtl/flg_load_pipe.sv": "load_dispatch3",
        "rtl/flg_load_pipe_writeback.sv": "load_dispatch3",
        "rtl/flg_agu.sv": "load_faults_sv39",
        "rtl/flg_load_pipe_align.sv": "load_sizes",
    },
    "lq": {
        "rtl/flg_lq.sv": "load_flush",
        "rtl/flg_lq_alloc.sv": "load_flush",
        "rtl/flg_lq_control.sv": "load_flush",
        "rtl/flg_lq_va.sv": "load_flush",
        "rtl/flg_lq_results.sv": "load_flush",
        "rtl/flg_lq_status.sv": "load_flush",
        "rtl/flg_lq_pipe_read.sv": "load_flush",
        "rtl/flg_lq_update.sv": "load_flush",
        "rtl/flg_lq_update_pass.sv": "load_flush",
        "rtl/flg_lq_update_wake.sv": "load_misses_min",
        "rtl/flg_lq_update_step.sv": "load_flush",
        "rtl/flg_lq_update_va.sv": "load_flush",
        "rtl/flg_lq_update_result.sv": "load_flush",
        "rtl/flg_lq_dependence.sv": "mdp_clear",
        "rtl/flg_lq_ordering.sv": "store_random",
        "rtl/flg_lq_order_status.sv": "store_random",
        "rtl/flg_lq_head.sv": "program_atomics",
        "rtl/flg_lq_outcome.sv": "load_flush",
        "rtl/flg_lq_pick.sv": "load_flush",
        "rtl/flg_lq_search.sv": "store_random",
        "rtl/flg_lq_line_match.sv": "store_random",
        "rtl/flg_lq_handover.sv": "load_misses_min",
        "rtl/flg_replay.sv": "load_flush",
    },
    "dtlb": {
        "rtl/flg_dtlb.sv": "load_faults_sv48",
        "rtl/flg_dtlb_miss.sv": "load_many_pages",
        "rtl/flg_lsu_csr.sv": "mispredict_forward",
    },
    "dcache": {
        "rtl/flg_dcache.sv": "store_random",
        "rtl/flg_dcache_data.sv": "store_random",
        "rtl/flg_dcache_lookup.sv": "load_sv39",
        "rtl/flg_dcache_return.sv": "store_random",
        "rtl/flg_dcache_tags.sv": "store_random",
        "rtl/flg_dcache_write_gate.sv": "store_random",
        "rtl/flg_dcache_state.sv": "store_evict_min",
        "rtl/flg_dcache_probe.sv": "store_evict_min",
        "rtl/flg_way_pred.sv": "load_sv39",
        "rtl/flg_plru.sv": "load_misses_min",
        "rtl/flg_bank_arb.sv": "store_random",
        "rtl/flg_ram_sp.sv": "store_random",
    },
    "mshr": {
        "rtl/flg_mshr.sv": "store_backpressure",
        "rtl/flg_mshr_entry.sv": "store_backpressure",
        "rtl/flg_mshr_alloc.sv": "load_misses_min",
        "rtl/flg_mshr_arb.sv": "store_backpressure",
        "rtl/flg_mshr_dc_arb.sv": "store_evict_min",
        "rtl/flg_fill_buffer.sv": "store_backpressure",
        "rtl/flg_writeback.sv": "store_evict_min",
        "rtl/flg_snoop.sv": "store_snoops",
        "rtl/flg_coh_arb.sv": "store_backpressure",
        "rtl/flg_mshr_notify.sv": "store_backpressure",
        "rtl/flg_mshr_coh_port.sv": "store_backpressure",
    },
    "uncached": {
        "rtl/flg_pma.sv": "pma_map_sv39",
        "rtl/flg_uncached.sv": "io_mix_sv39",
    },
    "split_pmp": {
        "rtl/flg_split.sv": "split_random_sv39",
        "rtl/flg_split_load.sv": "split_random_sv39",
        "rtl/flg_pmp.sv": "pmp_modes_s",
    },
    "atomics": {
        "rtl/flg_amo.sv": "program_atomics",
        "rtl/flg_amo_alu.sv": "program_atomics",
        "rtl/flg_amo_mux.sv": "program_atomics",
        "rtl/flg_lq_mark.sv": "litmus_corr",
        "rtl/flg_lq_loss.sv": "litmus_corr",
        "rtl/flg_lq_expose.sv": "litmus_corr",
        "rtl/flg_lq_expose_match.sv": "litmus_corr",
    },
    "mdp": {
        "rtl/flg_mdp.sv": "mdp_clear",
    },
    "filters": {
        "rtl/flg_line_tag_filter.sv": "figure_snoop_filter",
    },
    "top": {
        "rtl/flg_lsu.sv": "store_random",
    },
    "store": {
        "rtl/flg_sq.sv": "store_random",
        "rtl/flg_sq_alloc.sv": "store_random",
        "rtl/flg_sq_entries.sv": "store_random",
        "rtl/flg_sq_address.sv": "store_random",
        "rtl/flg_sq_data.sv": "store_random",
        "rtl/flg_sq_head.sv": "fence_drain_default",
        "rtl/flg_sta_pipe.sv": "store_faults",
        "rtl/flg_sb.sv": "store_backpressure",
        "rtl/flg_sb_data.sv": "store_backpressure",
        "rtl/flg_sb_drain.sv": "store_backpressure",
        "rtl/flg_sb_entries.sv": "store_backpressure",
        "rtl/flg_sb_getm.sv": "store_backpressure",
        "rtl/flg_sb_probe.sv": "store_backpressure",
        "rtl/flg_sb_read.sv": "store_backpressure",
        "rtl/flg_sb_uncached.sv": "store_backpressure",
        "rtl/flg_stlf.sv": "store_sizes",
        "rtl/flg_stlf_match.sv": "store_sizes",
    },
}


def candidate_lines(path):
    """Lines of logic that one operator can change."""
    result = []
    in_block_comment = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if in_block_comment:
                if "*/" in stripped:
                    in_block_comment = False
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|parameter|localparam|import|module|"
                        r"endmodule|typedef|assert|assume|cover|property|\$)", stripped):
                continue
            code = stripped.split("//")[0]
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    result.append((number, text.rstrip("\n")))
                    break
    return result


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None, None


def shuf(lines, count):
    """Draw count lines with shuf and a fixed random source."""
    source = os.path.join("/tmp", "flg_mutant_seed")
    with open(source, "wb") as handle:
        handle.write((SEED_TEXT * 4096).encode())
    proc = subprocess.run(
        ["shuf", "-n", str(count), "--random-source", source],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in proc.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def new_row(next_id, unit, path, number, kind, test):
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.readlines()[int(number) - 1].rstrip("\n")
    operator, new_text = mutate(text)
    return {"id": str(next_id), "unit": unit, "file": path, "line": number, "kind": kind,
            "operator": operator, "old": text, "new": new_text, "test": test}


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: table has {len(rows)} rows")


def draw(args):
    """Draw the same number of lines from every unit, half of them control lines."""
    if args.files:
        return draw_files(args)
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    units = args.units.split(",") if args.units else list(UNIT_FILES)
    per_unit = args.count // len(units)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for position, unit in enumerate(units):
        files = UNIT_FILES[unit]
        pools = {"control": [], "data": []}
        for path in sorted(files):
            if not os.path.exists(os.path.join(ROOT, path)):
                continue
            for number, text in candidate_lines(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_HINT.search(text.split("//")[0]) else "data"
                pools[kind].append(f"{path}\t{number}")
        control = (per_unit + 1) // 2 if position % 2 == 0 else per_unit // 2
        counts = {"control": control, "data": per_unit - control}
        print(f"draw: {unit}: {len(pools['control'])} control and {len(pools['data'])} data candidate lines")
        for kind in ("control", "data"):
            for key in shuf(sorted(pools[kind]), counts[kind]):
                path, number = key.split("\t")
                rows.append(new_row(next_id, unit, path, number, kind, files[path]))
                next_id += 1
    write_table(rows)


def draw_files(args):
    """Draw rows from each named file, half of them (rounded up) on control lines.

    Only lines whose text is unique in their file are drawn, so a row can follow its line when
    edits above it move it."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    owner = {path: unit for unit, files in UNIT_FILES.items() for path in files}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for path in args.files.split(","):
        if path not in owner:
            print(f"draw: {path} belongs to no unit of the generator")
            return 1
        with open(os.path.join(ROOT, path)) as handle:
            texts = [line.rstrip("\n") for line in handle]
        pools = {"control": [], "data": []}
        for number, text in candidate_lines(path):
            if (path, str(number)) in taken or texts.count(text) != 1:
                continue
            kind = "control" if CONTROL_HINT.search(text.split("//")[0]) else "data"
            pools[kind].append(f"{path}\t{number}")
        counts = {"control": (args.per_file + 1) // 2, "data": args.per_file // 2}
        # Take the rest from the other kind when a file has too few lines of one
        for kind, other in (("control", "data"), ("data", "control")):
            short = counts[kind] - len(pools[kind])
            if short > 0:
                counts[kind] -= short
                counts[other] += short
        print(f"draw: {path}: {len(pools['control'])} control and {len(pools['data'])} data candidate lines, "
              f"drawing {counts['control']} and {counts['data']}")
        for kind in ("control", "data"):
            for key in shuf(sorted(pools[kind]), counts[kind]):
                _, number = key.split("\t")
                unit = owner[path]
                rows.append(new_row(next_id, unit, path, number, kind, UNIT_FILES[unit][path]))
                next_id += 1
    write_table(rows)
    return 0


def default_jobs():
    """One row per core, because a row's Verilator run is single-threaded and the C++ objects it
    changes are few, and no more rows at once than 4 GB of memory each allows. Under a jobserver
    (make ci) every build and test of a row also waits for a free slot, so 3 GB a row is enough."""
    memory_gb = 0
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemTotal:"):
                memory_gb = int(line.split()[1]) // (1024 * 1024)
    per_row = 3 if "--jobserver-auth=fifo:" in os.environ.get("MAKEFLAGS", "") else 4
    return max(1, min(os.cpu_count() or 2, memory_gb // per_row))


def test_configs():
    """The build each top-level test runs on."""
    configs = {}
    for name in ("top_tests.txt", "mh_tests.txt"):
        with open(os.path.join(ROOT, "dv", "tests", "cases", name)) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if len(fields) >= 2:
                    configs[fields[0]] = fields[1]
    return configs


def locate(lines, row):
    """Index of the row's line (its recorded number, or the one line elsewhere with the same text) and
    how many lines carry the old text."""
    index = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    if index in matches:
        return index, len(matches)
    return (matches[0] if len(matches) == 1 else None), len(matches)


def gone_reason(row, count):
    if count == 0:
        return f"LINE GONE: the old text is no longer in {row['file']}"
    return f"LINE GONE: the old text is on {count} lines of {row['file']}, none of them line {row['line']}"


def mutated_lines(path, row):
    """The lines of path with the row applied and the applied line's index, or (None, reason) when the line is gone."""
    with open(path) as handle:
        lines = handle.readlines()
    index, count = locate(lines, row)
    if index is None:
        return None, gone_reason(row, count)
    lines[index] = row["new"] + "\n"
    return lines, index


def prepare_copy(work):
    """A fresh copy of rtl/ beside a link to dv/, built with the same relative paths as the original."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))


def run_row(row, only=None, jobs=2, warm=None):
    # Wait for the unmutated build whose objects this row reuses
    if warm is not None and not warm.result():
        return row, "no build (the unmutated configuration failed)", 0
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    prepare_copy(work)
    target = os.path.join(work, row["file"])
    # Follow a line that edits above it have moved, as long as its text is unique in the file
    lines, index = mutated_lines(target, row)
    if lines is None:
        return row, index, 0
    row = dict(row, line=str(index + 1))
    with open(target, "w") as handle:
        handle.writelines(lines)
    start = time.time()
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"),
               "--source-root", work, "--build-root", os.path.join(work, "build"),
               "--only", only or ("^" + row["test"] + "$"), "--mutant", "--jobs", str(jobs)]
    # Record the row's build and test as one job
    with open(os.path.join(work, "run.log"), "w+") as handle:
        code, cpu, _ = run_measured(command, handle, env=unaccounted_environment({**os.environ, JobSlots.CHILD_MARK: "0"}))
        handle.seek(0)
        output = handle.read()
    seconds = time.time() - start
    record_job("row", test_configs().get(row["test"], "-"), row["id"], cpu, seconds)
    built = re.search(r"^  \w+: built in (\d+ s.*)$", output, re.M)
    if built:
        row = dict(row, build=built.group(1))
    # Drop the mutant's build, which takes about 250 MB, and keep its test logs
    for config in glob.glob(os.path.join(work, "build", "*")):
        if os.path.basename(config) != "logs":
            shutil.rmtree(config, ignore_errors=True)
    if code == 3:
        return row, "no build", seconds
    if code == 4:
        return row, "wall-clock limit", seconds
    if code == 0:
        return row, "survived", seconds
    # A kill is a failed test, never a runner that stopped for another reason
    if code == 1 and re.search(r"^\[\s*\d+/\d+\] (FAIL|KNOWN)\s", output, re.M):
        return row, "killed", seconds
    return row, f"runner error (exit {code}, see {os.path.relpath(os.path.join(work, 'run.log'), ROOT)})", seconds


def read_known(path):
    """Lines of ID then text, as in the known survivors and the proof list."""
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    number, _, text = line.partition(" ")
                    known[number] = text.strip()
    return known


def warm_build(config, tests, jobs):
    """Build one unmutated configuration, whose C++ objects the mutant builds reuse."""
    proc = subprocess.run(
        [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--build-only",
         "--only", "^(" + "|".join(re.escape(test) for test in sorted(tests)) + ")$", "--jobs", str(jobs)],
        capture_output=True, text=True, env=dict(os.environ, **{JobSlots.CHILD_MARK: "0"}))
    for line in (proc.stdout + proc.stderr).splitlines():
        if line.startswith("  "):
            print(f"mutants: {line.strip()}", flush=True)
    if proc.returncode != 0:
        print(f"mutants: the unmutated {config} configuration does not build, so its rows cannot run", flush=True)
    return proc.returncode == 0


def warm_builds(selected, configs, jobs):
    """Start the unmutated builds of the rows' tests, one per configuration, and return their futures."""
    tests = {}
    for row in selected:
        tests.setdefault(configs[row["test"]], set()).add(row["test"])
    print(f"mutants: building the unmutated configurations {', '.join(sorted(tests))}", flush=True)
    pool = ThreadPoolExecutor(max_workers=len(tests))
    futures = {config: pool.submit(warm_build, config, names, jobs) for config, names in tests.items()}
    pool.shutdown(wait=False)
    return futures


def run_proof(number, arguments, slots, warm):
    """Rerun a listed survivor's equivalence proof in a free slot; return its outcome line and whether it proved.

    The proof waits for the unmutated builds, so that those long builds get the first slots."""
    concurrent.futures.wait(list(warm.values()))
    command = [sys.executable, os.path.abspath(__file__), *arguments.split()]
    # Keep an eqy proof to the one slot it holds
    if command[2] == "equiv":
        command += ["--jobs", "1"]
    log = os.path.join(ROOT, "build", "mutants", f"proof_{number}.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    token = slots.acquire()
    start = time.time()
    try:
        with open(log, "w+") as handle:
            code, cpu, _ = run_measured(command, handle, cwd=ROOT)
            handle.seek(0)
            output = handle.read()
    finally:
        slots.release(token)
    record_job("proof", "mutant proof", f"row {number}", cpu, time.time() - start)
    lines = [line for line in output.splitlines() if line.strip()]
    return number, code == 0, lines[-1] if lines else "no output"


def run(args):
    slots = JobSlots(2)
    try:
        return run_rows(args, slots)
    finally:
        slots.close()


def run_rows(args, slots):
    started = time.time()
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    units = set()
    if os.path.exists(CI_UNITS):
        with open(CI_UNITS) as handle:
            units = {line.split("#")[0].strip() for line in handle} - {""}
    selected = [row for row in rows if row["unit"] in units]
    print(f"mutants: {len(selected)} of {len(rows)} rows belong to units in CI ({', '.join(sorted(units))})")
    # Leave out the rows that have not had a full run yet, unless every row is asked for
    pending = read_known(PENDING) if os.path.exists(PENDING) else {}
    if pending and not args.all:
        print(f"mutants: rows {', '.join(sorted(pending, key=int))} are not run, listed in "
              f"{os.path.relpath(PENDING, ROOT)} with their reason (make mutants-all runs them)")
        selected = [row for row in selected if row["id"] not in pending]
    if args.ids:
        chosen = set(args.ids.split(","))
        selected = [row for row in selected if row["id"] in chosen]
        print(f"mutants: running only rows {', '.join(row['id'] for row in selected)}")
        if not selected:
            print("mutants: none of the chosen rows belongs to a unit in CI")
            return 1
    if not selected:
        print("mutants: no unit is in CI yet")
        return 0
    configs = test_configs()
    unknown = sorted({row["test"] for row in selected if row["test"] not in configs})
    if unknown:
        print(f"mutants: FAILED, rows name tests that no test list holds: {', '.join(unknown)}")
        return 1
    known = read_known(KNOWN_SURVIVORS)
    proofs = read_known(PROOFS)
    # Start each row as soon as the unmutated build of its configuration is done
    warm = warm_builds(selected, configs, args.jobs)

    # Start the rows of the multi-hart tops first, whose -O1 builds and litmus runs take longest, so that
    # none is left at the end
    order = {"harts4": 0, "harts2": 1}
    selected.sort(key=lambda row: (order.get(configs.get(row["test"]), 2), int(row["id"])))
    # Rerun the equivalence proof of every listed survivor that has one, beside the rows
    chosen = [number for number in known if any(row["id"] == number for row in selected)]
    partial = {number for number, text in proofs.items() if text.startswith("partial ")}
    proof_pool = ThreadPoolExecutor(max_workers=2)
    proof_runs = [proof_pool.submit(run_proof, number, proofs[number].removeprefix("partial "), slots, warm)
                  for number in chosen if number in proofs]

    killed = survived = listed = 0
    listed_ids = []
    gone = []
    other = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = [pool.submit(run_row, row, warm=warm[configs[row["test"]]]) for row in selected]
        for future in as_completed(rows):
            row, outcome, seconds = future.result()
            if outcome == "survived" and row["id"] in known:
                outcome = "survived (known)"
            build = f", built in {row['build']}" if "build" in row else ""
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']:<16} {row['test']:<24} {outcome} ({seconds:.0f} s{build})", flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome == "survived":
                survived += 1
            elif outcome == "survived (known)":
                listed += 1
                listed_ids.append(row["id"])
            elif outcome.startswith("LINE GONE"):
                gone.append(row["id"])
            else:
                other.append(row["id"])

    # Collect the proofs
    unproved = []
    for future in proof_runs:
        number, proved, line = future.result()
        print(f"mutants: proof of row {number}{' (partial)' if number in partial else ''}: {line}", flush=True)
        if not proved:
            unproved.append(number)
    proof_pool.shutdown()
    waived = [number for number in listed_ids if number not in proofs or number in unproved or number in partial]
    if listed:
        print(f"mutants: {listed} known survivors, listed with their reasons in {os.path.relpath(KNOWN_SURVIVORS, ROOT)}:")
        for number in sorted(listed_ids, key=int):
            print(f"  {number}: {known[number]}")
    print(f"mutants: {killed} killed, {survived} survived, {listed} known survivors "
          f"({len(listed_ids) - len(waived)} proved equivalent in this run, {len(waived)} waived), "
          f"{len(gone) + len(other)} not run, in {(time.time() - started) / 60:.1f} minutes")
    if gone:
        print(f"mutants: FAILED, rows {', '.join(gone)} name old text that is no longer on one line of their "
              f"file: follow each line to its new text or remove the row (see the table's rules)")
    if other:
        print(f"mutants: FAILED, rows {', '.join(other)} did not build or hit the wall-clock limit, which is no kill")
    if unproved:
        print(f"mutants: FAILED, the proofs of rows {', '.join(unproved)} did not pass")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: FAILED, {len(waived)} waived survivors ({', '.join(waived)}), "
              f"the limit is {MAX_WAIVED}")
    ok = survived == 0 and not gone and not other and not unproved and len(waived) <= MAX_WAIVED
    return 0 if ok else 1


def probe(args):
    """Run chosen rows against the top-level tests (all, or those matching --tests) and list those that fail."""
    rows = [row for row in read_table() if row["id"] in args.ids.split(",")]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, _ in pool.map(lambda row: run_row(row, args.tests), rows):
            log = os.path.join(ROOT, "build", "mutants", row["id"], "run.log")
            failing = []
            if os.path.exists(log):
                with open(log) as handle:
                    for line in handle:
                        match = re.match(r"\[\s*\d+/\d+\] (FAIL|KNOWN)\s+(\S+)", line)
                        if match:
                            failing.append(match.group(2))
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {outcome}: "
                  f"{', '.join(failing) if failing else 'no test fails'}", flush=True)
    return 0


def equiv(args):
    """Prove a row equivalent to the original module with eqy."""
    row = next(row for row in read_table() if row["id"] == args.id)
    work = os.path.join(ROOT, "build", "mutants", "equiv", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    mutated = os.path.join(work, os.path.basename(row["file"]))
    lines, index = mutated_lines(os.path.join(ROOT, row["file"]), row)
    if lines is None:
        print(f"equiv: row {row['id']}: {index}")
        return 1
    with open(mutated, "w") as handle:
        handle.writelines(lines)
    extra = " ".join(os.path.join(ROOT, path) for path in args.extra)
    package = os.path.join(ROOT, "rtl", "flg_pkg.sv")
    original = os.path.join(ROOT, row["file"])
    config = os.path.join(work, "proof.eqy")
    # An out-of-range read is X in the language and free in the solver, so --undef-zero gives it
    # the value that the language's X has in a condition: false
    prep = f"prep -top {args.top}\n" + ("setundef -zero\n" if args.undef_zero else "")
    # Try Yosys's SAT induction on each partition first, which decides the small partitions in
    # seconds, and hand a partition that it leaves open to SymbiYosys
    with open(config, "w") as handle:
        handle.write(f"[gold]\nread_slang --top {args.top} {package} {extra} {original}\n{prep}\n"
                     f"[gate]\nread_slang --top {args.top} {package} {extra} {mutated}\n{prep}\n"
                     "[strategy sat]\nuse sat\ndepth 2\n\n"
                     "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    print(f"equiv: row {row['id']} ({row['file']}:{row['line']}) against {args.top}", flush=True)
    proc = subprocess.run(["eqy", "-j", str(args.jobs), "-d", os.path.join(work, "run"), config],
                          capture_output=True, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(proc.stdout + proc.stderr)
    proved = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
    print(f"equiv: row {row['id']} {'proved equivalent' if proved else 'NOT proved'}")
    return 0 if proved else 1


def write_gate(work, path, row):
    """Write a copy of the file with the row applied and its module renamed to <module>_gate."""
    lines, index = mutated_lines(os.path.join(ROOT, path), row)
    if lines is None:
        print(f"prove: row {row['id']}: {index}")
        return None
    module = os.path.splitext(os.path.basename(path))[0]
    text = re.sub(rf"^module {module}\b", f"module {module}_gate", "".join(lines), count=1, flags=re.M)
    with open(os.path.join(work, f"{module}_gate.sv"), "w") as handle:
        handle.write(text)
    return index


def prove(args):
    """Prove a row equivalent with its SymbiYosys miter, or show that the miter catches another row."""
    rows = {row["id"]: row for row in read_table()}
    row = rows[args.id]
    applied = rows[args.control] if args.control else row
    if applied["file"] != row["file"]:
        print(f"prove: row {applied['id']} changes {applied['file']}, not {row['file']}")
        return 1
    work = os.path.join(ROOT, "build", "mutants", "prove", row["id"])
    os.makedirs(work, exist_ok=True)

    # The miter reads the gate copy from the row's own folder
    index = write_gate(work, row["file"], applied)
    if index is None:
        return 1
    run_dir = os.path.join(work, "control" if args.control else "proof")
    print(f"prove: row {row['id']} ({applied['file']}:{index + 1}) with "
          f"{os.path.relpath(os.path.abspath(args.proof), ROOT)}"
          + (f", gate carries row {applied['id']} as a control" if args.control else ""), flush=True)

    # The proof's file list is relative to its own folder
    # A proof with tasks (a prove and a cover task) passes only when every task passes
    proof = os.path.abspath(args.proof)
    with open(proof) as handle:
        has_tasks = "[tasks]" in handle.read()
    command = ["sby", "-f", "--prefix" if has_tasks else "-d", run_dir, os.path.basename(proof)]
    proc = subprocess.run(command, cwd=os.path.dirname(proof), capture_output=True, text=True)
    with open(os.path.join(work, "control.log" if args.control else "sby.log"), "w") as handle:
        handle.write(proc.stdout + proc.stderr)
    outcomes = re.findall(r"DONE \((\w+)", proc.stdout)
    passed = proc.returncode == 0 and len(outcomes) > 0 and all(outcome == "PASS" for outcome in outcomes)
    failed = "FAIL" in outcomes
    if args.control:
        write_gate(work, row["file"], row)
        print(f"prove: control row {applied['id']} {'caught' if failed else 'NOT caught'} by the miter")
        return 0 if failed else 1
    print(f"prove: row {row['id']} {'proved equivalent' if passed else 'NOT proved'}")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", help="comma-separated units to draw from (default: every unit)")
    draw_parser.add_argument("--files", help="comma-separated files to draw --per-file rows from each")
    draw_parser.add_argument("--per-file", type=int, default=2)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=default_jobs(),
                            help="rows built and run at once (default: one per core, at most one per 4 GB of memory, 3 GB under a jobserver)")
    run_parser.add_argument("--all", action="store_true", help="also run the rows of pending_rows.txt")
    run_parser.add_argument("--ids", help="comma-separated rows to run (default: every row in CI)")
    probe_parser = sub.add_parser("probe")
    probe_parser.add_argument("--ids", required=True)
    probe_parser.add_argument("--jobs", type=int, default=3)
    probe_parser.add_argument("--tests", default=".", help="regular expression of the tests to run")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--id", required=True)
    equiv_parser.add_argument("--top", required=True)
    equiv_parser.add_argument("--extra", nargs="*", default=[])
    equiv_parser.add_argument("--jobs", type=int, default=2)
    equiv_parser.add_argument("--undef-zero", action="store_true",
                              help="set undefined bits to zero in both designs after prep")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--id", required=True)
    prove_parser.add_argument("--proof", required=True, help="the row's .sby under dv/mutants/proofs/")
    prove_parser.add_argument("--control", help="apply this row of the same file instead; the miter must fail")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "equiv":
        return equiv(args)
    if args.command == "probe":
        return probe(args)
    if args.command == "draw":
        return draw(args) or 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

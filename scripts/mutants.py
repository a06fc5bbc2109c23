#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: pick lines with shuf (fixed random source), apply the first operator of
the fixed list that fits each line, and append the rows to the table.
run: apply each row of the units listed for CI to a copy of rtl/ and run the
row's test against it; the row is killed when that test fails.
"""

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
CI_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.txt")
KNOWN_SURVIVORS = os.path.join(ROOT, "dv", "mutants", "known_survivors.txt")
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
        "rtl/flg_lq_update.sv": "load_flush",
        "rtl/flg_lq_dependence.sv": "mdp_clear",
        "rtl/flg_lq_ordering.sv": "store_random",
        "rtl/flg_lq_head.sv": "program_atomics",
        "rtl/flg_lq_outcome.sv": "load_flush",
        "rtl/flg_lq_pick.sv": "load_flush",
        "rtl/flg_lq_search.sv": "store_random",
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
        "rtl/flg_dcache_tags.sv": "store_random",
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
    },
    "mdp": {
        "rtl/flg_mdp.sv": "mdp_clear",
    },
    "filters": {
        "rtl/flg_line_filter.sv": "figure_snoop_filter",
    },
    "store": {
        "rtl/flg_sq.sv": "store_random",
        "rtl/flg_sta_pipe.sv": "store_faults",
        "rtl/flg_sb.sv": "store_backpressure",
        "rtl/flg_stlf.sv": "store_sizes",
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


def draw(args):
    """Draw the same number of lines from every unit, half of them control lines."""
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
                with open(os.path.join(ROOT, path)) as handle:
                    text = handle.readlines()[int(number) - 1].rstrip("\n")
                operator, new_text = mutate(text)
                rows.append({
                    "id": str(next_id),
                    "unit": unit,
                    "file": path,
                    "line": number,
                    "kind": kind,
                    "operator": operator,
                    "old": text,
                    "new": new_text,
                    "test": files[path],
                })
                next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: table has {len(rows)} rows")


def expand_file_list(path):
    """Source paths of a file list, relative to the project root."""
    sources = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line.startswith("-f "):
                sources += expand_file_list(os.path.join(ROOT, line[3:].strip()))
            elif line and not line.startswith(("+", "-")):
                sources.append(line)
    return sources


def locate(lines, row):
    """Index of the row's line: its recorded number, or the one line elsewhere with the same text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].rstrip("\n") == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutated_lines(path, row):
    """The lines of path with the row applied and the applied line's index, or (None, None) when the line is gone."""
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return None, None
    lines[index] = row["new"] + "\n"
    return lines, index


def run_row(row, only=None):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    # Follow a line that edits above it have moved, as long as its text is unique in the file
    lines, index = mutated_lines(target, row)
    if index is None:
        return row, "line gone"
    row = dict(row, line=str(index + 1))
    with open(target, "w") as handle:
        handle.writelines(lines)
    file_list = os.path.join(work, "flg_lsu_sim.f")
    with open(file_list, "w") as handle:
        for source in expand_file_list(os.path.join(ROOT, "rtl", "flg_lsu_sim.f")):
            handle.write(os.path.join(work, source) + "\n")
    proc = subprocess.run(
        [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"),
         "--file-list", file_list, "--build-root", os.path.join(work, "build"),
         "--only", only or ("^" + row["test"] + "$"), "--mutant", "--jobs", "2"],
        capture_output=True,
        text=True,
    )
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(proc.stdout + proc.stderr)
    # Drop the mutant's build, which takes about 250 MB, and keep its test logs
    for config in glob.glob(os.path.join(work, "build", "*")):
        if os.path.basename(config) != "logs":
            shutil.rmtree(config, ignore_errors=True)
    if proc.returncode == 3:
        return row, "no build"
    if proc.returncode == 4:
        return row, "wall-clock limit"
    if proc.returncode == 0:
        return row, "survived"
    return row, "killed"


def run(args):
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
    known = {}
    if os.path.exists(KNOWN_SURVIVORS):
        with open(KNOWN_SURVIVORS) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    number, _, reason = line.partition(" ")
                    known[number] = reason.strip()
    killed = survived = listed = other = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(run_row, selected):
            if outcome == "survived" and row["id"] in known:
                outcome = "survived (known)"
            print(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']:<16} {row['test']:<20} {outcome}", flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome == "survived":
                survived += 1
            elif outcome == "survived (known)":
                listed += 1
            else:
                other += 1
    if listed:
        print(f"mutants: {listed} known survivors, listed with their reasons in {os.path.relpath(KNOWN_SURVIVORS, ROOT)}:")
        for number in sorted(known, key=int):
            print(f"  {number}: {known[number]}")
    print(f"mutants: {killed} killed, {survived} survived, {listed} known survivors, {other} not run")
    return 0 if survived == 0 and other == 0 else 1


def probe(args):
    """Run chosen rows against the whole top-level suite and list the tests that fail."""
    rows = [row for row in read_table() if row["id"] in args.ids.split(",")]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda row: run_row(row, "."), rows):
            log = os.path.join(ROOT, "build", "mutants", row["id"], "run.log")
            failing = []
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
    if index is None:
        print(f"equiv: row {row['id']}: line gone")
        return 1
    with open(mutated, "w") as handle:
        handle.writelines(lines)
    extra = " ".join(os.path.join(ROOT, path) for path in args.extra)
    package = os.path.join(ROOT, "rtl", "flg_pkg.sv")
    original = os.path.join(ROOT, row["file"])
    config = os.path.join(work, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(f"[gold]\nread_slang --top {args.top} {package} {extra} {original}\nprep -top {args.top}\n\n"
                     f"[gate]\nread_slang --top {args.top} {package} {extra} {mutated}\nprep -top {args.top}\n\n"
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
    if index is None:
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
        print(f"prove: row {applied['id']}: line gone")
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
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--ids", help="comma-separated rows to run (default: every row in CI)")
    probe_parser = sub.add_parser("probe")
    probe_parser.add_argument("--ids", required=True)
    probe_parser.add_argument("--jobs", type=int, default=4)
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--id", required=True)
    equiv_parser.add_argument("--top", required=True)
    equiv_parser.add_argument("--extra", nargs="*", default=[])
    equiv_parser.add_argument("--jobs", type=int, default=2)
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
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

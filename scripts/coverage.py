#!/usr/bin/env python3
"""Run the coverage tests, merge their Verilator coverage files and check the RTL's line,
branch and cover point figures against the targets."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import COVERAGE_DATA, JobSlots  # noqa: E402

BUILD = ROOT / "build" / "coverage"
DATA = COVERAGE_DATA
TEST_LIST = ROOT / "dv" / "coverage" / "tests.txt"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.txt"
KNOWN_MISSES = ROOT / "dv" / "coverage" / "known_misses.txt"
UNIT_AMO = ROOT / "dv" / "unit" / "amo" / "run.sh"
UNIT_AMO_SEEDS = ["unit_amo_seed_1", "unit_amo_seed_2"]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Every point of an if, else, else-if, ?: or case arm counts as a branch. Verilator marks the
# arms of an else-if chain as line points, so only plain blocks are left out.
BRANCH_TYPES = {"branch", "line"}


def measured_file(name):
    return name.startswith("rtl/") and not name.startswith(("rtl/checkers/", "rtl/macros/"))


def read_names(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def read_cover_points(path):
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, _, text = line.partition(" ")
        if not text.strip():
            sys.exit(f"{path}:{number}: cover point {name} has no description")
        points.append((name, text.strip()))
    return points


def read_exclusions(path):
    """Each line is FILE:START[-END] REASON or FILE:/REGEX/ REASON."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.match(r"^(\S+?):(?:(\d+)(?:-(\d+))?|/(.+?)/)\s+(.*)$", line.strip())
        if not match or not match.group(5).strip():
            sys.exit(f"{path}:{number}: expected 'FILE:START[-END] reason' or 'FILE:/REGEX/ reason'")
        name, start, end, pattern, reason = match.groups()
        if not (ROOT / name).exists():
            sys.exit(f"{path}:{number}: {name} does not exist")
        rule = {"number": number, "file": name, "reason": reason.strip(), "lines": set(), "points": 0}
        if pattern:
            regex = re.compile(pattern)
            text = (ROOT / name).read_text().splitlines()
            rule["lines"] = {index + 1 for index, source in enumerate(text) if regex.search(source)}
        else:
            rule["lines"] = set(range(int(start), int(end or start) + 1))
        rules.append(rule)
    return rules


def parse_database(path):
    """Return the points of a Verilator coverage file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            sys.exit(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def parse_info(path):
    """Return {file: {line: count}} from an lcov file."""
    lines = defaultdict(dict)
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            lines[current][int(number)] = int(count)
        elif line == "end_of_record":
            current = None
    return lines


def run(command, env=None):
    print("coverage: running " + " ".join(str(part) for part in command), flush=True)
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def run_unit_bench(slots, env):
    """Run the atomics unit bench in a free slot and return its exit status."""
    print(f"coverage: running bash {UNIT_AMO.relative_to(ROOT)}", flush=True)
    token = slots.acquire()
    try:
        return subprocess.run(["bash", str(UNIT_AMO)], cwd=ROOT, env=env).returncode
    finally:
        slots.release(token)


def check_test_log(path, tests):
    """Return the failures of a make test log for the coverage tests and the atomics unit bench.

    A test listed as a known failure counts as it does in the test run itself."""
    if not path.exists():
        return [f"{path} is missing"]
    text = path.read_text(errors="replace")
    failures = []
    for name in tests:
        if not re.search(rf"^(\[\S+\] )?\[\s*\d+/\d+\] (PASS|KNOWN)\s+{re.escape(name)} \(", text, re.M):
            failures.append(f"{name} did not pass in {path.name}")
    suite = re.search(r"^(?:\[\S+\] )?unit suite unit_amo:\n((?:(?:\[\S+\] )?  .*\n)*)", text, re.M)
    if not suite or not re.search(rf"^(?:\[\S+\] )?  {len(UNIT_AMO_SEEDS)} passed, 0 failed$", suite.group(1), re.M):
        failures.append(f"the atomics unit bench did not pass in {path.name}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4, help="tests run in parallel")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and check the coverage files of the last run without running tests")
    parser.add_argument("--test-log", type=Path,
                        help="take the coverage files that the make test run of this log wrote, after checking "
                             "that the log shows every coverage test and the atomics unit bench passing")
    args = parser.parse_args()

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: {tool} is not on PATH")
            return 1
    for path in (TEST_LIST, EXCLUSIONS, COVER_POINTS):
        if not path.exists():
            print(f"coverage: {path.relative_to(ROOT)} is missing")
            return 1
    tests = read_names(TEST_LIST)
    cover_points = read_cover_points(COVER_POINTS)
    rules = read_exclusions(EXCLUSIONS)
    failures = []

    # Take the coverage files of a make test run, which ran every coverage test on the same builds
    if args.test_log:
        print(f"coverage: reading the tests' results from {args.test_log}", flush=True)
        failures += check_test_log(args.test_log, tests)

    # Run the atomics unit bench beside the tests, both with coverage
    if not args.report_only and not args.test_log:
        shutil.rmtree(DATA, ignore_errors=True)
        DATA.mkdir(parents=True)
        slots = JobSlots(1)
        try:
            env = slots.child_environment(dict(os.environ, FLG_COVERAGE_DIR=str(DATA)))
            with ThreadPoolExecutor(max_workers=1) as pool:
                unit = pool.submit(run_unit_bench, slots, env)
                if run([sys.executable, "dv/run_tests.py", "--coverage", "--jobs", str(max(1, args.jobs - 1)),
                        "--timeout", str(args.timeout)], env=slots.child_environment()) != 0:
                    failures.append("a coverage test failed")
                if unit.result() != 0:
                    failures.append("the atomics unit bench failed")
        finally:
            slots.close()

    # Merge every file that the run must have written
    expected = [DATA / f"{name}.dat" for name in tests + UNIT_AMO_SEEDS]
    missing = [path.name for path in expected if not path.exists()]
    if missing:
        failures.append(f"no coverage file from {', '.join(missing)}")
    present = [str(path) for path in expected if path.exists()]
    if not present:
        print("coverage: no coverage files")
        return 1
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    print(f"coverage: merging {len(present)} coverage files", flush=True)
    for option, target in (("--write", merged), ("--write-info", info)):
        result = subprocess.run(["verilator_coverage", option, str(target), *present], cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0 or not target.exists():
            print(result.stdout + result.stderr)
            print(f"coverage: verilator_coverage {option} failed")
            return 1

    # Gather lines from the lcov file and branch arms and cover points from the merged file
    line_counts = {name: counts for name, counts in parse_info(info).items() if measured_file(name)}
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    for fields, count in parse_database(merged):
        name = fields.get("f", "")
        if fields.get("t") == "user":
            covers[fields.get("o", "")] += count
        elif measured_file(name) and fields.get("t") in BRANCH_TYPES and fields.get("o") != "block":
            key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[name][key] += count
    if not line_counts:
        print("coverage: no RTL lines in the merged file")
        return 1

    # Remove the excluded lines and arms
    for rule in rules:
        for number in rule["lines"]:
            if number in line_counts.get(rule["file"], {}):
                del line_counts[rule["file"]][number]
                rule["points"] += 1
        for key in [key for key in branches.get(rule["file"], {}) if key[0] in rule["lines"]]:
            del branches[rule["file"]][key]
            rule["points"] += 1
        if rule["points"] == 0:
            failures.append(f"exclusion on line {rule['number']} of {EXCLUSIONS.name} matches nothing")

    # Print the figures of every RTL file, the files that miss most first
    rows = []
    for name in sorted(set(line_counts) | set(branches)):
        lines = line_counts.get(name, {})
        arms = branches.get(name, {})
        rows.append((name, sum(1 for count in lines.values() if count), len(lines),
                     sum(1 for count in arms.values() if count), len(arms)))
    rows.sort(key=lambda row: -((row[2] - row[1]) + (row[4] - row[3])))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    for name, lines_hit, lines_total, arms_hit, arms_total in rows:
        print(f"{name:32} {lines_hit:5}/{lines_total:5} {percent(lines_hit, lines_total):5.1f}% "
              f"{arms_hit:5}/{arms_total:5} {percent(arms_hit, arms_total):5.1f}%")
    lines_hit = sum(row[1] for row in rows)
    lines_total = sum(row[2] for row in rows)
    arms_hit = sum(row[3] for row in rows)
    arms_total = sum(row[4] for row in rows)
    line_figure = percent(lines_hit, lines_total)
    branch_figure = percent(arms_hit, arms_total)
    excluded = sum(rule["points"] for rule in rules)
    print(f"excluded: {excluded} lines and arms by {len(rules)} rules of {EXCLUSIONS.relative_to(ROOT)}")
    print(f"line coverage: {lines_hit}/{lines_total} = {line_figure:.1f}% (target {LINE_TARGET:.0f}%)")
    print(f"branch coverage: {arms_hit}/{arms_total} = {branch_figure:.1f}% (target {BRANCH_TARGET:.0f}%)")
    if line_figure < LINE_TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is under {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is under {BRANCH_TARGET:.0f}%")

    # Write the missed lines and arms for the reader
    with open(BUILD / "missed.txt", "w") as output:
        for name, lines, arms in ((name, line_counts.get(name, {}), branches.get(name, {})) for name, *_ in rows):
            missed_lines = sorted(number for number, count in lines.items() if not count)
            missed_arms = sorted(f"{line}:{comment}" for (line, _, comment), count in arms.items() if not count)
            if missed_lines or missed_arms:
                output.write(f"{name}\n  lines {' '.join(map(str, missed_lines))}\n")
                output.write(f"  arms {' '.join(missed_arms)}\n")
    print(f"missed lines and arms: {(BUILD / 'missed.txt').relative_to(ROOT)}, lcov file: "
          f"{info.relative_to(ROOT)}")

    # Check the test plan's cover points; a listed miss is reported but does not fail the run
    known_misses = dict(read_cover_points(KNOWN_MISSES)) if KNOWN_MISSES.exists() else {}
    for name in known_misses:
        if name not in {point for point, _ in cover_points}:
            failures.append(f"{KNOWN_MISSES.name} names {name}, which is not a cover point")
    print("cover points:")
    for name, text in cover_points:
        if name not in covers:
            state = "ABSENT"
            failures.append(f"cover point {name} is not in the coverage database")
        elif covers[name] == 0 and name in known_misses:
            state = "KNOWN"
            print(f"  {name} is a listed miss: {known_misses[name]}")
        elif covers[name] == 0:
            state = "MISSED"
            failures.append(f"cover point {name} was never hit")
        else:
            state = f"{covers[name]}"
            if name in known_misses:
                print(f"  {name} is listed in {KNOWN_MISSES.name} but was hit; take it off the list")
        print(f"  {name:28} {state:>8}  {text}")
    unlisted = sorted(set(covers) - {name for name, _ in cover_points})
    if unlisted:
        print(f"  cover points not in {COVER_POINTS.name}: " +
              ", ".join(f"{name} ({covers[name]})" for name in unlisted))

    if failures:
        print("coverage: FAILED")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

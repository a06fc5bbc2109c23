#!/usr/bin/env python3
"""Print the wall and CPU time of a make ci run, by target and by job."""

import os
import sys
import time
from collections import defaultdict
from pathlib import Path

WALL_AIM_MINUTES = 30
CPU_AIM_MINUTES = 200


def read_time(path):
    """Wall, user and system seconds from the last line of a /usr/bin/time -f "%e %U %S" file."""
    lines = path.read_text().split("\n") if path.exists() else []
    fields = [line.split() for line in lines if line.strip()]
    if not fields or len(fields[-1]) != 3:
        raise ValueError(f"{path} has no time line")
    wall, user, system = (float(field) for field in fields[-1])
    return wall, user + system


def read_ledger(path):
    """Jobs of the ledger as (target, kind, group, name, cpu, wall)."""
    jobs = []
    if not path.exists():
        return jobs
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) != 6:
            raise ValueError(f"{path}:{number}: unparsed line")
        jobs.append((*fields[:4], float(fields[4]), float(fields[5])))
    return jobs


def row_name(kind, group, name):
    if kind == "build":
        return f"build {group}" + (" with coverage" if name == "coverage" else "")
    if kind == "test":
        return f"tests on {group}"
    if kind == "suite":
        return f"unit suite {name}"
    if kind == "row":
        return f"mutant rows on {group}"
    if kind == "proof":
        return f"{group} {name}"
    return f"{kind} {name}"


def minutes(seconds):
    return f"{seconds / 60:.1f}"


def main():
    folder = Path(sys.argv[1])
    targets = sys.argv[2:]
    try:
        total_wall, total_cpu = read_time(folder / "total.cpu")
        per_target = {target: read_time(folder / f"{target}.cpu") for target in targets}
        jobs = read_ledger(folder / "jobs.tsv")
    except ValueError as error:
        print(f"ci: {error}, so the run's CPU time is not known")
        return 1

    # Sum the jobs of each target by build, test group, suite, mutant build and proof
    rows = defaultdict(lambda: [0, 0.0, 0.0])
    recorded = defaultdict(float)
    for target, kind, group, name, cpu, wall in jobs:
        row = rows[(target, row_name(kind, group, name))]
        row[0] += 1
        row[1] += cpu
        row[2] += wall
        recorded[target] += cpu
    for target in targets:
        rest = per_target[target][1] - recorded[target]
        if rest > 0:
            rows[(target, "rest of the target" if recorded[target] else "whole target")] = [1, rest, 0.0]

    print("ci: CPU time by job, largest first")
    print(f"  {'target':9} {'job':44} {'jobs':>5} {'CPU min':>8} {'share':>6}")
    for (target, name), (count, cpu, _) in sorted(rows.items(), key=lambda item: -item[1][1]):
        print(f"  {target:9} {name:44} {count:5} {minutes(cpu):>8} {100 * cpu / max(total_cpu, 1):5.1f}%")
    print("ci: time by target")
    for target in targets:
        wall, cpu = per_target[target]
        print(f"  {target:9} {minutes(wall):>6} min wall {minutes(cpu):>7} CPU min")

    # Count the setup of .ci/run too, when it passed its start time and CPU time
    start = float(os.environ.get("CI_START") or (folder / "start").read_text().strip())
    setup_cpu = float(os.environ.get("CI_SETUP_CPU") or 0)
    wall = time.time() - start
    cpu = total_cpu + setup_cpu
    print(f"ci: wall time {int(wall // 60)} min {int(wall % 60)} s"
          f"{' from the start of .ci/run' if os.environ.get('CI_START') else ''}"
          f" ({'within' if wall <= WALL_AIM_MINUTES * 60 else 'over'} the aim of {WALL_AIM_MINUTES} min on 8 cores)")
    print(f"ci: CPU time {minutes(cpu)} min, user and system summed over every job"
          f"{f', {minutes(setup_cpu)} min of it in the setup of .ci/run' if setup_cpu else ''}"
          f" ({'within' if cpu <= CPU_AIM_MINUTES * 60 else 'over'} the aim of {CPU_AIM_MINUTES} min)")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Layout table rows from make pnr logs

import argparse
import hashlib
import re
import sys
from pathlib import Path

HEADER = (
    "Unit",
    "Size",
    "Cells, synthesis / layout",
    "Core area, utilization",
    "Standard-cell area",
    "Macro area",
    "Setup WNS, TNS at WC",
    "Setup WNS, TNS at BC",
    "Hold WNS at WC, BC",
    "DRC",
    "Power at WC",
    "Peak memory",
    "Run time",
)

# Row names of scripts/pnr_report.py at its default corners (WC BC)
FIGURES = (
    "Netlist",
    "RTL commit",
    "Sign-off SDC",
    "Cells after synthesis",
    "Cells after layout",
    "Setup WNS at WC",
    "Setup TNS at WC",
    "Setup WNS at BC",
    "Setup TNS at BC",
    "Hold WNS at BC",
    "Hold TNS at BC",
    "Hold WNS at WC",
    "Hold TNS at WC",
    "Unconstrained endpoints",
    "Unclocked sinks",
    "Ports without a delay",
    "Ports timed on one side",
    "Timing loops",
    "Core area",
    "Utilization",
    "Standard-cell area",
    "Macro area",
    "Unrouted signal nets",
    "Signal pins not reached",
    "Macro pins not reached",
    "DRC violations after routing",
    "Total power at WC",
    "Run time",
    "Peak memory",
)

REPORT_START = "pnr report: reading "
REPORT_FAILED = "pnr report: FAILED, "
VERDICT = re.compile(r"pnr report: timing, routing and DRC (met|NOT met)")
REPORTS_PATH = re.compile(r".*/build/pnr/([^/]+)/reports/asap7/([^/]+)/([^/]+)/?$")
SDC_STATE = r"(\S+) \(([0-9a-f]{12})\), (the one the flow read|not the one the flow read|the flow's own copy is missing)"
ELAPSED = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)$")
PEAK = re.compile(r"Maximum resident set size \(kbytes\): (\d+)$")

# Short names of the size parameters of the smallest builds
PARAMETER_NAMES = {"LQ_ENTRIES": "LQ", "SQ_ENTRIES": "SQ", "MSHR_COUNT": "MSHR", "L1_WAYS": "L1 ways"}


class LogError(Exception):
    pass


def grouped(text):
    """Return a decimal number with thousands separators, keeping its digits."""
    match = re.fullmatch(r"(-?)(\d+)(\.\d+)?", text)
    if not match:
        raise LogError(f"cannot parse number '{text}'")
    sign, whole, fraction = match.groups()
    return f"{sign}{int(whole):,}{fraction or ''}"


def figure(rows, name, pattern):
    match = re.fullmatch(pattern, rows[name])
    if not match:
        raise LogError(f"cannot parse {name} '{rows[name]}'")
    return match.groups()


def slack(rows, name):
    (value,) = figure(rows, name, r"(-?\d+\.\d) ps")
    return f"{'' if value.startswith('-') else '+'}{grouped(value)} ps"


def negative_slack(rows, name):
    # Print a total as 0 only when it has no sign, because -0.0 is a rounded negative total
    (value,) = figure(rows, name, r"(-?\d+\.\d) ps")
    if not value.startswith("-") and float(value) == 0:
        return "0 ps"
    return f"{grouped(value)} ps"


def last_report(lines):
    """Return the rows, verdict and report folder of the last report in a log, and the line where it starts."""
    starts = [index for index, line in enumerate(lines) if line.startswith(REPORT_START)]
    if not starts:
        failed = [line for line in lines if line.startswith(("pnr: FAILED", REPORT_FAILED))]
        raise LogError("no report" + (f", the run ended with '{failed[-1]}'" if failed else ""))
    start = starts[-1]

    # Collect the name and value rows up to the verdict
    rows = {}
    end = None
    for index in range(start + 1, len(lines)):
        line = lines[index]
        if line.startswith(REPORT_FAILED):
            raise LogError(f"the last report failed: {line[len(REPORT_FAILED):]}")
        if VERDICT.fullmatch(line):
            end = index
            break
        row = re.fullmatch(r"(\S.*?\S) {2,}(\S.*)", line)
        if not row or line.startswith("pnr"):
            raise LogError(f"unparsed line in the report: '{line}'")
        name, value = row.groups()
        if name not in FIGURES:
            raise LogError(f"unknown figure '{name}' in the report")
        if name in rows:
            raise LogError(f"figure '{name}' appears twice in the report")
        rows[name] = value
    if end is None:
        raise LogError("the last report ends without a verdict")
    verdict = VERDICT.fullmatch(lines[end]).group(1)

    # Make prints its error line after a missed report, because the run exits with status 2
    for line in lines[end + 1:]:
        if not line or (verdict == "NOT met" and re.fullmatch(r"make: \*\*\* .*Error 2", line)):
            continue
        raise LogError(f"line after the last report: '{line}'")

    missing = [name for name in FIGURES if name not in rows]
    if missing:
        raise LogError("missing figures in the report: " + ", ".join(missing))
    return rows, verdict, lines[start][len(REPORT_START):].strip(), start


def expand(value, variables, depth=0):
    if depth > 16:
        raise LogError(f"cannot expand '{value}'")
    result = re.sub(r"\$\((\w+)\)", lambda m: expand(variables.get(m.group(1), ""), variables, depth + 1), value)
    if "$" in result:
        raise LogError(f"cannot expand '{value}'")
    return result


def evaluate(path, variables):
    """Apply the assignments of a make config to variables, following its ifeq and ifneq blocks."""
    if not path.is_file():
        raise LogError(f"no config {path}")
    stack = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        active = all(taken for taken, _ in stack)
        if not text or text.startswith("include "):
            continue

        # Track the conditional blocks
        condition = re.fullmatch(r"(ifeq|ifneq) *\( *\$\((\w+)\) *, *([^)]*?) *\)", text)
        if condition:
            kind, name, expected = condition.groups()
            equal = active and expand(variables.get(name, ""), variables) == expected
            stack.append([equal if kind == "ifeq" else active and not equal, active])
            continue
        if text == "else" and stack:
            taken, parent = stack[-1]
            stack[-1] = [parent and not taken, parent]
            continue
        if text == "endif" and stack:
            stack.pop()
            continue
        if text.split()[0] in ("ifeq", "ifneq", "ifdef", "ifndef", "else", "endif", "define"):
            raise LogError(f"{path}:{number}: cannot follow '{text}'")

        # Apply an assignment in an active block
        assignment = re.fullmatch(r"(?:export +)?(\w+) *(\?=|:=|\+=|=) *(.*)", text)
        if not assignment:
            raise LogError(f"{path}:{number}: cannot parse '{text}'")
        if not active:
            continue
        name, operator, value = assignment.groups()
        if operator == "?=" and name in variables:
            continue
        if operator == "+=" and name in variables:
            value = f"{variables[name]} {value}"
        variables[name] = value
    if stack:
        raise LogError(f"{path}: a conditional block has no endif")
    return variables


def config_settings(syn, unit, size):
    variables = evaluate(syn / f"{unit}.mk", {"UNIT_SIZE": size})
    return evaluate(syn / "unit.mk", variables)


def config_title(syn, unit):
    # Read the title the way config_title of syn/run_pnr.sh does
    lines = (syn / f"{unit}.mk").read_text().splitlines()
    title = re.sub(r"^# *", "", lines[0] if lines else "")
    if " layout on ASAP7" not in title:
        raise LogError(f"syn/{unit}.mk has no title line '# <title> layout on ASAP7'")
    return title.replace(" layout on ASAP7", "", 1)


def parent_config(syn, instance):
    parents = [
        path.stem
        for path in sorted(syn.glob("*.mk"))
        if re.search(rf"^export +UNIT_INSTANCE *= *{re.escape(instance)} *$", path.read_text(), re.MULTILINE)
    ]
    if len(parents) > 1:
        raise LogError(f"several configs name the instance {instance}: {', '.join(parents)}")
    return parents[0] if parents else None


def smallest_parameters(syn, config):
    """Return the parameters that a config sets for its smallest build, if any."""
    default = config_settings(syn, config, "").get("VERILOG_TOP_PARAMS")
    settings = config_settings(syn, config, "min")
    smallest = settings.get("VERILOG_TOP_PARAMS")
    if smallest is None or smallest == default:
        return None
    words = expand(smallest, settings).split()
    if len(words) % 2:
        raise LogError(f"cannot parse VERILOG_TOP_PARAMS '{smallest}' of syn/{config}.mk")
    return ", ".join(f"{PARAMETER_NAMES.get(name, name)} {value}" for name, value in zip(words[::2], words[1::2]))


def build_parameters(syn, unit, notes):
    """Return the smallest build's parameters from the config, or else from its unit's config."""
    parameters = smallest_parameters(syn, unit)
    if parameters:
        return parameters
    instance = config_settings(syn, unit, "").get("UNIT_PARENT")
    parent = parent_config(syn, instance) if instance else None
    parameters = smallest_parameters(syn, parent) if parent else None
    if parameters:
        notes.append(f"size of the smallest build from syn/{parent}.mk, the config of {instance}")
    else:
        notes.append(f"no config states the parameters of the smallest build of {unit}")
    return parameters


def size_cell(syn, unit, size, notes):
    settings = config_settings(syn, unit, size)
    parts = ["default"]
    if size == "min":
        parameters = build_parameters(syn, unit, notes)
        parts = [f"smallest build ({parameters})" if parameters else "smallest build"]
    utilization = expand(settings.get("CORE_UTILIZATION", ""), settings)
    if not utilization:
        raise LogError(f"no CORE_UTILIZATION in syn/{unit}.mk or syn/unit.mk")
    parts.append(f"{utilization}% utilization")
    if expand(settings.get("UNIT_DENSE_PINS", ""), settings) == "1":
        parts.append("dense pins")
    rows = expand(settings.get("MACRO_GRID_ROWS", ""), settings)
    columns = expand(settings.get("MACRO_GRID_COLUMNS", ""), settings)
    if rows and columns:
        parts.append(f"{int(rows) * int(columns)} macros in a grid of {rows} by {columns}")
    return ", ".join(parts), settings


def sdc_hash(path):
    # Hash the text as scripts/pnr_report.py does
    return hashlib.sha256(path.read_text().encode()).hexdigest()[:12]


def flow_run(lines, start):
    """Return run time and peak memory of the last flow run logged before a report, if any."""
    elapsed = peak = None
    for line in lines[:start]:
        if line.startswith("pnr: running the flow"):
            elapsed = peak = None
        match = ELAPSED.search(line)
        if match:
            elapsed = match.group(1)
        match = PEAK.search(line)
        if match:
            peak = int(match.group(1))
    if elapsed is None or peak is None:
        return None
    seconds = 0.0
    for part in elapsed.split(":"):
        seconds = seconds * 60 + float(part)
    return f"{int(seconds // 60)} min {int(seconds % 60)} s", f"{peak / 1048576:.1f} GB"


def table_row(log, syn, allow_missed):
    """Return the cells of one log's row, its verdict and the notes for stderr."""
    lines = [line.rstrip() for line in log.read_text(errors="replace").splitlines()]
    rows, verdict, reports, start = last_report(lines)
    notes = []
    if verdict != "met" and not allow_missed:
        raise LogError("the last report says timing, routing and DRC NOT met (--allow-missed prints it)")

    # Find the config from the report's folder and SDC
    folder = REPORTS_PATH.fullmatch(reports)
    if not folder:
        raise LogError(f"cannot find the config in the report folder {reports}")
    work, design, variant = folder.groups()
    timed, digest, flow_state = figure(rows, "Sign-off SDC", SDC_STATE)
    unit = Path(timed).stem
    if timed != f"syn/{unit}.sdc" or work not in (unit, f"{unit}_min"):
        raise LogError(f"report folder {reports} and SDC {timed} name different configs")
    size = "min" if work == f"{unit}_min" else ""
    cell, settings = size_cell(syn, unit, size, notes)
    if expand(settings.get("DESIGN_NICKNAME", ""), settings) != design:
        raise LogError(f"syn/{unit}.mk no longer has DESIGN_NICKNAME {design}")
    command = f"make pnr UNIT={unit}" + (" UNIT_SIZE=min" if size else "")
    if variant != "base":
        command += f" FLOW_VARIANT={variant}"

    # Refuse a child at the smallest build that the flow synthesized at its default parameters
    if size and settings.get("UNIT_PARENT") and "VERILOG_TOP_PARAMS" not in settings:
        if rows["Netlist"] == "synthesized by the flow":
            raise LogError(f"the flow synthesized {unit} at its default parameters, not at the smallest build")

    # Format the cells
    synth_cells, synth_macros = figure(rows, "Cells after synthesis", r"(\d+) \((\d+) macros\)")
    layout_cells, layout_macros = figure(rows, "Cells after layout", r"(\d+) \((\d+) macros\)")
    cells = f"{grouped(synth_cells)} / {grouped(layout_cells)}"
    if synth_macros == layout_macros != "0":
        cells += f" with {grouped(layout_macros)} macros"
    elif synth_macros != layout_macros:
        cells += f" with {grouped(synth_macros)} / {grouped(layout_macros)} macros"
    (core,) = figure(rows, "Core area", r"(\d+) um2")
    (utilization,) = figure(rows, "Utilization", r"(\d+\.\d)%")
    std_area, _ = figure(rows, "Standard-cell area", r"(\d+) um2 \((\d+) cells\)")
    macro_area, macros = figure(rows, "Macro area", r"(\d+) um2 \((\d+) macros\)")
    (drc,) = figure(rows, "DRC violations after routing", r"(\d+)")
    (power,) = figure(rows, "Total power at WC", r"(\d+\.\d\d) mW")
    (run_time,) = figure(rows, "Run time", r"(\d+ min \d+ s)")
    (peak,) = figure(rows, "Peak memory", r"(\d+\.\d GB)")
    cells_out = [
        f"{config_title(syn, unit)} (`{command}`)",
        cell,
        cells,
        f"{grouped(core)} um2, {utilization}%",
        f"{grouped(std_area)} um2",
        "none" if macros == "0" else f"{grouped(macro_area)} um2",
        f"{slack(rows, 'Setup WNS at WC')}, {negative_slack(rows, 'Setup TNS at WC')}",
        f"{slack(rows, 'Setup WNS at BC')}, {negative_slack(rows, 'Setup TNS at BC')}",
        f"{slack(rows, 'Hold WNS at WC')}, {slack(rows, 'Hold WNS at BC')}",
        grouped(drc),
        f"{grouped(power)} mW",
        peak,
        run_time,
    ]

    # Check the verdict against the printed figures
    if verdict == "met":
        for name in FIGURES:
            if " WNS " in name and float(rows[name].split()[0]) < 0:
                raise LogError(f"the report says met, but {name} is {rows[name]}")
            if " TNS " in name and float(rows[name].split()[0]) != 0:
                raise LogError(f"the report says met, but {name} is {rows[name]}")
        if drc != "0":
            raise LogError(f"the report says met, but it counts {drc} DRC violations")

    # Say which SDC was timed and which run the run time and peak memory describe
    present = syn / f"{unit}.sdc"
    if present.is_file():
        same = "the same as" if sdc_hash(present) == digest else "different from"
        notes.append(f"timed {timed} ({digest}), {same} the present {present} ({sdc_hash(present)})")
    else:
        notes.append(f"timed {timed} ({digest}), and {present} is missing")
    notes.append(f"the report says the timed SDC is {flow_state}")
    notes.append(f"netlist {rows['Netlist']}, RTL {rows['RTL commit']}")
    logged = flow_run(lines, start)
    if logged is None:
        notes.append("no flow run in this log, so run time and peak memory are those the report read for the layout run")
    elif logged != (run_time, peak):
        notes.append(f"the flow run in this log took {logged[0]} at {logged[1]}, but the report gives "
                     f"{run_time} at {peak}, so it read the time file of another layout run")
    reports_in_log = sum(line.startswith(REPORT_START) for line in lines)
    if reports_in_log > 1:
        notes.append(f"last of {reports_in_log} reports in the log")
    if verdict != "met":
        notes.append("the report says timing, routing and DRC NOT met")
    return cells_out, verdict, notes


def main():
    parser = argparse.ArgumentParser(description="Print the README's layout table rows from logs of syn/run_pnr.sh.")
    parser.add_argument("logs", type=Path, nargs="+", help="logs of syn/run_pnr.sh or make pnr")
    parser.add_argument("--syn", type=Path, default=Path("syn"), help="folder of the layout configs")
    parser.add_argument("--allow-missed", action="store_true", help="print rows of reports that are NOT met")
    args = parser.parse_args()

    # Read every log before printing, so that a failure leaves no partial table
    results = []
    failed = False
    for log in args.logs:
        print(f"layout_rows: reading {log}", file=sys.stderr)
        try:
            if not log.is_file():
                raise LogError("no such file")
            cells, verdict, notes = table_row(log, args.syn, args.allow_missed)
        except (LogError, OSError, ValueError) as error:
            print(f"layout_rows: FAILED, {log}: {error}", file=sys.stderr)
            failed = True
            continue
        for note in notes:
            print(f"layout_rows: {log}: {note}", file=sys.stderr)
        results.append((cells, verdict))
    if failed:
        return 1

    # Add the note column only when a missed row is printed
    missed = any(verdict != "met" for _, verdict in results)
    header = list(HEADER) + (["Note"] if missed else [])
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for cells, verdict in results:
        if missed:
            cells = cells + ["" if verdict == "met" else "NOT met"]
        print("| " + " | ".join(cells) + " |")
    return 0


if __name__ == "__main__":
    sys.exit(main())

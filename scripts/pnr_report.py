#!/usr/bin/env python3
"""Layout figures from the reports of a routed unit."""

import argparse
import hashlib
import json
import math
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def number(text):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"cannot parse number '{text}'") from None


def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


POWER_ROWS = ("Group", "Power", "Sequential", "Combinational", "Clock", "Macro", "Pad")
UNCHECKED = (
    "inputs_without_delay",
    "outputs_without_delay",
    "one_sided_ports",
    "unclocked_sinks",
    "unconstrained_endpoints",
    "timing_loops",
)

# OpenSTA gives an infinite slack when no path is timed at all
NO_PATH_SLACK_PS = 1e20


def parse_corners(text, corners):
    figures = {}
    power_corner = None
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue

        # Power tables follow their corner line
        if words[:2] == ["power", "corner"] and len(words) == 3:
            power_corner = words[2]
            continue
        if power_corner is not None:
            if words[0] == "Total" and len(words) >= 5:
                figures[(power_corner, "power_w")] = number(words[4])
            elif words[0] in POWER_ROWS or set(words[0]) == {"-"} or all(w.endswith("%") for w in words):
                pass
            else:
                raise ReportError(f"unparsed power line: {line}")
            continue

        # Slack, area and utilization lines
        if words[0] == "corner" and len(words) == 6:
            for name, value in ((words[2], words[3]), (words[4], words[5])):
                figures[(words[1], name)] = number(value)
                if abs(figures[(words[1], name)]) >= NO_PATH_SLACK_PS:
                    raise ReportError(f"no timed path at corner {words[1]} ({name} {value})")
        elif words[0] in ("core_area_um2", "utilization_pct") and len(words) == 2:
            figures[words[0]] = number(words[1])
        elif words[0] in UNCHECKED and len(words) == 2:
            figures[words[0]] = int(number(words[1]))
        elif words[0] in ("std_cell_area_um2", "macro_area_um2") and len(words) == 4:
            figures[words[0]] = number(words[1])
            figures[words[2]] = int(number(words[3]))
        elif words[0] in ("signal_nets", "signal_pins", "macro_pins") and len(words) == 4:
            figures[words[0]] = int(number(words[1]))
            figures[words[2]] = int(number(words[3]))
        else:
            raise ReportError(f"unparsed line: {line}")

    # Check that every figure is there
    needed = ["core_area_um2", "utilization_pct", "std_cell_area_um2", "macro_area_um2"]
    needed += ["signal_nets", "unrouted_nets", "signal_pins", "unreached_pins", "macro_pins", "unreached_macro_pins"]
    needed += list(UNCHECKED)
    for corner in corners:
        needed += [(corner, k) for k in ("setup_wns_ps", "setup_tns_ps", "hold_wns_ps", "hold_tns_ps", "power_w")]
    missing = [str(k) for k in needed if k not in figures]
    if missing:
        raise ReportError("missing figures in the corner report: " + ", ".join(missing))
    return figures


def drc_count(logs):
    metrics = json.loads(read(logs / "5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"no {key} in the route metrics")
    return int(metrics[key])


def run_time(path):
    """Return wall-clock seconds and peak memory in GB from a GNU time -v file."""
    text = read(path)
    elapsed = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not elapsed or not peak:
        raise ReportError(f"no elapsed time or peak memory in {path}")
    status = re.search(r"Exit status: (\d+)", text)
    if not status or status.group(1) != "0":
        raise ReportError(f"the flow run of {path} did not exit with status 0")
    seconds = 0.0
    for part in elapsed.group(1).split(":"):
        seconds = seconds * 60 + number(part)
    return seconds, int(peak.group(1)) / 1048576


def netlist_cells(path, design):
    """Return the standard cells and macros below the design in a hierarchical netlist."""
    modules = {}
    current = None
    for line in read(path).splitlines():
        header = re.match(r"module (\\?\S+?)\s*\(", line)
        if header:
            current = modules.setdefault(header.group(1).lstrip("\\"), [])
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        instance = re.match(r"\s+(\S+)\s+\S+\s*\($", line)
        if current is not None and instance:
            current.append(instance.group(1).lstrip("\\"))
    if design not in modules:
        raise ReportError(f"no module {design} in {path}")

    def count(module, depth=0):
        if depth > 64:
            raise ReportError(f"hierarchy of {path} is deeper than 64 levels")
        cells, macros = 0, 0
        for kind in modules[module]:
            if kind in modules:
                more = count(kind, depth + 1)
                cells, macros = cells + more[0], macros + more[1]
            elif kind.startswith("fakeram") or kind.startswith("fakeregfile"):
                macros += 1
            else:
                cells += 1
        return cells, macros

    return count(design)


def check_fresh(source, results, logs):
    """Fail when the routed result is older than the run that source.txt describes."""
    for path in (results / "6_final.odb", logs / "5_2_route.json"):
        if not path.is_file():
            raise ReportError(f"missing {path}")
        if path.stat().st_mtime < source.stat().st_mtime:
            raise ReportError(f"{path} is older than {source}, so it is not the result of that run")


def sdc_state(sdc, results):
    """Check that the report timed the given SDC and say whether the flow read the same one."""
    signoff = results / "6_signoff.sdc"
    timed = signoff.read_bytes() if signoff.is_file() else None
    if timed != read(sdc).encode():
        raise ReportError(f"the corner report did not time {sdc}")
    digest = hashlib.sha256(timed).hexdigest()[:12]
    flow = results / "1_2_yosys.sdc"
    if not flow.is_file():
        return f"{sdc} ({digest}), the flow's own copy is missing"
    same = flow.read_bytes() == timed
    return f"{sdc} ({digest}), " + ("the one the flow read" if same else "not the one the flow read")


def read_source(path):
    """Return the netlist and RTL commit noted by syn/run_pnr.sh."""
    source = {}
    for line in read(path).splitlines():
        key, _, value = line.partition(" ")
        source[key] = value
    if "netlist" not in source or not source.get("rtl"):
        raise ReportError(f"no netlist or RTL commit in {path}")
    return source


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="flow reports folder of the run")
    parser.add_argument("logs", type=Path, help="flow logs folder of the run")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--time", type=Path, required=True, help="GNU time -v output of the flow run")
    parser.add_argument("--source", type=Path, required=True, help="netlist source and RTL commit of the run")
    parser.add_argument("--netlist", type=Path, required=True, help="netlist that the flow placed")
    parser.add_argument("--design", required=True, help="top module of the layout")
    parser.add_argument("--results", type=Path, required=True, help="flow results folder of the run")
    parser.add_argument("--sdc", type=Path, required=True, help="SDC that the corner report timed")
    args = parser.parse_args()
    corners = args.corners.split()
    slow, fast = corners[0], corners[-1]

    try:
        print(f"pnr report: reading {args.reports}")
        figures = parse_corners(read(args.reports / "6_corners.rpt"), corners)
        drc = drc_count(args.logs)
        seconds, peak_gb = run_time(args.time)
        source = read_source(args.source)
        synth_cells, synth_macros = netlist_cells(args.netlist, args.design)
        check_fresh(args.source, args.results, args.logs)
        sdc = sdc_state(args.sdc, args.results)
    except (ReportError, json.JSONDecodeError) as error:
        print(f"pnr report: FAILED, {error}")
        return 1

    rows = [
        ("Netlist", source["netlist"]),
        ("RTL commit", source["rtl"]),
        ("Sign-off SDC", sdc),
        ("Cells after synthesis", f"{synth_cells} ({synth_macros} macros)"),
        ("Cells after layout", f"{figures['std_cells']} ({figures['macros']} macros)"),
    ]
    for corner in corners:
        rows.append((f"Setup WNS at {corner}", f"{figures[(corner, 'setup_wns_ps')]:.1f} ps"))
        rows.append((f"Setup TNS at {corner}", f"{figures[(corner, 'setup_tns_ps')]:.1f} ps"))
    for corner in (fast, slow):
        rows.append((f"Hold WNS at {corner}", f"{figures[(corner, 'hold_wns_ps')]:.1f} ps"))
        rows.append((f"Hold TNS at {corner}", f"{figures[(corner, 'hold_tns_ps')]:.1f} ps"))
    rows.append(("Unconstrained endpoints", str(figures["unconstrained_endpoints"])))
    rows.append(("Unclocked sinks", str(figures["unclocked_sinks"])))
    rows.append(("Ports without a delay", f"{figures['inputs_without_delay']} in, {figures['outputs_without_delay']} out"))
    rows.append(("Ports timed on one side", str(figures["one_sided_ports"])))
    rows.append(("Timing loops", str(figures["timing_loops"])))
    rows.append(("Core area", f"{figures['core_area_um2']:.0f} um2"))
    rows.append(("Utilization", f"{figures['utilization_pct']:.1f}%"))
    rows.append(("Standard-cell area", f"{figures['std_cell_area_um2']:.0f} um2 ({figures['std_cells']} cells)"))
    rows.append(("Macro area", f"{figures['macro_area_um2']:.0f} um2 ({figures['macros']} macros)"))
    rows.append(("Unrouted signal nets", f"{figures['unrouted_nets']} of {figures['signal_nets']}"))
    rows.append(("Signal pins not reached", f"{figures['unreached_pins']} of {figures['signal_pins']}"))
    rows.append(("Macro pins not reached", f"{figures['unreached_macro_pins']} of {figures['macro_pins']}"))
    rows.append(("DRC violations after routing", str(drc)))
    rows.append((f"Total power at {slow}", f"{figures[(slow, 'power_w')] * 1e3:.2f} mW"))
    rows.append(("Run time", f"{int(seconds // 60)} min {int(seconds % 60)} s"))
    rows.append(("Peak memory", f"{peak_gb:.1f} GB"))
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    # Judge the unrounded slacks, so that a violation too small to print still fails. A slack printed
    # as -0.0000 is a violation of under 0.00005 ps, so a negative sign fails it.
    met = (
        all(not negative(figures[(c, k)]) for c in corners for k in ("setup_wns_ps", "hold_wns_ps"))
        and all(figures[(c, k)] == 0 and not negative(figures[(c, k)])
                for c in corners for k in ("setup_tns_ps", "hold_tns_ps"))
        and drc == 0
        and figures["unrouted_nets"] == 0
        and figures["unreached_pins"] == 0
        and figures["unreached_macro_pins"] == 0
        and all(figures[name] == 0 for name in UNCHECKED)
    )
    print("pnr report: timing, routing and DRC " + ("met" if met else "NOT met"))
    return 0 if met else 2


if __name__ == "__main__":
    sys.exit(main())

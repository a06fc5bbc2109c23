#!/usr/bin/env python3
"""Area by unit instance from the Yosys statistics of a synthesis with its hierarchy kept."""

import argparse
import gzip
import os
import re
import sys
from pathlib import Path

METRICS = {
    "wires",
    "wire bits",
    "public wires",
    "public wire bits",
    "ports",
    "port bits",
    "memories",
    "memory bits",
    "processes",
    "cells",
    "submodules",
}


class ReportError(Exception):
    pass


def read_liberty(paths):
    """Return the area of every cell and the names of the sequential ones."""
    areas = {}
    sequential = set()
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            text = handle.read()
        cells = list(re.finditer(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", text, re.M))
        for index, match in enumerate(cells):
            end = cells[index + 1].start() if index + 1 < len(cells) else len(text)
            body = text[match.end() : end]
            area = re.search(r"^\s*area\s*:\s*([0-9.eE+-]+)", body, re.M)
            if area is None:
                raise ReportError(f"no area for cell {match.group(1)} in {path}")
            areas[match.group(1)] = float(area.group(1))
            if re.search(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(", body, re.M):
                sequential.add(match.group(1))
    return areas, sequential


def parse_stat(text):
    """Return the cell types of each module section and the totals of the top."""
    modules = {}
    current = None
    top_area = None
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        section = re.match(r"^=== (.+) ===$", stripped)
        if section:
            current = None if section.group(1) == "design hierarchy" else section.group(1)
            if current is not None:
                modules[current] = {}
            continue
        if not stripped or stripped.startswith("|") or stripped.startswith("+-"):
            continue
        if current is None:
            # Only the top total is read from the hierarchy section
            chip = re.match(r"^Chip area for top module '\\?(.+)': ([0-9.eE+-]+)$", stripped)
            if chip:
                top_area = (chip.group(1), float(chip.group(2)))
            continue
        if re.match(r"^Chip area for module '\\?(.+)': [0-9.eE+-]+$", stripped):
            continue
        if re.match(r"^of which used for sequential elements: ", stripped):
            continue
        if stripped.startswith("Area for cell type"):
            raise ReportError(f"line {number}: {stripped}")

        # Rows: count, area or '-', then a metric after one space or a cell type after three
        row = re.match(r"^\s*(\d+)\s+(-|[0-9.eE+-]+)( +)(\S.*)$", line)
        if row is None:
            raise ReportError(f"line {number}: unparsed: {line}")
        count, name = int(row.group(1)), row.group(4).strip()
        if len(row.group(3)) == 1 and name in METRICS:
            continue
        if len(row.group(3)) == 3 and " " not in name:
            modules[current][name] = modules[current].get(name, 0) + count
            continue
        raise ReportError(f"line {number}: unparsed: {line}")
    if top_area is None:
        raise ReportError("no chip area for the top module")
    return modules, top_area


def instances_of(rtl_top):
    """Return the unit instance names of the top module in RTL order."""
    text = Path(rtl_top).read_text()
    return re.findall(r"^\s*(?:\)|flg_\w+)\s+(u_\w+)\s*\(", text, re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", type=Path, help="synth_stat.txt of the flow")
    parser.add_argument("--rtl-top", default="rtl/flg_lsu.sv", help="RTL of the top, for its unit instances")
    parser.add_argument("--top", default="flg_lsu")
    parser.add_argument("--liberty", type=Path, nargs="+", help="Liberty files (default: the flow's slow corner)")
    parser.add_argument("--macros", type=Path, default=Path("syn/macros.txt"), help="list of macro cells")
    args = parser.parse_args()

    # Take the slow-corner RVT libraries of the platform and the macros by default
    macros = args.macros.read_text().split()
    if not args.liberty:
        flow_home = os.environ.get("FLOW_HOME")
        if not flow_home:
            print("area: FAILED, FLOW_HOME is not set and no Liberty files are given")
            return 1
        lib_dir = Path(flow_home) / "platforms/asap7/lib/NLDM"
        args.liberty = sorted(lib_dir.glob("asap7sc7p5t_*_RVT_SS_nldm_*.lib*"))
        args.liberty = [p for p in args.liberty if "FAKE" not in p.name]
        args.liberty += [lib_dir / f"{macro}.lib" for macro in macros]

    try:
        print(f"area: reading {len(args.liberty)} Liberty files")
        areas, sequential = read_liberty(args.liberty)
        print(f"area: reading {args.stat}")
        modules, (top_name, top_area) = parse_stat(args.stat.read_text())
        if args.top not in modules:
            raise ReportError(f"module {args.top} not in the report")

        def is_macro(cell):
            return cell in macros

        # Sum a module and everything below it
        totals = {}

        def total(module):
            if module in totals:
                return totals[module]
            sums = {"cells": 0, "flops": 0, "std_area": 0.0, "macros": 0, "macro_area": 0.0}
            for cell, count in modules[module].items():
                if cell in modules:
                    below = total(cell)
                    for key in sums:
                        sums[key] += count * below[key]
                elif cell in areas:
                    if is_macro(cell):
                        sums["macros"] += count
                        sums["macro_area"] += count * areas[cell]
                    else:
                        sums["cells"] += count
                        sums["std_area"] += count * areas[cell]
                        if cell in sequential:
                            sums["flops"] += count
                else:
                    raise ReportError(f"cell type {cell} of {module} is neither a module nor a Liberty cell")
            totals[module] = sums
            return sums

        # Match each unit instance of the RTL to its kept module
        units = instances_of(args.rtl_top)
        if not units:
            raise ReportError(f"no unit instances found in {args.rtl_top}")
        children = {cell: count for cell, count in modules[args.top].items() if cell in modules}
        rows = []
        prefix = (args.top.split("$", 1)[1] if "$" in args.top else args.top) + "."
        for unit in units:
            # An instance in a generate loop has one module per copy
            matches = [m for m in children if "$" in m and m.split("$", 1)[1].startswith(prefix) and m.endswith("." + unit)]
            if not matches or any(children[m] != 1 for m in matches):
                raise ReportError(f"unit {unit} has no module of its own in the report")
            for module in sorted(matches, key=lambda m: [int(n) if n.isdigit() else n for n in re.split(r"(\d+)", m)]):
                rows.append((module.split("$", 1)[1][len(prefix) :], module.split("$")[0], total(module)))
                del children[module]
        if children:
            raise ReportError(f"modules under {args.top} that are not unit instances: {sorted(children)}")
        local = {cell: count for cell, count in modules[args.top].items() if cell not in modules}
        modules["(top-level logic)"] = local
        rows.append(("(top level)", args.top, total("(top-level logic)")))
        block = total(args.top)
    except (ReportError, OSError, RecursionError) as error:
        print(f"area: FAILED, {error}")
        return 1

    # Check the sum against the report's own total
    summed = block["std_area"] + block["macro_area"]
    if top_name == args.top and abs(summed - top_area) > 1e-4 * max(top_area, 1.0):
        print(f"area: FAILED, summed area {summed:.3f} differs from the report's {top_area:.3f}")
        return 1

    header = ("Unit instance", "Module", "Std cells", "Flops", "Std-cell area um2", "Macros", "Macro area um2")
    lines = [header]
    for unit, module, sums in rows + [("Total", args.top, block)]:
        lines.append(
            (
                unit,
                module,
                f"{sums['cells']:,}",
                f"{sums['flops']:,}",
                f"{sums['std_area']:,.1f}",
                f"{sums['macros']:,}",
                f"{sums['macro_area']:,.1f}",
            )
        )
    widths = [max(len(line[column]) for line in lines) for column in range(len(header))]
    print("| " + " | ".join(h.ljust(w) for h, w in zip(header, widths)) + " |")
    print("|" + "|".join("-" * (w + 2) for w in widths) + "|")
    for line in lines[1:]:
        cells = [line[0].ljust(widths[0]), line[1].ljust(widths[1])]
        cells += [value.rjust(width) for value, width in zip(line[2:], widths[2:])]
        print("| " + " | ".join(cells) + " |")
    if top_name == args.top:
        print(f"area: {len(rows) - 1} units, totals match the report's chip area of {top_area:,.1f} um2")
    else:
        print(f"area: {len(rows) - 1} units of {args.top}, which is not the report's top")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Area by unit instance from the joined netlist of the block."""

import argparse
import gzip
import os
import re
import sys
from pathlib import Path

CELL_LINE = re.compile(r"^  (\\\S+|[A-Za-z_][\w$]*) +(\\\S+|[A-Za-z_][\w$]*) +\($")
MODULE_LINE = re.compile(r"^module (\\\S+ |[A-Za-z_][\w$]*)\s*\(")

# Netlist lines that hold no cell
SKIPPED = re.compile(r"^(\s*$|//|\s*\(\*.*\*\)$|  (input|output|inout|wire|reg|assign) |\s+[.,;)]|\s*endmodule)")

FILTERS = ("flg_line_tag_filter",)
COMPARATORS = ("flg_lq_line_match",)


class ReportError(Exception):
    pass


def plain(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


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


def read_netlist(path):
    """Return the cells of every module as name -> list of (type, instance)."""
    modules = {}
    current = None
    header = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        match = MODULE_LINE.match(line)
        if match:
            current = plain(match.group(1))
            modules[current] = []
            header = not line.rstrip().endswith(");")
            continue
        if header:
            header = not line.rstrip().endswith(");")
            continue
        if current is None:
            if line.strip() and not line.startswith("//"):
                raise ReportError(f"line {number}: unparsed outside a module: {line[:80]}")
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        cell = CELL_LINE.match(line)
        if cell:
            modules[current].append((plain(cell.group(1)), plain(cell.group(2))))
        elif not SKIPPED.match(line):
            raise ReportError(f"line {number}: unparsed: {line[:80]}")
    if not modules:
        raise ReportError(f"no modules in {path}")
    return modules


def base_name(module):
    """Return the RTL module name of a netlist module."""
    return module.split("$", 1)[0]


def rtl_instances(path):
    """Return the unit instance names of an RTL module in order."""
    return re.findall(r"^\s*(?:\)|flg_\w+)\s+(u_\w+)\s*\(", Path(path).read_text(), re.M)


def rtl_children(path):
    """Return instance -> module of the child instances of an RTL module."""
    children = {}
    module = None
    for line in Path(path).read_text().splitlines():
        start = re.match(r"^\s*(flg_\w+)\s*(#|\w)", line)
        if start:
            module = start.group(1)
        instance = re.match(r"^\s*(?:\)|flg_\w+)\s+(u_\w+)\s*\(", line)
        if instance and module:
            children[instance.group(1)] = module
    return children


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="joined netlist of make synth")
    parser.add_argument("--rtl-top", default="rtl/flg_lsu.sv", help="RTL of the top, for its unit instances")
    parser.add_argument("--top", default="flg_lsu")
    parser.add_argument("--dcache-rtl", default="rtl/flg_dcache.sv", help="RTL of the L1 data cache, for its children")
    parser.add_argument("--filters", default=",".join(FILTERS), help="module names of the LQ line filter")
    parser.add_argument(
        "--comparators", default=",".join(COMPARATORS), help="module names that hold the LQ line comparators"
    )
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
        print(f"area: reading {args.netlist}")
        modules = read_netlist(args.netlist)
        if args.top not in modules:
            raise ReportError(f"module {args.top} not in {args.netlist}")
        kept = re.search(r"^// Stubs kept for: (.+)$", args.netlist.read_text()[:4096], re.M)
        stubs = set(kept.group(1).split()) if kept else set()

        # Sum a module and everything below it
        totals = {}

        def total(module, local_only=False):
            if module in totals and not local_only:
                return totals[module]
            sums = {"cells": 0, "flops": 0, "std_area": 0.0, "macros": 0, "macro_area": 0.0}
            for cell, _ in modules[module]:
                if cell in modules:
                    if local_only:
                        continue
                    below = total(cell)
                    for key in sums:
                        sums[key] += below[key]
                elif cell in areas:
                    if cell in macros:
                        sums["macros"] += 1
                        sums["macro_area"] += areas[cell]
                    else:
                        sums["cells"] += 1
                        sums["std_area"] += areas[cell]
                        if cell in sequential:
                            sums["flops"] += 1
                else:
                    raise ReportError(f"cell type {cell} of {module} is neither a module nor a Liberty cell")
            if not local_only:
                totals[module] = sums
            return sums

        # Find every instance below one, with its path
        def below(module, path):
            for cell, instance in modules[module]:
                if cell in modules:
                    yield f"{path}/{instance}", cell
                    yield from below(cell, f"{path}/{instance}")

        # Rows of the unit instances, in RTL order
        placed = {instance: cell for cell, instance in modules[args.top] if cell in modules}
        units = rtl_instances(args.rtl_top)
        if not units:
            raise ReportError(f"no unit instances found in {args.rtl_top}")
        missing = [unit for unit in units if unit not in placed]
        if missing:
            raise ReportError(f"units missing from the netlist: {', '.join(missing)}")
        extra = sorted(set(placed) - set(units))
        if extra:
            raise ReportError(f"instances of {args.top} that are not units: {', '.join(extra)}")
        empty = {"cells": 0, "flops": 0, "std_area": 0.0, "macros": 0, "macro_area": 0.0}
        rows = [(unit, base_name(placed[unit]), total(placed[unit])) for unit in units if unit not in stubs]
        rows.append(("(top level)", args.top, total(args.top, local_only=True)))
        block = dict(empty)
        for _, _, sums in rows:
            for key in block:
                block[key] += sums[key]
        rows += [(unit, f"{base_name(placed[unit])} (stub, no netlist)", empty) for unit in units if unit in stubs]

        # Rows of the children of the L1 data cache
        dcache = placed.get("u_dcache")
        child_rows = []
        if dcache is None or "u_dcache" in stubs:
            raise ReportError("no netlist of u_dcache")
        # Group kept modules by the RTL child they sit in, which may itself be flattened
        children = rtl_children(args.dcache_rtl)
        groups = {}
        for cell, instance in modules[dcache]:
            if cell in modules:
                child = re.match(r"^((?:\w+\[\d+\]\.)*u_\w+)", instance)
                key = child.group(1) if child else instance
                groups.setdefault(key, []).append((cell, instance))
        for key, cells in groups.items():
            sums = dict(empty)
            for cell, _ in cells:
                for name in sums:
                    sums[name] += total(cell)[name]
            module = children.get(re.sub(r"^(\w+\[\d+\]\.)*", "", key), "?")
            if len(cells) > 1 or cells[0][1] != key:
                module += " (flattened, kept children only)"
            child_rows.append((f"u_dcache/{key}", module, sums))
        for instance, module in children.items():
            if not any(re.sub(r"^(\w+\[\d+\]\.)*", "", key) == instance for key in groups):
                child_rows.append((f"u_dcache/{instance}", f"{module} (flattened)", empty))
        child_rows.sort(key=lambda row: row[0])
        child_rows.append(("u_dcache (own logic)", base_name(dcache), total(dcache, local_only=True)))
        if not any(row[0] != "u_dcache (own logic)" for row in child_rows):
            raise ReportError("the L1 data cache has no kept children")

        # The LQ line filter and the comparators whose search it gates, outermost matches only
        lq = placed.get("u_lq")
        filter_rows = []
        if lq is None:
            raise ReportError("no u_lq instance")
        filter_names = set(args.filters.split(","))
        comparator_names = set(args.comparators.split(","))
        filters, comparators = [], []
        for path, cell in [] if "u_lq" in stubs else below(lq, "u_lq"):
            if base_name(cell) in filter_names and not any(path.startswith(f + "/") for f, _ in filters):
                filters.append((path, cell))
            if base_name(cell) in comparator_names and not any(path.startswith(c + "/") for c, _ in comparators):
                comparators.append((path, cell))
        if "u_lq" not in stubs:
            if not filters:
                raise ReportError(f"no LQ line filter ({args.filters}) below u_lq")
            if not comparators:
                raise ReportError(f"no LQ line comparators ({args.comparators}) below u_lq")
        filter_rows = [(path, base_name(cell), total(cell)) for path, cell in filters + comparators]
    except (ReportError, OSError, RecursionError) as error:
        print(f"area: FAILED, {error}")
        return 1

    def table(rows):
        header = ("Instance", "Module", "Std cells", "Flops", "Std-cell area um2", "Macros", "Macro area um2")
        lines = [header]
        for unit, module, sums in rows:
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

    print("area: units of the block")
    table(rows + [("Total" + (f" without {', '.join(sorted(stubs))}" if stubs else ""), args.top, block)])
    print("area: children of the L1 data cache")
    table(child_rows)
    if "u_lq" in stubs:
        print("area: FAILED, u_lq has no netlist, so its line filter and comparators are not shown")
        return 1

    # Compare the filter with the comparators it gates
    print(f"area: LQ line filter ({args.filters}) and LQ line comparators ({args.comparators})")
    table(filter_rows)
    cost = {key: sum(total(cell)[key] for _, cell in filters) for key in ("flops", "cells")}
    gated = {key: sum(total(cell)[key] for _, cell in comparators) for key in ("flops", "cells")}
    for key in ("flops", "cells"):
        if cost[key] == 0 and gated[key] == 0:
            verdict = "none, as in"
        else:
            verdict = "below" if cost[key] < gated[key] else "MISS, not below"
        print(f"area: LQ filter {key} {cost[key]:,}, {verdict} the comparators' {gated[key]:,}")
    if stubs:
        print(f"area: FAILED, {', '.join(sorted(stubs))} left as stubs in a partial join")
        return 1
    print(f"area: {len(units)} units, block total {block['std_area'] + block['macro_area']:,.1f} um2")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Unit stubs, netlist join and ABC times for the synthesis of flg_lsu by units."""

import argparse
import re
import sys
import time
from pathlib import Path

TOP = "flg_lsu"
CELL_LINE = re.compile(r"^  (\\\S+|[A-Za-z_][\w$]*) +(\\\S+|[A-Za-z_][\w$]*) +\($")
MODULE_LINE = re.compile(r"^module (\\\S+ |[A-Za-z_][\w$]*)\s*\(")
PORT_LINE = re.compile(r"^  (input|output|inout) (?:\[(\d+):(\d+)\] )?(\\\S+ |[A-Za-z_][\w$]*)\s*;")
PIN_LINE = re.compile(r"^    \.(\\\S+ |[A-Za-z_][\w$]*)\(")


class JoinError(Exception):
    pass


def plain(name):
    """Return a netlist name without its escape and trailing space."""
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    """Return a name as the netlist writes it."""
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else "\\" + name + " "


def read_units(syn_dir, rtl_top):
    """Return (instance, config, module, nickname, parameters) of every unit instance of the top, in RTL order."""
    instances = re.findall(r"^\s*(?:\)|flg_\w+)\s+(u_\w+)\s*\(", Path(rtl_top).read_text(), re.M)
    if not instances:
        raise JoinError(f"no unit instances in {rtl_top}")
    configs = {}
    for config in sorted(Path(syn_dir).glob("*.mk")):
        settings = dict(re.findall(r"^export (\w+)\s*=\s*(.*?)\s*$", config.read_text(), re.M))
        if "UNIT_INSTANCE" not in settings:
            continue
        instance = settings["UNIT_INSTANCE"]
        if instance in configs:
            raise JoinError(f"{instance} has two configs, {configs[instance][0]} and {config.stem}")
        fields = settings.get("VERILOG_TOP_PARAMS", "").split()
        configs[instance] = (config.stem, settings["DESIGN_NAME"], settings["DESIGN_NICKNAME"], dict(zip(fields[::2], fields[1::2])))
    missing = [instance for instance in instances if instance not in configs]
    if missing:
        raise JoinError(f"no config in {syn_dir} for {', '.join(missing)}")
    extra = sorted(set(configs) - set(instances))
    if extra:
        raise JoinError(f"configs for instances that {rtl_top} does not have: {', '.join(extra)}")
    return [(instance, *configs[instance]) for instance in instances]


def list_units(args):
    """Print instance, config and nickname of every unit."""
    for instance, config, module, nickname, _ in read_units(args.syn_dir, args.rtl_top):
        print(instance, config, module, nickname)
    return 0


# Stubs


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group(0)), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def module_header(path, module):
    """Return the header of a module, from its keyword to the semicolon after the port list."""
    text = strip_comments(Path(path).read_text())
    start = re.search(rf"^\s*module\s+{re.escape(module)}\b", text, re.M)
    if start is None:
        raise JoinError(f"module {module} not found in {path}")
    depth = 0
    last = ""
    for index in range(start.start(), len(text)):
        char = text[index]
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == ";" and depth == 0 and last == ")":
            return text[start.start() : index + 1].strip()
        if not char.isspace():
            last = char
    raise JoinError(f"no end of the header of {module} in {path}")


def write_stubs(args):
    """Write a stub of every unit module and the file list of the top run."""
    files = [line.strip() for line in Path(args.file_list).read_text().splitlines()]
    files = [name for name in files if name and not name.startswith("#")]
    root = Path(args.file_list).resolve().parent.parent
    modules = sorted({unit[2] for unit in read_units(args.syn_dir, args.rtl_top)})
    stubs = []
    for module in modules:
        owner = [name for name in files if Path(name).stem == module]
        if len(owner) != 1:
            raise JoinError(f"no single file {module}.sv in {args.file_list}")
        header = module_header(root / owner[0], module)
        stubs.append(f"// Stub of {module}, written by syn/unit_netlist.py\n{header}\nendmodule\n")
        files.remove(owner[0])
    output = Path(args.output)
    output.write_text("\n".join(stubs))
    print(" ".join(str(root / name) for name in files) + " " + str(output.resolve()))
    return 0


# Netlist join


def read_netlist(path):
    """Return the modules of a netlist as name -> list of lines, in file order."""
    modules = {}
    current = None
    for line in Path(path).read_text().splitlines():
        match = MODULE_LINE.match(line)
        if match:
            current = plain(match.group(1))
            if current in modules:
                raise JoinError(f"module {current} defined twice in {path}")
            modules[current] = [line]
            continue
        if current is not None:
            modules[current].append(line)
            if line.startswith("endmodule"):
                current = None
    if not modules:
        raise JoinError(f"no modules in {path}")
    return modules


def ports_of(lines):
    """Return the ports of a module as name -> (direction, width)."""
    ports = {}
    for line in lines:
        match = PORT_LINE.match(line)
        if match:
            width = 1 if match.group(2) is None else abs(int(match.group(2)) - int(match.group(3))) + 1
            ports[plain(match.group(4))] = (match.group(1), width)
    return ports


def instances_of(lines, wanted=None):
    """Return (type, instance, pins) of the cells of a module whose type is wanted."""
    cells = []
    current = None
    for line in lines:
        match = CELL_LINE.match(line)
        if match:
            current = None
            if wanted is None or plain(match.group(1)) in wanted:
                current = (plain(match.group(1)), plain(match.group(2)), [])
                cells.append(current)
            continue
        if current is not None:
            pin = PIN_LINE.match(line)
            if pin:
                current[2].append(plain(pin.group(1)))
            elif line.strip() == ");":
                current = None
    return cells


def rename_line(line, names):
    """Rename the module of a module or cell line."""
    match = MODULE_LINE.match(line)
    if match and plain(match.group(1)) in names:
        return "module " + escaped(names[plain(match.group(1))]) + line[match.end(1) :]
    match = CELL_LINE.match(line)
    if match and plain(match.group(1)) in names:
        return "  " + escaped(names[plain(match.group(1))]) + " " + line[match.start(2) :]
    return line


def join(args):
    """Replace the unit stubs of the top netlist by the unit netlists."""
    units = read_units(args.syn_dir, args.rtl_top)
    top = read_netlist(args.top_netlist)
    if TOP not in top:
        raise JoinError(f"module {TOP} not in {args.top_netlist}")

    # Find the stub module of each unit instance
    stub_types = {plain(module) for module in top if module != TOP}
    placed = {instance: kind for kind, instance, _ in instances_of(top[TOP], stub_types)}
    netlists = dict(zip([u[0] for u in units], args.unit_netlists))
    if len(args.unit_netlists) != len(units):
        raise JoinError(f"{len(units)} units but {len(args.unit_netlists)} unit netlists")
    used = set(top)
    output = []
    problems = []
    stubbed = set(args.keep_stub or [])
    for instance, _, module, _, _ in units:
        if instance not in placed:
            raise JoinError(f"unit instance {instance} not found in {TOP} of {args.top_netlist}")
        stub = placed[instance]
        if instance in stubbed:
            print(f"join: {instance} keeps its stub, so the paths through it are not timed")
            continue
        unit = read_netlist(netlists[instance])
        if module not in unit:
            raise JoinError(f"unit module {module} not in {netlists[instance]}")

        # Link every pin of the instance and every port of the stub to a unit port of the same width
        unit_ports = ports_of(unit[module])
        stub_ports = ports_of(top[stub])
        for name, (direction, width) in stub_ports.items():
            if name not in unit_ports:
                problems.append(f"{instance}: port {name} of the stub is not a port of {module}")
            elif unit_ports[name] != (direction, width):
                problems.append(f"{instance}: port {name} is {direction} [{width}] in the stub, {unit_ports[name][0]} [{unit_ports[name][1]}] in {module}")
        for name in unit_ports:
            if name not in stub_ports:
                problems.append(f"{instance}: port {name} of {module} is not a port of the stub")
        pins = [pins for kind, name, pins in instances_of(top[TOP], {stub}) if name == instance][0]
        for pin in pins:
            if pin not in unit_ports:
                problems.append(f"{instance}: pin {pin} is not a port of {module}")

        # Name the unit top after its stub and every child after the unit instance
        names = {}
        for name in unit:
            if name == module:
                names[name] = stub
            elif f"${module}." in name:
                names[name] = name.replace(f"${module}.", f"${TOP}.{instance}.", 1)
            else:
                names[name] = f"{name}${TOP}.{instance}"
            if names[name] in used and name != module:
                problems.append(f"{instance}: module name {names[name]} is taken")
            used.add(names[name])
        print(f"join: {instance} from {netlists[instance]}, {len(unit)} modules, {len(unit_ports)} ports, {len(pins)} pins linked")
        for name, lines in unit.items():
            output.extend(rename_line(line, names) for line in lines)
            output.append("")

    if problems:
        for problem in problems[:40]:
            print(f"join: {problem}")
        raise JoinError(f"{len(problems)} link problems")

    # Keep the top and any module that is not a stub
    for name, lines in top.items():
        if name == TOP or name not in placed.values() or name in {placed[i] for i in stubbed}:
            output.extend(lines)
            output.append("")
    header = f"// Netlist of {TOP} joined from its unit netlists by syn/unit_netlist.py\n"
    if stubbed:
        header += f"// Stubs kept for: {' '.join(sorted(stubbed))}\n"
    Path(args.output).write_text(header + "\n" + "\n".join(output))
    print(f"join: wrote {args.output}")
    return 0


# ABC times


def stamp(args):
    """Copy standard input to standard output with the time in seconds before every line."""
    for line in sys.stdin:
        sys.stdout.write(f"[{time.time():.1f}] {line}")
        sys.stdout.flush()
    return 0


def abc_times(args):
    """Print the ABC time of a unit log and its slowest modules."""
    text = Path(args.log).read_text(errors="replace")
    stamp = r"(?:\[([\d.]+)\] )?"
    start = re.search(rf"^{stamp}(\d+)\. Executing ABC pass", text, re.M)
    if start is None:
        raise JoinError(f"no ABC pass in {args.log}")
    after = re.search(rf"^{stamp}{int(start.group(2)) + 1}\. Executing ", text[start.end() :], re.M)
    took = re.findall(rf"^{stamp}Took (\d+) seconds: abc ", text, re.M)
    stamps = re.findall(r"^\[([\d.]+)\] \d+\.\d+\. Extracting gate netlist of module `\\?([^']+)'", text, re.M)
    last = re.findall(r"^\[([\d.]+)\] ", text, re.M)
    end = None
    if after and after.group(1) and start.group(1):
        end = float(after.group(1))
        total = f"{end - float(start.group(1)):.0f} s"
    elif took:
        total = f"{took[-1][1]} s"
    elif after:
        # The flow reports the time of a command from 5 s on
        total = "4 s at most"
    elif start.group(1) and last:
        # Time an ABC run that the limit or a failure stopped up to the last line
        end = float(last[-1])
        total = f"{end - float(start.group(1)):.0f} s, unfinished"
    else:
        raise JoinError(f"ABC did not finish in {args.log}")
    modules = []
    if stamps and end:
        times = [float(time_stamp) for time_stamp, _ in stamps] + [end]
        modules = sorted(((times[i + 1] - times[i], stamps[i][1]) for i in range(len(stamps))), reverse=True)
    slowest = ", ".join(f"{name} {seconds:.0f} s" for seconds, name in modules[:3]) or "not stamped"
    print(f"{args.name} abc {total}, slowest modules: {slowest}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    listed = commands.add_parser("list", help="print instance, config, module and nickname of every unit")
    stubs = commands.add_parser("stubs", help="write the unit stubs and print the file list of the top run")
    stubs.add_argument("--file-list", default="rtl/flg_lsu.f")
    stubs.add_argument("--output", required=True)
    joined = commands.add_parser("join", help="join the top netlist and the unit netlists")
    joined.add_argument("--top-netlist", required=True)
    joined.add_argument("--output", required=True)
    joined.add_argument("--keep-stub", action="append", help="unit instance that keeps its stub, for a partial join")
    joined.add_argument("unit_netlists", nargs="+", help="one netlist per unit, in the order of the unit list")
    commands.add_parser("stamp", help="put the time before every line of standard input")
    abc = commands.add_parser("abc", help="print the ABC time of a unit synthesis log")
    abc.add_argument("name")
    abc.add_argument("log")
    for command in (listed, stubs, joined):
        command.add_argument("--syn-dir", default="syn", help="folder of the unit configs")
        command.add_argument("--rtl-top", default="rtl/flg_lsu.sv", help="RTL of the top, for its unit instances")
    args = parser.parse_args()
    try:
        return {"list": list_units, "stubs": write_stubs, "join": join, "abc": abc_times, "stamp": stamp}[args.command](args)
    except (JoinError, OSError) as error:
        print(f"{args.command}: FAILED, {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())

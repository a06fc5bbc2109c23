#!/usr/bin/env python3
"""Simulate the joined netlist of make synth: one top-level test in Verilator and the reset from X in Icarus."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

sys.path.insert(0, str(ROOT / "syn"))
import unit_netlist  # noqa: E402

NETLIST_TOP = "flg_lsu_netlist"
CELL_MODELS = ("asap7sc7p5t_AO_RVT", "asap7sc7p5t_INVBUF_RVT", "asap7sc7p5t_OA_RVT", "asap7sc7p5t_SIMPLE_RVT",
               "asap7sc7p5t_SEQ_RVT")
CONTROL = re.compile(r"(_valid|_ready|_grant|_busy)$|^evt_|^(lq|sq)_(tail|free_count)$")
RESET_CYCLES = 16
CHECK_CYCLES = 8

# The testbench reads these signals inside the RTL hierarchy, so the netlist wrapper holds them at 0
VIEWS = """
module flg_netlist_entry_view;
  import flg_pkg::*;
  logic busy = 1'b0;
  logic upgrade = 1'b0;
  logic ack_pending = 1'b0;
  logic [LINE_ADDR_WIDTH-1:0] line = '0;
endmodule

module flg_netlist_mshr_view #(
    parameter int MSHR_COUNT = 16
);
  for (genvar entry = 0; entry < MSHR_COUNT; entry++) begin : g_entry
    flg_netlist_entry_view u_entry ();
  end
endmodule

module flg_netlist_sb_view #(
    parameter int SB_ENTRIES = 16
);
  import flg_pkg::*;
  logic write_fire = 1'b0;
  logic merge_fire = 1'b0;
  logic [SB_ENTRIES-1:0] entry_granted = '0;
  logic [$clog2(SB_ENTRIES)-1:0] request_index = '0;
  logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line = '0;
endmodule

module flg_netlist_sq_view #(
    parameter int SB_ENTRIES = 16
);
  flg_netlist_sb_view #(.SB_ENTRIES(SB_ENTRIES)) u_sb ();
endmodule

module flg_netlist_handover_view #(
    parameter int LQ_ENTRIES = 72
);
  logic offer_valid = 1'b0;
  logic accept = 1'b0;
  logic [LQ_ENTRIES-1:0] entry_alias_flip = '0;
  logic [$clog2(LQ_ENTRIES)-1:0] offer_index = '0;
endmodule

module flg_netlist_lq_view #(
    parameter int LQ_ENTRIES = 72
);
  flg_netlist_handover_view #(.LQ_ENTRIES(LQ_ENTRIES)) u_handover ();
endmodule
"""


def run(command, log, cwd=ROOT, timeout=None):
    """Run a command into a log and return its exit code, or -1 at the time limit."""
    with open(log, "w") as output:
        output.write(" ".join(str(part) for part in command) + "\n")
        output.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            output.write(f"\ntime limit of {timeout} s reached\n")
            return -1


def netlist_ports(lines):
    """Return the ports of the netlist top as (name, direction, width) in order."""
    return [(name, direction, width) for name, (direction, width) in unit_netlist.ports_of(lines).items()]


def write_netlist(joined, work):
    """Copy the joined netlist with its top renamed."""
    text = Path(joined).read_text()
    text, count = re.subn(r"^module flg_lsu\(", f"module {NETLIST_TOP}(", text, flags=re.M)
    if count != 1:
        raise unit_netlist.JoinError(f"no single module flg_lsu in {joined}")
    (work / f"{NETLIST_TOP}.v").write_text(text)


def write_wrapper(work):
    """Write flg_lsu as the netlist behind the RTL header, with the views the testbench reads."""
    header = unit_netlist.module_header(ROOT / "rtl" / "flg_lsu.sv", "flg_lsu")
    body = f"""
  {NETLIST_TOP} u_netlist (.*);

  flg_netlist_mshr_view #(.MSHR_COUNT(MSHR_COUNT)) u_mshr ();
  flg_netlist_sq_view #(.SB_ENTRIES(SB_ENTRIES)) u_sq ();
  flg_netlist_lq_view #(.LQ_ENTRIES(LQ_ENTRIES)) u_lq ();
"""
    path = work / "flg_lsu_wrapper.sv"
    path.write_text(f"// Netlist wrapper of flg_lsu, written by syn/netlist_sim.py\n{header}\n{body}endmodule\n{VIEWS}")
    return path


def write_x_bench(work, top, ports):
    """Write the Icarus testbench that resets a netlist from X and checks its control outputs."""
    controls = [name for name, direction, _ in ports if direction == "output" and CONTROL.search(name.split(".")[-1])]
    if not controls:
        raise unit_netlist.JoinError(f"no control outputs found on {top}")
    if not {"clk", "rst"} <= {name for name, _, _ in ports}:
        raise unit_netlist.JoinError(f"{top} has no clk or rst port")
    lines = ["// Reset from X of the netlist, written by syn/netlist_sim.py", "`timescale 1ns / 10ps", "module flg_netlist_x_tb;"]
    for name, direction, width in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {unit_netlist.escaped(name)};")
    lines.append(f"  {unit_netlist.escaped(top)} dut (")
    lines.append(",\n".join(f"    .{unit_netlist.escaped(name)}({unit_netlist.escaped(name)})" for name, _, _ in ports))
    lines.append("  );")
    lines += [
        "  integer cycle;",
        "  integer unknown;",
        "  integer failures;",
        "  integer unknown_outputs;",
        "  always #1.39 clk = ~clk;",
        "",
        "  // Report every control output that is not known",
        "  task check(input integer phase);",
        "    begin",
        "      unknown = 0;",
    ]
    for name in controls:
        lines.append(f"      if (^{unit_netlist.escaped(name)} === 1'bx) begin")
        lines.append(f'        $display("X  cycle %0d: {name.replace(chr(92), "")} = %b", cycle, {unit_netlist.escaped(name)});')
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines += [
        "      if (phase && unknown) failures = failures + 1;",
        "    end",
        "  endtask",
        "",
        "  initial begin",
        "    failures = 0;",
        "    clk = 1'b0;",
        "    rst = 1'b1;",
    ]
    for name, direction, _ in ports:
        if direction == "input" and name not in ("clk", "rst"):
            lines.append(f"    {unit_netlist.escaped(name)} = 0;")
    lines += [
        f'    $display("xcheck: {len(controls)} control outputs, {RESET_CYCLES} reset cycles");',
        "    // Check that the netlist starts from X, or the check below could not fail",
        "    cycle = -1;",
        "    #0.5 check(0);",
        "    unknown_outputs = 0;",
    ]
    for name, direction, _ in ports:
        if direction == "output":
            lines.append(f"    if (^{unit_netlist.escaped(name)} === 1'bx) unknown_outputs = unknown_outputs + 1;")
    lines += [
        '    $display("xcheck: before the first clock edge, %0d control outputs and %0d outputs unknown", unknown, unknown_outputs);',
        "    if (!unknown_outputs) failures = failures + 1;",
        f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) begin",
        "      @(posedge clk);",
        "      #0.5 check(0);",
        '      $display("xcheck: reset cycle %0d, %0d control outputs unknown", cycle, unknown);',
        "    end",
        "    #0.2 rst = 1'b0;",
        f"    for (cycle = {RESET_CYCLES}; cycle < {RESET_CYCLES + CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(posedge clk);",
        "      #0.5 check(1);",
        '      $display("xcheck: cycle %0d after reset, %0d control outputs unknown", cycle, unknown);',
        "    end",
        '    if (failures) $display("RESULT FAIL: control outputs unknown after reset, or no output unknown at the start");',
        '    else $display("RESULT PASS: every control output known after reset");',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    path = work / "flg_netlist_x_tb.v"
    path.write_text("\n".join(lines) + "\n")
    return path, controls


def cell_models(flow_home):
    """Return the RVT cell models of the platform and empty.v."""
    folder = Path(flow_home) / "platforms/asap7/verilog/stdcell"
    models = []
    for prefix in CELL_MODELS:
        found = sorted(folder.glob(f"{prefix}_*.v"))
        if len(found) != 1:
            raise unit_netlist.JoinError(f"no single {prefix} model in {folder}")
        models += found
    models.append(folder / "empty.v")
    return models


def verilator_test(args, work, models, wrapper):
    """Build the default testbench around the netlist and run one test."""
    tests = {test["name"]: test for test in run_tests.read_test_list(run_tests.TEST_LIST)}
    if args.test not in tests:
        raise unit_netlist.JoinError(f"no test {args.test} in {run_tests.TEST_LIST}")
    test = tests[args.test]
    if test["config"] != "default":
        raise unit_netlist.JoinError(f"test {args.test} is not a test of the default build")
    build = work / "verilator"
    build.mkdir(parents=True, exist_ok=True)
    macros = sorted((ROOT / "rtl" / "macros").glob("*.sv"))
    sources = [ROOT / "rtl" / "flg_pkg.sv", *macros, *models, work / f"{NETLIST_TOP}.v", wrapper]
    command = ["verilator", *run_tests.VERILATOR_FLAGS, "-Wno-SPECIFYIGN", "--top-module", run_tests.SINGLE_HART_TOP,
               "-Mdir", str(build), "-j", str(args.jobs)]
    command += [f"-G{name}={value}" for name, value in run_tests.CONFIGS["default"].items()]
    command += [str(source) for source in sources] + ["-f", str(run_tests.BENCH_LIST.relative_to(ROOT))]
    print(f"netlist-sim: verilating the default testbench around the netlist (log in {build}/build.log)", flush=True)
    start = time.time()
    if run(command, build / "build.log") != 0:
        raise unit_netlist.JoinError(f"verilator stopped, see {build}/build.log")
    make = ["make", "-C", str(build), "-f", f"V{run_tests.SINGLE_HART_TOP}.mk", "-j", str(args.jobs),
            *run_tests.SINGLE_HART_OPT]
    print(f"netlist-sim: compiling after {time.time() - start:.0f} s", flush=True)
    if run(make, build / "compile.log") != 0:
        raise unit_netlist.JoinError(f"the C++ compile stopped, see {build}/compile.log")
    binary = build / f"V{run_tests.SINGLE_HART_TOP}"
    print(f"netlist-sim: built in {time.time() - start:.0f} s, running {args.test}", flush=True)
    knobs = dict(test["knobs"])
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{knobs['seed']}", f"+test={test['scenario']}"]
    command += [f"+{name}={value}" for name, value in knobs.items()]
    log = build / f"{args.test}.log"
    code = run(command, log, timeout=args.timeout)
    text = log.read_text()
    passed = code == 0 and re.search(r"^RESULT PASS", text, re.M) is not None
    for line in text.splitlines():
        if line.startswith(("TARGET ", "RESULT ")) or "ERROR" in line:
            print(f"netlist-sim: {line}")
    print(f"netlist-sim: {args.test} {'passed' if passed else 'FAILED'} on the netlist (log in {log})", flush=True)
    return passed


def icarus_x_check(args, work, models, netlist, top):
    """Reset a netlist from X in Icarus and check its control outputs."""
    work.mkdir(parents=True, exist_ok=True)
    ports = netlist_ports(unit_netlist.read_netlist(netlist)[top])
    bench, controls = write_x_bench(work, top, ports)
    macros = sorted((ROOT / "rtl" / "macros").glob("*.sv"))
    image = work / "x_check.vvp"
    command = ["iverilog", "-g2012", "-o", str(image), "-s", "flg_netlist_x_tb", str(bench),
               *[str(model) for model in models], *[str(macro) for macro in macros], str(netlist)]
    print(f"netlist-sim: compiling the reset check of {top} in Icarus ({len(controls)} control outputs)", flush=True)
    start = time.time()
    if run(command, work / "x_compile.log", timeout=args.timeout) != 0:
        raise unit_netlist.JoinError(f"iverilog stopped, see {work}/x_compile.log")
    print(f"netlist-sim: compiled in {time.time() - start:.0f} s, simulating", flush=True)
    log = work / "x_check.log"
    code = run(["vvp", "-n", str(image)], log, timeout=args.timeout)
    text = log.read_text()
    for line in text.splitlines():
        if line.startswith(("xcheck: before", "xcheck: cycle", "RESULT")) and (args.verbose or not line.startswith("xcheck: cycle")):
            print(f"netlist-sim: {line}")
    unknown = sorted({name for cycle, name in re.findall(r"^X  cycle (\d+): (\S+) =", text, re.M) if int(cycle) >= RESET_CYCLES})
    if unknown:
        print(f"netlist-sim: unknown after reset: {', '.join(unknown)}")
    passed = code == 0 and re.search(r"^RESULT PASS", text, re.M) is not None
    print(f"netlist-sim: reset of {work.name} ({top}) from X {'passed' if passed else 'FAILED'} in {time.time() - start:.0f} s (log in {log})")
    return passed


def unit_x_checks(args, work, models):
    """Reset every unit netlist of the last make synth from X."""
    results = {}
    for instance, config, module, nickname, _ in unit_netlist.read_units(ROOT / "syn", ROOT / "rtl" / "flg_lsu.sv"):
        netlist = ROOT / "build" / "synth" / "units" / config / "results" / "asap7" / nickname / "synth" / "1_2_yosys.v"
        try:
            if not netlist.exists():
                raise unit_netlist.JoinError(f"no netlist at {netlist}")
            results[instance] = icarus_x_check(args, work / config, models, netlist, module)
        except (unit_netlist.JoinError, OSError) as error:
            print(f"netlist-sim: {instance} FAILED, {error}")
            results[instance] = False
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", default=str(ROOT / "build/synth/flg_lsu.v"), help="joined netlist of make synth")
    parser.add_argument("--test", default="latency", help="top-level test of the default build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600, help="limit in seconds of each build and run")
    parser.add_argument("--only", choices=("verilator", "icarus"), help="run one of the two simulations")
    parser.add_argument("--units", action="store_true", help="reset every unit netlist from X, one at a time")
    parser.add_argument("--verbose", action="store_true", help="print the count of unknown outputs of every cycle")
    args = parser.parse_args()
    flow_home = os.environ.get("FLOW_HOME")
    work = ROOT / "build" / "netlist_sim"
    work.mkdir(parents=True, exist_ok=True)
    try:
        if not flow_home:
            raise unit_netlist.JoinError("FLOW_HOME is not set")
        models = cell_models(flow_home)
        if args.units:
            results = unit_x_checks(args, work / "units", models)
        else:
            if not Path(args.netlist).exists():
                raise unit_netlist.JoinError(f"no netlist at {args.netlist}, run make synth first")
            print(f"netlist-sim: reading {args.netlist}", flush=True)
            write_netlist(args.netlist, work)
            results = {}
            if args.only in (None, "verilator"):
                results["verilator"] = verilator_test(args, work, models, write_wrapper(work))
            if args.only in (None, "icarus"):
                results["icarus"] = icarus_x_check(args, work / "block", models, work / f"{NETLIST_TOP}.v", NETLIST_TOP)
    except (unit_netlist.JoinError, OSError) as error:
        print(f"netlist-sim: FAILED, {error}")
        return 1
    failed = [name for name, passed in results.items() if not passed]
    print(f"netlist-sim: {len(results) - len(failed)} of {len(results)} simulations passed" + (f", failed: {', '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

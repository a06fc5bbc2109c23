#!/usr/bin/env python3
# Self-test of layout_rows.py

import json
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SYN = ROOT / "syn"

HEADER = (
    "| Unit | Size | Cells, synthesis / layout | Core area, utilization | Standard-cell area | Macro area "
    "| Setup WNS, TNS at WC | Setup WNS, TNS at BC | Hold WNS at WC, BC | DRC | Power at WC | Peak memory | Run time |"
)
MSHR_ENTRY_ROW = (
    "| MSHR entry (`make pnr UNIT=mshr_entry`) | default, 50% utilization, dense pins | 1,431 / 2,119 "
    "| 392 um2, 64.0% | 250 um2 | none | +395.1 ps, 0 ps | +611.0 ps, 0 ps | +53.6 ps, +42.4 ps | 0 | 0.43 mW "
    "| 1.5 GB | 14 min 29 s |"
)
LQ_STATUS_ROW = (
    "| LQ entry status (`make pnr UNIT=lq_status UNIT_SIZE=min`) | smallest build (LQ 32, SQ 24), 6.1% utilization, "
    "dense pins | 5,219 / 10,957 | 7,261 um2, 11.9% | 864 um2 | none | +671.5 ps, 0 ps | +815.4 ps, 0 ps "
    "| +44.5 ps, +44.5 ps | 0 | 0.34 mW | 3.1 GB | 28 min 54 s |"
)
DCACHE_DATA_ROW = (
    "| L1 data array (`make pnr UNIT=dcache_data`) | default, 42% utilization, 64 macros in a grid of 4 by 16 "
    "| 0 / 5,312 with 64 macros | 53,404 um2, 43.0% | 486 um2 | 22,472 um2 | +491.4 ps, 0 ps | +609.7 ps, 0 ps "
    "| +68.2 ps, +43.9 ps | 0 | 70.90 mW | 9.0 GB | 45 min 10 s |"
)
AMO_MISSED_ROW = (
    "| Atomics unit (`make pnr UNIT=amo`) | default, 50% utilization | 5,826 / 6,733 | 1,456 um2, 55.8% | 812 um2 "
    "| none | -12.3 ps, -1,045.6 ps | +294.5 ps, 0 ps | +26.6 ps, -0.4 ps | 0 | 0.55 mW | 2.5 GB | 24 min 13 s "
    "| NOT met |"
)


def corner_report(figures):
    """Return a corner report in the format that syn/pnr_report.tcl writes."""
    lines = []
    for corner in ("WC", "BC"):
        setup_wns, setup_tns, hold_wns, hold_tns = figures[corner]
        lines.append(f"corner {corner} setup_wns_ps {setup_wns:.4f} setup_tns_ps {setup_tns:.4f}")
        lines.append(f"corner {corner} hold_wns_ps {hold_wns:.4f} hold_tns_ps {hold_tns:.4f}")
    for name in ("inputs_without_delay", "outputs_without_delay", "unclocked_sinks", "unconstrained_endpoints",
                 "timing_loops", "one_sided_ports"):
        lines.append(f"{name} 0")
    lines.append(f"core_area_um2 {figures['core']:.1f}")
    lines.append(f"std_cell_area_um2 {figures['std_area']:.1f} std_cells {figures['cells']}")
    lines.append(f"macro_area_um2 {figures['macro_area']:.1f} macros {figures['macros']}")
    lines.append(f"utilization_pct {figures['utilization']:.2f}")
    lines.append("signal_nets 2000 unrouted_nets 0")
    lines.append("signal_pins 6000 unreached_pins 0")
    lines.append(f"macro_pins {figures['macros'] * 74} unreached_macro_pins 0")
    for corner in ("WC", "BC"):
        lines.append(f"power corner {corner}")
        lines.append("Group                  Internal  Switching    Leakage      Total")
        lines.append("                          Power      Power      Power      Power (Watts)")
        lines.append("-" * 64)
        lines.append(f"Total                  0.0e+00    0.0e+00    0.0e+00    {figures['power']:.2e} 100.0%")
        lines.append("                           60.0%      39.9%       0.1%")
    return "\n".join(lines) + "\n"


def layout_run(work_root, unit, size, design, nickname, figures, netlist_source):
    """Write the files of a finished layout run and return the command line of its report."""
    work = work_root / "build" / "pnr" / (f"{unit}_min" if size else unit)
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    results = work / "results" / "asap7" / nickname / "base"
    for folder in (reports, logs, results):
        folder.mkdir(parents=True, exist_ok=True)
    (work / "source.txt").write_text(f"netlist {netlist_source}\nrtl 1a2b3c4\n")
    (work / "time.txt").write_text(
        '\tCommand being timed: "make finish"\n'
        f"\tElapsed (wall clock) time (h:mm:ss or m:ss): {figures['elapsed']}\n"
        f"\tMaximum resident set size (kbytes): {figures['peak_kb']}\n"
        "\tExit status: 0\n"
    )

    # Write a netlist with the synthesized cells and macros
    instances = [f"  INVx1_ASAP7_75t_R cell_{index} (\n  );" for index in range(figures["synth_cells"])]
    instances += [f"  fakeram7_256x64 ram_{index} (\n  );" for index in range(figures["synth_macros"])]
    netlist = results / "1_2_yosys.v"
    netlist.write_text(f"module {design}(clk);\n  input clk;\n" + "\n".join(instances) + "\nendmodule\n")

    (reports / "6_corners.rpt").write_text(corner_report(figures))
    (logs / "5_2_route.json").write_text(json.dumps({"detailedroute__route__drc_errors": 0}))
    (results / "6_final.odb").write_bytes(b"")
    sdc = work_root / "syn" / f"{unit}.sdc"
    shutil.copy(sdc, results / "6_signoff.sdc")
    shutil.copy(sdc, results / "1_2_yosys.sdc")
    return [sys.executable, str(ROOT / "scripts" / "pnr_report.py"), str(reports), str(logs),
            "--time", str(work / "time.txt"), "--source", str(work / "source.txt"), "--netlist", str(netlist),
            "--design", design, "--results", str(results), "--sdc", f"syn/{unit}.sdc"]


def report(work_root, command, status):
    result = subprocess.run(command, cwd=work_root, capture_output=True, text=True)
    if result.returncode != status:
        sys.exit(f"test_layout_rows: FAILED, pnr_report.py gave status {result.returncode}:\n{result.stdout}{result.stderr}")
    return result.stdout


def time_lines(figures):
    return (f"\tElapsed (wall clock) time (h:mm:ss or m:ss): {figures['elapsed']}\n"
            f"\tMaximum resident set size (kbytes): {figures['peak_kb']}\n")


def layout_rows(*arguments):
    command = [sys.executable, str(ROOT / "scripts" / "layout_rows.py"), "--syn", str(SYN), *map(str, arguments)]
    return subprocess.run(command, capture_output=True, text=True)


failures = 0


def check(name, condition, result):
    global failures
    print(f"test_layout_rows: {name}: {'ok' if condition else 'FAILED'}")
    if not condition:
        failures += 1
        print(result.stdout + result.stderr)


def main():
    with tempfile.TemporaryDirectory() as temporary:
        root = Path(temporary)
        work_root = root / "work"
        (work_root / "syn").mkdir(parents=True)
        for unit in ("mshr_entry", "lq_status", "dcache_data", "amo"):
            shutil.copy(SYN / f"{unit}.sdc", work_root / "syn" / f"{unit}.sdc")

        # The report part of every log is printed by scripts/pnr_report.py itself, run on synthetic flow
        # files, so its lines are those of the script's print statements. The lines around it are those
        # that syn/run_pnr.sh and make print.
        print("test_layout_rows: writing synthetic layout runs and their logs")
        mshr_entry = {
            "WC": (395.1, 0.0, 53.6, 0.0), "BC": (611.0, 0.0, 42.4, 0.0), "core": 392.0, "std_area": 250.0,
            "cells": 2119, "macro_area": 0.0, "macros": 0, "utilization": 64.0, "power": 4.3e-4,
            "elapsed": "14:29.50", "peak_kb": 1572864, "synth_cells": 1431, "synth_macros": 0,
        }
        command = layout_run(work_root, "mshr_entry", "", "flg_mshr_entry", "mshr_entry", mshr_entry,
                             "synthesized by the flow")
        mshr_entry_log = root / "mshr_entry.log"
        mshr_entry_log.write_text(
            "pnr: running the flow on mshr_entry (log in build/pnr/mshr_entry/flow.log)\n"
            + time_lines(mshr_entry) + "pnr: reporting the corners\n" + report(work_root, command, 0))

        # Lay out lq_status, then time it again against a changed SDC, which the row must take
        lq_status = {
            "WC": (650.2, 0.0, 44.5, 0.0), "BC": (800.0, 0.0, 44.5, 0.0), "core": 7261.0, "std_area": 864.0,
            "cells": 10957, "macro_area": 0.0, "macros": 0, "utilization": 11.9, "power": 3.4e-4,
            "elapsed": "28:54.10", "peak_kb": 3250586, "synth_cells": 5219, "synth_macros": 0,
        }
        command = layout_run(work_root, "lq_status", "min", "flg_lq_status", "lq_status", lq_status,
                             str(root / "build/pnr/lq_min/results/asap7/lq/synth/1_2_yosys.v"))
        first = report(work_root, command, 0)
        sdc = work_root / "syn" / "lq_status.sdc"
        sdc.write_text(sdc.read_text() + "# changed\n")
        results = work_root / "build/pnr/lq_status_min/results/asap7/lq_status/base"
        shutil.copy(sdc, results / "6_signoff.sdc")
        lq_status["WC"] = (671.5, 0.0, 44.5, 0.0)
        lq_status["BC"] = (815.4, 0.0, 44.5, 0.0)
        (work_root / "build/pnr/lq_status_min/reports/asap7/lq_status/base/6_corners.rpt").write_text(
            corner_report(lq_status))
        lq_status_log = root / "lq_status.log"
        lq_status_log.write_text(
            "pnr: laying out the netlist build/pnr/lq_status_min/child.v\n"
            "pnr: running the flow on lq_status at size min (log in build/pnr/lq_status_min/flow.log)\n"
            + time_lines(lq_status) + "pnr: reporting the corners\n" + first
            + "pnr: reporting the corners\n" + report(work_root, command, 0))

        dcache_data = {
            "WC": (491.4, 0.0, 68.2, 0.0), "BC": (609.7, 0.0, 43.9, 0.0), "core": 53404.0, "std_area": 486.0,
            "cells": 5312, "macro_area": 22472.0, "macros": 64, "utilization": 43.0, "power": 7.09e-2,
            "elapsed": "45:10.00", "peak_kb": 9437184, "synth_cells": 0, "synth_macros": 64,
        }
        command = layout_run(work_root, "dcache_data", "", "flg_dcache_data", "dcache_data", dcache_data,
                             "synthesized by the flow")
        dcache_data_log = root / "dcache_data.log"
        dcache_data_log.write_text(
            "syn/run_pnr.sh\n"
            "pnr: running the flow on dcache_data (log in build/pnr/dcache_data/flow.log)\n"
            + time_lines(dcache_data) + "pnr: reporting the corners\n" + report(work_root, command, 0))

        # Miss setup at WC and hold at BC, which the report exits with status 2 for
        amo = {
            "WC": (-12.3, -1045.6, 26.6, 0.0), "BC": (294.5, 0.0, -0.4, -0.4), "core": 1456.0, "std_area": 812.0,
            "cells": 6733, "macro_area": 0.0, "macros": 0, "utilization": 55.8, "power": 5.5e-4,
            "elapsed": "24:13.70", "peak_kb": 2621440, "synth_cells": 5826, "synth_macros": 0,
        }
        command = layout_run(work_root, "amo", "", "flg_amo", "flg_amo", amo, "synthesized by the flow")
        amo_log = root / "amo.log"
        amo_log.write_text(
            "syn/run_pnr.sh\n"
            "pnr: running the flow on amo (log in build/pnr/amo/flow.log)\n"
            + time_lines(amo) + "pnr: reporting the corners\n" + report(work_root, command, 2)
            + "make: *** [Makefile:72: pnr] Error 2\n")

        # Drop one figure from a log, and end one log with a stopped flow
        missing_log = root / "missing.log"
        missing_log.write_text("\n".join(line for line in mshr_entry_log.read_text().splitlines()
                                         if not line.startswith("Peak memory")) + "\n")
        stopped_log = root / "stopped.log"
        stopped_log.write_text("pnr: running the flow on amo (log in build/pnr/amo/flow.log)\n"
                               "pnr: FAILED, the flow stopped (see build/pnr/amo/flow.log)\n")

        # Check the rows
        result = layout_rows(mshr_entry_log, lq_status_log, dcache_data_log)
        lines = result.stdout.splitlines()
        check("rows of three logs", result.returncode == 0 and lines == [
            HEADER, "|" + "---|" * 13, MSHR_ENTRY_ROW, LQ_STATUS_ROW, DCACHE_DATA_ROW], result)
        check("last report of a log taken, with its SDC state on stderr",
              f"{lq_status_log}: last of 2 reports in the log" in result.stderr
              and f"{lq_status_log}: the report says the timed SDC is not the one the flow read" in result.stderr
              and f"{mshr_entry_log}: the report says the timed SDC is the one the flow read" in result.stderr, result)

        # Check the failures
        result = layout_rows(missing_log)
        check("missing figure fails", result.returncode == 1 and result.stdout == ""
              and f"{missing_log}: missing figures in the report: Peak memory" in result.stderr, result)
        result = layout_rows(mshr_entry_log, amo_log)
        check("NOT met fails", result.returncode == 1 and result.stdout == ""
              and f"{amo_log}: the last report says timing, routing and DRC NOT met" in result.stderr, result)
        result = layout_rows(stopped_log)
        check("log without a report fails", result.returncode == 1 and f"{stopped_log}: no report" in result.stderr,
              result)

        # Check that --allow-missed prints the missed row with its note
        result = layout_rows("--allow-missed", mshr_entry_log, amo_log)
        lines = result.stdout.splitlines()
        check("--allow-missed prints the missed row", result.returncode == 0 and lines == [
            HEADER + " Note |", "|" + "---|" * 14, MSHR_ENTRY_ROW + "  |", AMO_MISSED_ROW], result)

    if failures:
        print(f"test_layout_rows: FAILED, {failures} checks")
        return 1
    print("test_layout_rows: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

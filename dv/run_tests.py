#!/usr/bin/env python3
"""Build the top-level testbench for each configuration and run the test list."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BENCH_LIST = ROOT / "dv" / "tb" / "flg_tb.f"
TEST_LIST = ROOT / "dv" / "tests" / "cases" / "top_tests.txt"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
MULTI_HART_BENCH_LIST = ROOT / "dv" / "tb" / "flg_tb_mh.f"
MULTI_HART_TEST_LIST = ROOT / "dv" / "tests" / "cases" / "mh_tests.txt"
BUILD_ROOT = ROOT / "build" / "vtop"
COVERAGE_DATA = ROOT / "build" / "coverage" / "data"
COVERAGE_TEST_LIST = ROOT / "dv" / "coverage" / "tests.txt"
PROGRAM_TRACES = ROOT / "scripts" / "program_traces.py"
# The atomics bench is built with coverage and writes its coverage files beside the tests'
UNIT_SUITES = [
    ("unit_l1", ROOT / "dv" / "unit" / "l1" / "run.sh"),
    ("unit_amo", ROOT / "dv" / "unit" / "amo" / "run.sh"),
    ("l2_model", ROOT / "dv" / "models" / "run_l2_model_test.sh"),
    ("unit_pmp", ROOT / "dv" / "unit" / "pmp" / "run.sh"),
]

CONFIGS = {
    "default": {"LQ_ENTRIES": 72, "SQ_ENTRIES": 48, "MSHR_COUNT": 16, "L1_WAYS": 8},
    "min": {"LQ_ENTRIES": 32, "SQ_ENTRIES": 24, "MSHR_COUNT": 4, "L1_WAYS": 4},
    "max": {"LQ_ENTRIES": 96, "SQ_ENTRIES": 64, "MSHR_COUNT": 16, "L1_WAYS": 8},
    "harts2": {"NUM_HARTS": 2, "LQ_ENTRIES": 72, "SQ_ENTRIES": 48, "MSHR_COUNT": 16, "L1_WAYS": 8},
    "harts4": {"NUM_HARTS": 4, "LQ_ENTRIES": 72, "SQ_ENTRIES": 48, "MSHR_COUNT": 16, "L1_WAYS": 8},
}

MULTI_HART_CONFIGS = {"harts2", "harts4"}

# make test and make coverage share these builds, so every test on them writes a coverage file and
# make ci runs each test once
COVERAGE_CONFIGS = {"default", "min", "harts2"}
COVERAGE_SUITES = {"unit_amo"}

# The multi-hart tops compile their model without optimization like the single-hart tops, because at
# -O1 the four-hart compile was the longest job of make ci. Only the Verilator runtime is optimized.
OPTIMIZED_CONFIGS = {"harts2", "harts4"}
MULTI_HART_TOP = "flg_tb_mh_top"
MULTI_HART_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Start the longest builds first: the multi-hart tops at -O1, then the largest single-hart top
BUILD_ORDER = {"harts4": 3, "harts2": 2, "max": 1}

# Compile the model without optimization, because the C++ build takes far longer than the short tests
SINGLE_HART_TOP = "flg_tb_top"
SINGLE_HART_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

# Verilate without grouping the C++ files, so a one-line RTL change recompiles only the few files
# it touches and ccache serves the rest from an earlier build of the same configuration
VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--output-groups", "0",
]
CCACHE_DIR = ROOT / "build" / "ccache"


class JobSlots:
    """Job slots shared with every other job of the make run that started this one.

    Under a make jobserver (a fifo named in MAKEFLAGS) each job takes a token from the fifo and puts
    it back when it ends, so the targets of make ci share the cores. Without one, a local limit of
    jobs applies."""

    # Set to 0 in the environment of a child that the calling script has given no slot
    CHILD_MARK = "FLG_JOB_SLOT"

    def __init__(self, limit):
        self.fifo = None
        self.donated = False
        self.local = threading.Semaphore(max(1, limit))
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR)
            # Put the slot make gave this process into the pool, so its jobs draw like every other
            if os.environ.get(self.CHILD_MARK) != "0":
                os.write(self.fifo, b"+")
                self.donated = True

    @property
    def shared(self):
        return self.fifo is not None

    def acquire(self):
        if self.fifo is None:
            self.local.acquire()
            return None
        return os.read(self.fifo, 1)

    def release(self, token):
        if self.fifo is None:
            self.local.release()
        else:
            os.write(self.fifo, token)

    def close(self):
        """Take back the slot that was put into the pool, then let go of the fifo."""
        if self.fifo is not None:
            if self.donated:
                os.read(self.fifo, 1)
                self.donated = False
            os.close(self.fifo)
            self.fifo = None

    def child_environment(self, env=None):
        env = dict(os.environ if env is None else env)
        env[self.CHILD_MARK] = "0"
        return env


# CPU accounting
#
# Under make ci every build, test, suite, row and proof adds one line to the file named by
# FLG_CPU_LEDGER, so that the run can print where its CPU time went. A child whose caller accounts for
# it as a whole is started without the variable.
CPU_LEDGER = "FLG_CPU_LEDGER"
CPU_TARGET = "FLG_CPU_TARGET"


def run_measured(command, output, timeout=None, **options):
    """Run command with its output into the open file output and return (exit code, CPU seconds, timed out).

    The CPU seconds are the user and system time of the command and of every child it waited for."""
    process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, **options)
    expired = threading.Event()
    timer = None
    if timeout:
        def stop():
            expired.set()
            process.kill()
        timer = threading.Timer(timeout, stop)
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer is not None:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


def record_job(kind, group, name, cpu, wall):
    """Add one job to the ledger of make ci, when there is one."""
    path = os.environ.get(CPU_LEDGER)
    if not path:
        return
    target = os.environ.get(CPU_TARGET, "-")
    with open(path, "a") as ledger:
        ledger.write(f"{target}\t{kind}\t{group}\t{name}\t{cpu:.1f}\t{wall:.1f}\n")


def unaccounted_environment(env=None):
    """Environment of a child that its caller records as one job."""
    env = dict(os.environ if env is None else env)
    env.pop(CPU_LEDGER, None)
    return env


def read_test_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3 or fields[1] not in CONFIGS:
            sys.exit(f"{path}:{number}: expected 'name config scenario knobs...'")
        knobs = dict(field.split("=", 1) for field in fields[3:])
        if "seed" not in knobs:
            digest = hashlib.sha256(fields[0].encode()).hexdigest()
            knobs["seed"] = str(int(digest[:6], 16) + 1)
        tests.append({"name": fields[0], "config": fields[1], "scenario": fields[2], "knobs": knobs})
    return tests


def read_known_failures(path):
    """Map each listed test to the texts its failure shows and the reason it is listed."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r'^(\S+)((?:\s+"[^"]+")+)\s+(\S.*)$', line)
        if match is None:
            sys.exit(f'{path}:{number}: expected \'name "failure text" ... reason\'')
        known[match.group(1)] = {"texts": re.findall(r'"([^"]+)"', match.group(2)), "reason": match.group(3)}
    return known


def listed_failure(name, lines, known):
    """Whether a failed test failed only as its listing says.

    Every error line of the run must contain one of the listed texts, so that a listing never
    hides a failure it does not name. A run that failed without an error line is not listed."""
    if name not in known:
        return False
    errors = [line for line in lines if "RESULT FAIL" not in line]
    return bool(errors) and all(any(text in line for text in known[name]["texts"]) for line in errors)


def read_name_list(path):
    if not path.exists():
        sys.exit(f"{path} is missing")
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def list_sources(file_list, base=ROOT):
    sources = []
    for line in file_list.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += list_sources(base / line[3:].strip(), base)
        elif not line.startswith(("+", "-")):
            sources.append(base / line)
    return sources


def compile_environment():
    """Environment of the C++ compile, with ccache when it is installed."""
    env = dict(os.environ)
    if shutil.which("ccache") is None:
        return env, []
    # The precompiled header differs from build to build in its bytes, so ccache hashes a
    # checksum file of the generated headers in its place (written by write_header_sums). Where the
    # fast and slow headers have the same options they share one cache entry, and without the
    # checksum every later build would miss on the objects compiled against the header it replaced.
    env.update({
        "CCACHE_DIR": str(CCACHE_DIR),
        "CCACHE_PCH_EXTSUM": "1",
        "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
        "CCACHE_NOHASHDIR": "1",
        # Rewrite absolute paths below the project as relative ones, so that a mutant's copy, built in
        # another folder, hashes like the unmutated build
        "CCACHE_BASEDIR": str(ROOT),
        "CCACHE_MAXSIZE": "20G",
    })
    return env, ["OBJCACHE=ccache"]


def write_header_sums(directory, prefix, options):
    """Name the precompiled headers by a checksum of every generated header and the compile options."""
    digest = hashlib.sha256(" ".join(options).encode())
    for header in sorted(directory.glob("*.h")):
        digest.update(header.name.encode())
        digest.update(header.read_bytes())
    for kind in ("fast", "slow"):
        (directory / f"{prefix}__pch.h.{kind}.gch.sum").write_text(f"{digest.hexdigest()} {kind}\n")


# Line and branch points come from --coverage-line, cover properties and covergroups from --coverage-user
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def build(config, jobs, source_root, slots, turn=(None, None)):
    """Build one configuration from the rtl/ under source_root in a free slot and return (binary or None, message).

    A lock on the build folder lets the targets of make ci ask for the same configuration at once,
    and the second one waits without a slot and finds the build up to date. turn holds the event of
    the build before this one, which is set once that build has its slot, and this build's own event."""
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    try:
        with open(BUILD_ROOT / f".{config}.lock", "w") as lock:
            # Let the next build go ahead while another process builds this configuration
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                if turn[1] is not None:
                    turn[1].set()
                fcntl.flock(lock, fcntl.LOCK_EX)
            return build_locked(config, jobs, source_root, slots, turn)
    finally:
        if turn[1] is not None:
            turn[1].set()


def config_paths(config):
    """Build folder, top module, binary, testbench file list and stamp of one configuration."""
    directory = BUILD_ROOT / config
    multi_hart = config in MULTI_HART_CONFIGS
    top = MULTI_HART_TOP if multi_hart else SINGLE_HART_TOP
    bench_list = MULTI_HART_BENCH_LIST if multi_hart else BENCH_LIST
    return directory, top, directory / f"V{top}", bench_list, directory / "sources.stamp"


def build_locked(config, jobs, source_root, slots, turn):
    directory, top, binary, bench_list, stamp = config_paths(config)
    coverage = config in COVERAGE_CONFIGS
    design_list = source_root / "rtl" / "flg_lsu_sim.f"
    if not design_list.exists():
        return None, f"{design_list} is missing"
    sources = [design_list] + list_sources(design_list, source_root) + list_sources(bench_list) + [Path(__file__)]
    # The stamp names the source tree and the newest source seen when the build started
    newest = max((source.stat().st_mtime for source in sources if source.exists()), default=0)
    # Count the testbench's include files too, which no file list names
    newest = max([newest] + [header.stat().st_mtime for header in BENCH_LIST.parent.glob("*.svh")])
    signature = f"{source_root} {newest}" + (" coverage" if coverage else "")
    if binary.exists() and stamp.exists() and stamp.read_text() == signature:
        return binary, "up to date"
    # Take the slot after the longer builds have theirs, because a build's compile joins the jobserver
    # and would otherwise hold every free slot that an earlier start wins
    if turn[0] is not None:
        turn[0].wait()
    token = slots.acquire()
    if turn[1] is not None:
        turn[1].set()
    try:
        return compile_config(config, jobs, source_root, coverage, slots, signature)
    finally:
        slots.release(token)


def compile_config(config, jobs, source_root, coverage, slots, signature):
    """Verilate and compile one configuration. Under a jobserver the C++ compile joins it."""
    directory, top, binary, bench_list, stamp = config_paths(config)
    log = directory / "build.log"
    directory.mkdir(parents=True, exist_ok=True)
    stamp.unlink(missing_ok=True)
    binary.unlink(missing_ok=True)

    # Verilate from the source root with relative paths, so that every copy of the RTL gives
    # the same C++ text for the files its change does not reach
    shared = slots.shared
    command = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-j", "1" if shared else str(jobs),
               "-Mdir", str(directory)]
    if coverage:
        command += COVERAGE_FLAGS
    command += [f"-G{name}={value}" for name, value in CONFIGS[config].items()]
    command += ["-f", "rtl/flg_lsu_sim.f", "-f", str(bench_list.relative_to(ROOT))]
    options = MULTI_HART_OPT if config in OPTIMIZED_CONFIGS else SINGLE_HART_OPT
    env, cache = compile_environment()
    cache_log = directory / "ccache.log"
    cache_log.unlink(missing_ok=True)
    if cache:
        env["CCACHE_STATSLOG"] = str(cache_log)
    make = ["make", "-C", str(directory), "-f", f"V{top}.mk", *([] if shared else ["-j", str(jobs)]), *options, *cache]
    start = time.time()
    with open(log, "w") as output:
        output.write(" ".join(shlex.quote(part) for part in command) + "\n")
        output.flush()
        code, cpu, _ = run_measured(command, output, cwd=source_root)
        if code == 0:
            write_header_sums(directory, f"V{top}", options + (COVERAGE_FLAGS if coverage else []))
            output.write(" ".join(shlex.quote(part) for part in make) + "\n")
            output.flush()
            code, compile_cpu, _ = run_measured(make, output, cwd=source_root, env=env)
            cpu += compile_cpu
    record_job("build", config, "coverage" if coverage else "plain", cpu, time.time() - start)
    if code != 0 or not binary.exists():
        errors = [line for line in log.read_text().splitlines() if line.startswith("%Error") or " error: " in line]
        first = errors[0] if errors else f"the build exited with {code}"
        return None, f"build failed ({first}); see {log}"
    stamp.write_text(signature)
    note = " without ccache, which is not installed"
    if cache:
        compiles = re.split(r"^# ", cache_log.read_text(), flags=re.M)[1:] if cache_log.exists() else []
        hits = sum(1 for entry in compiles if re.search(r"^(direct|preprocessed)_cache_hit$", entry, re.M))
        note = f", {hits} of {len(compiles)} objects from ccache"
    return binary, f"built in {time.time() - start:.0f} s ({cpu:.0f} s CPU){note}"


def coverage_data():
    """Folder of the coverage files: the one make coverage merges, or one inside a mutant's build folder."""
    return COVERAGE_DATA if BUILD_ROOT == ROOT / "build" / "vtop" else BUILD_ROOT / "coverage_data"


def run_test(test, binary, timeout):
    log = BUILD_ROOT / "logs" / f"{test['name']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    knobs = dict(test["knobs"])
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{knobs['seed']}", f"+test={test['scenario']}"]
    # Name the coverage file of a coverage build, which would otherwise write logs/coverage.dat
    if test["config"] in COVERAGE_CONFIGS:
        database = coverage_data() / f"{test['name']}.dat"
        database.parent.mkdir(parents=True, exist_ok=True)
        database.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{database}")
    command += [f"+{name}={value}" for name, value in knobs.items()]
    start = time.time()
    with open(log, "w+", errors="replace") as output:
        output.write(" ".join(shlex.quote(part) for part in command) + "\n")
        output.flush()
        code, cpu, timed_out = run_measured(command, output, timeout=timeout, cwd=ROOT)
        if timed_out:
            output.write(f"\nwall-clock limit of {timeout} s reached\n")
            code = -1
        output.seek(0)
        text = output.read().split("\n", 1)[-1]
    record_job("test", test["config"], test["name"], cpu, time.time() - start)
    passed = code == 0 and re.search(r"^RESULT PASS", text, re.M) is not None
    details = [line for line in text.splitlines() if "ERROR" in line or "%Error" in line or "RESULT FAIL" in line]
    if not passed and not details:
        details = text.strip().splitlines()[-3:]
    if timed_out:
        details.append(f"wall-clock limit of {timeout} s reached")
    targets = [line[len("TARGET "):] for line in text.splitlines() if line.startswith("TARGET ")]
    return passed, time.time() - start, details, targets, code == -1


def run_suite(name, script):
    """Run a unit suite script and return (passed, failed, output lines).

    Under a jobserver the suite's own compiles take their slots from it, beside the slot the suite runs in."""
    env = dict(os.environ)
    if name in COVERAGE_SUITES and BUILD_ROOT == ROOT / "build" / "vtop":
        env["FLG_COVERAGE_DIR"] = str(COVERAGE_DATA)
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with open(BUILD_ROOT / "logs" / f"{name}.log", "w+", errors="replace") as output:
        code, cpu, _ = run_measured(["bash", str(script)], output, cwd=ROOT, env=env)
        output.seek(0)
        lines = output.read().strip().splitlines()
    record_job("suite", "unit", name, cpu, time.time() - start)
    result = subprocess.CompletedProcess(script, code)
    counts = [re.match(r"^(\d+) passed, (\d+) failed$", line) for line in lines]
    counts = [match for match in counts if match]
    if not counts:
        return 0, 1, lines + [f"{name}: no closing count"]
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if result.returncode != 0 and failed == 0:
        failed = 1
    return passed, failed, lines


# Full LQ searches per snoop, summed over every single-hart test that saw snoops
SNOOP_SEARCH_TARGET = 0.25
SNOOP_EVENTS = re.compile(r"^events: \d+ DTLB misses, \d+ L1 misses, (\d+) snoops, (\d+) full LQ searches,", re.M)


def report_snoop_searches(tests, left_out=()):
    """Print each test's full LQ searches per snoop and the sum over all of them.

    Returns False when a log cannot be read or the summed figure is over the target. The
    multi-hart tops do not count the LQ's searches, so only single-hart tests are summed. A listed
    known failure that failed is left out, because its run may have stopped before the counts."""
    total_snoops = total_searches = summed = 0
    lines = []
    readable = True
    for test in tests:
        if test["config"] in MULTI_HART_CONFIGS:
            continue
        if test["name"] in left_out:
            lines.append(f"  {test['name']}: left out, a known failure that failed")
            continue
        log = BUILD_ROOT / "logs" / f"{test['name']}.log"
        match = SNOOP_EVENTS.search(log.read_text(errors="replace")) if log.exists() else None
        if match is None:
            lines.append(f"  {test['name']}: no snoop and search counts in {log}")
            readable = False
            continue
        snoops, searches = int(match.group(1)), int(match.group(2))
        if snoops == 0:
            continue
        total_snoops += snoops
        total_searches += searches
        summed += 1
        lines.append(f"  {test['name']}: {searches} full LQ searches for {snoops} snoops ({searches / snoops:.3f})")
    if not lines:
        return True
    print("full LQ searches per snoop:")
    for line in lines:
        print(line)
    if total_snoops == 0:
        print("  no test saw a snoop")
        return readable
    ratio = total_searches / total_snoops
    met = readable and ratio <= SNOOP_SEARCH_TARGET
    print(f"TARGET full LQ searches per snoop, summed over {summed} tests: {total_searches} for "
          f"{total_snoops} snoops, {ratio:.3f} (target at most {SNOOP_SEARCH_TARGET}){'' if met else ', FAILED'}",
          flush=True)
    return met


# Replays per load behind a slow store producer: the predictor on must bring them to a tenth
SLOW_PRODUCER_TESTS = ("figure_slow_producer", "figure_slow_producer_mdp_off")
SLOW_PRODUCER_REPLAYS = re.compile(r"^TARGET replays per load behind a slow store producer, predictor (on|off): ([0-9.]+)", re.M)
SLOW_PRODUCER_RATIO = 0.1


def report_slow_producer_ratio():
    """Print replays per load with the predictor on against off, and return whether on is at most a
    tenth of off, with the printed line. A log without its figure fails."""
    figures = {}
    for name in SLOW_PRODUCER_TESTS:
        log = BUILD_ROOT / "logs" / f"{name}.log"
        match = SLOW_PRODUCER_REPLAYS.search(log.read_text(errors="replace")) if log.exists() else None
        if match is None:
            line = f"{name}: no replays-per-load figure in {log}"
            print(f"  {line}")
            return False, line
        figures[match.group(1)] = float(match.group(2))
    if set(figures) != {"on", "off"}:
        line = f"the two tests did not give one figure with the predictor on and one with it off: {figures}"
        print(f"  {line}")
        return False, line
    met = figures["on"] <= SLOW_PRODUCER_RATIO * figures["off"]
    line = (f"replays per load behind a slow store producer: {figures['on']:.3f} with the predictor on, "
            f"{figures['off']:.3f} off (on must be at most {SLOW_PRODUCER_RATIO} of off){'' if met else ', FAILED'}")
    print(line, flush=True)
    return met, line


def main():
    global BUILD_ROOT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="run only tests whose name matches this regular expression")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4, help="tests run in parallel")
    # The limit is wide, because make ci runs the tests beside the mutants and coverage, and a hang
    # is caught sooner by the testbench's cycle watchdog
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit per test in seconds")
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    parser.add_argument("--source-root", type=Path, default=ROOT,
                        help="folder whose rtl/ is built (a mutant's copy holds rtl/ and a link to dv/)")
    parser.add_argument("--build-only", action="store_true", help="build the configurations of the chosen tests and exit")
    parser.add_argument("--build-root", type=Path, default=BUILD_ROOT, help="build folder")
    parser.add_argument("--no-units", action="store_true", help="skip the unit suites")
    parser.add_argument("--mutant", action="store_true",
                        help="exit with 3 when a build fails, for the mutant runner")
    parser.add_argument("--coverage", action="store_true",
                        help="run the tests of dv/coverage/tests.txt (or of --only) without the unit suites")
    args = parser.parse_args()
    BUILD_ROOT = args.build_root.resolve()

    tests = read_test_list(TEST_LIST) + read_test_list(MULTI_HART_TEST_LIST)
    if args.coverage and not args.only:
        chosen = read_name_list(COVERAGE_TEST_LIST)
        unknown = sorted(set(chosen) - {test["name"] for test in tests})
        if unknown:
            sys.exit(f"{COVERAGE_TEST_LIST}: not in the test lists: {', '.join(unknown)}")
        tests = [test for test in tests if test["name"] in chosen]
    if args.only:
        tests = [test for test in tests if re.search(args.only, test["name"])]
    known = read_known_failures(KNOWN_FAILURES)
    if args.list:
        for test in tests:
            knobs = " ".join(f"{name}={value}" for name, value in test["knobs"].items())
            print(f"{test['name']:28} {test['config']:8} {test['scenario']:20} {knobs}")
        return 0
    if not tests:
        print(f"no test matches --only {args.only!r}" if args.only else "the test list is empty")
        print("0 passed, 1 failed")
        return 1
    # Drop the coverage files of earlier runs when every test runs, so that make coverage reads only this run's
    if not args.only and not args.coverage and BUILD_ROOT == ROOT / "build" / "vtop":
        shutil.rmtree(COVERAGE_DATA, ignore_errors=True)
    (BUILD_ROOT / "logs").mkdir(parents=True, exist_ok=True)

    slots = JobSlots(args.jobs)
    try:
        return run_all(args, tests, known, slots)
    finally:
        slots.close()


def in_slot(slots, token, function, *arguments):
    """Run function in a slot that the caller has taken, and give the slot back when it ends."""
    try:
        return function(*arguments)
    finally:
        slots.release(token)


def test_order(test):
    """Start the multi-hart tests first, whose litmus loops run longest, then the rest in list order."""
    return {"harts4": 0, "harts2": 1}.get(test["config"], 2)


def run_all(args, tests, known, slots):
    source_root = args.source_root.resolve()
    configs = sorted({test["config"] for test in tests}, key=lambda config: (-BUILD_ORDER.get(config, 0), config))
    print(f"building {len(configs)} configuration(s): {', '.join(configs)}", flush=True)
    # Each build has serial phases, so without a jobserver give every one a little more than its share of the jobs
    build_jobs = max(2, args.jobs // max(1, len(configs)) + 1)
    built = {config: concurrent.futures.Future() for config in configs}
    traced = concurrent.futures.Future()
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=len(configs) + len(UNIT_SUITES) + max(1, args.jobs) + 2)

    # Start the slowest build first
    turns = [threading.Event() for _ in configs]

    def build_config(config):
        binary = None
        index = configs.index(config)
        try:
            binary, message = build(config, build_jobs, source_root, slots, (turns[index - 1] if index else None, turns[index]))
        except Exception as error:
            message = f"build failed ({error})"
        print(f"  {config}: {message}", flush=True)
        built[config].set_result(binary)

    for config in configs:
        pool.submit(build_config, config)

    # Generate the traces that the program tests replay, beside the builds
    def make_traces():
        try:
            jobs = 1 if slots.shared else max(1, min(args.jobs, 4))
            if subprocess.run([sys.executable, str(PROGRAM_TRACES), "--jobs", str(jobs)], cwd=ROOT).returncode != 0:
                print("program traces incomplete, so the program tests without one will fail", flush=True)
        finally:
            traced.set_result(True)

    if not args.build_only and any(test["scenario"] == "program" for test in tests):
        pool.submit(in_slot, slots, slots.acquire(), make_traces)
    else:
        traced.set_result(True)

    if args.build_only or args.mutant:
        binaries = {config: future.result() for config, future in built.items()}
        if args.mutant and any(binary is None for binary in binaries.values()):
            return 3
        if args.build_only:
            return 0 if all(binary is not None for binary in binaries.values()) else 1

    # A coverage run leaves out the unit suites, and make coverage runs the atomics bench itself
    run_units = not args.only and not args.no_units and not args.coverage
    unit_futures = [(name, concurrent.futures.Future()) for name, _ in UNIT_SUITES] if run_units else []
    outcomes = queue.Queue()

    def ready(pending):
        return [test for test in pending if built[test["config"]].done()
                and (test["scenario"] != "program" or traced.done())]

    def run_one(test, binary):
        try:
            outcomes.put((test, run_test(test, binary, args.timeout)))
        except Exception as error:
            outcomes.put((test, (False, 0.0, [f"runner error: {error}"], [], False)))

    def run_unit(future, name, script):
        try:
            future.set_result(run_suite(name, script))
        except Exception as error:
            future.set_result((0, 1, [f"{name}: runner error: {error}"]))

    # Start the unit suites first, then each test in a free slot once its build is done
    def start_tests():
        for (name, future), (_, script) in zip(unit_futures, UNIT_SUITES):
            pool.submit(in_slot, slots, slots.acquire(), run_unit, future, name, script)
        pending = sorted(tests, key=test_order)
        while pending:
            if not ready(pending):
                waiting = {built[test["config"]] for test in pending} | {traced}
                concurrent.futures.wait([future for future in waiting if not future.done()],
                                        return_when=concurrent.futures.FIRST_COMPLETED)
                continue
            token = slots.acquire()
            test = ready(pending)[0]
            pending.remove(test)
            binary = built[test["config"]].result()
            if binary is None:
                slots.release(token)
                outcomes.put((test, None))
            else:
                pool.submit(in_slot, slots, token, run_one, test, binary)

    threading.Thread(target=start_tests, daemon=True).start()

    # Report each test as it ends
    results = {}
    failures = {}
    targets = []
    wall_clock_limited = []
    width = len(str(len(tests)))
    for finished in range(1, len(tests) + 1):
        test, outcome = outcomes.get()
        if outcome is None:
            results[test["name"]] = False
            failures[test["name"]] = ["not built"]
            print(f"[{finished:{width}}/{len(tests)}] FAIL  {test['name']} ({test['config']}): not built", flush=True)
            continue
        passed, seconds, details, test_targets, timed_out = outcome
        results[test["name"]] = passed
        failures[test["name"]] = [] if passed else details
        if timed_out:
            wall_clock_limited.append(test["name"])
        targets += [f"{test['name']}: {line}" for line in test_targets]
        state = "PASS" if passed else ("KNOWN" if listed_failure(test["name"], details, known) else "FAIL")
        print(f"[{finished:{width}}/{len(tests)}] {state:5} {test['name']} ({test['config']}, {seconds:.1f} s)", flush=True)
        if state == "FAIL" and test["name"] in known:
            listed = ", ".join(f'"{text}"' for text in known[test["name"]]["texts"])
            print(f"        listed as a known failure, but an error line shows none of {listed}", flush=True)
        if not passed:
            for line in details[:4]:
                print(f"        {line.strip()}", flush=True)

    if targets:
        print("measured targets:")
        for line in targets:
            print(f"  {line}")

    # Fail the summed snoop figure as a test of its own, on a run of the whole list only
    ran = [test for test in tests if test["name"] in results]
    if any(test["config"] not in MULTI_HART_CONFIGS for test in ran) and not args.coverage:
        met = report_snoop_searches(ran, {name for name, result in results.items()
                                          if not result and listed_failure(name, failures[name], known)})
        if args.only:
            print("  the summed figure of a run with --only is printed, not held to the target")
        else:
            results["figure_snoop_sum"] = met

    # Hold the predictor's replay figure against the figure with it off, as a result of its own
    if all(name in results for name in SLOW_PRODUCER_TESTS):
        results["figure_slow_producer_ratio"], line = report_slow_producer_ratio()
        failures["figure_slow_producer_ratio"] = [line]

    # Collect the unit suites, each with its own closing count
    unit_passed = unit_failed = 0
    for name, future in unit_futures:
        print(f"unit suite {name}:", flush=True)
        suite_passed, suite_failed, lines = future.result()
        for line in lines:
            print(f"  {line}", flush=True)
        unit_passed += suite_passed
        unit_failed += suite_failed
    pool.shutdown()

    passed = [name for name, result in results.items() if result]
    known_failed = [name for name, result in results.items()
                    if not result and listed_failure(name, failures.get(name, []), known)]
    failed = [name for name, result in results.items() if not result and name not in known_failed]
    fixed = [name for name in passed if name in known]
    if known_failed:
        print(f"{len(known_failed)} known failure(s), not counted:")
        for name in sorted(known_failed):
            print(f"  {name}: {known[name]['reason']}")
    if fixed:
        print(f"listed as known failures but passed: {', '.join(sorted(fixed))}")
    if unit_failed:
        print(f"unit suites: {unit_failed} failed")
    if args.mutant and failed and set(failed) <= set(wall_clock_limited):
        print(f"{len(passed)} passed, {len(failed)} failed")
        return 4
    print(f"{len(passed) + unit_passed} passed, {len(failed) + unit_failed} failed")
    return 1 if failed or unit_failed else 0


if __name__ == "__main__":
    sys.exit(main())

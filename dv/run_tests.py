#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator testbenches
# =============================================================================
"""Builds each testbench once per parameter set and runs its tests.

Every testbench folder dv/tb/<name>/ holds files.f (sources, relative to the
folder) and tests.txt, one test a line: name, point, then plusargs. The
tests named in dv/regress.txt run only with --suite regress, with the
plusargs given there. A test passes only when the simulator exits 0, prints
"TEST PASSED checks=N" with N above zero, and prints no error. A build
failure or a time-out fails every test it touches. Tests named in
dv/known_failures.txt run and are reported, but do not fail the run.

Points that give a testbench top the same parameter values share one build.
Builds and simulations share one pool of CPU slots. A test starts as soon as
its build is done, and the longest chains (build plus longest test) start
first. Durations come from the last run in the same build folder, else from
dv/test_durations.txt, else from a guess by point and source size. With
--coverage every build carries line, branch and cover point instrumentation
and every test writes <test>.dat next to its log, and <test>.reset.dat with
the counts at its first reset. run.json in the build folder records the run
for scripts/coverage.py.
"""

import argparse
import hashlib
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"
COVER_BIND = ROOT / "dv" / "cover" / "inv_cover_points.sv"
sys.path.insert(0, str(ROOT / "scripts"))
import flist  # noqa: E402

POINTS = {
    "min": {"NUM_BANKS": 2, "BANK_ENTRIES": 1024, "TCAM_ENTRIES": 64, "TCAM_SLICE_BITS": 8},
    "default": {"NUM_BANKS": 4, "BANK_ENTRIES": 8192, "TCAM_ENTRIES": 512, "TCAM_SLICE_BITS": 8},
    "max": {"NUM_BANKS": 8, "BANK_ENTRIES": 16384, "TCAM_ENTRIES": 2048, "TCAM_SLICE_BITS": 8},
    "slice4": {"NUM_BANKS": 4, "BANK_ENTRIES": 8192, "TCAM_ENTRIES": 512, "TCAM_SLICE_BITS": 4},
    "na": {},
}

PASS_RE = re.compile(r"^TEST PASSED checks=(\d+)\s*$", re.M)
ERROR_RE = re.compile(r"(%Error|%Fatal|Assertion failed|assertion .* failed|TEST FAILED)", re.I)

DURATIONS = ROOT / "dv" / "test_durations.txt"
REGRESS = ROOT / "dv" / "regress.txt"

# Guesses for work that neither the build folder nor dv/test_durations.txt
# has a duration for. Durations only order the work, never decide a result.
POINT_WEIGHT = {"na": 1.0, "min": 1.5, "slice4": 2.5, "default": 2.5, "max": 3.0}
BUILD_GUESS = 60.0
TEST_GUESS = 20.0

# The compiler of a top-level testbench build peaks at about 4.4 GB with
# the programmable parser, beside Verilator's own 1.2 GB, so at most one
# such build a HEAVY_BUILD_GB of memory runs at once. Eight of them side by
# side ran a machine of 24 GB out of memory.
HEAVY_TBS = ("fce_nic", "fce_lookup")
HEAVY_BUILD_GB = 6

# Testbenches of the reference model alone hold no RTL, so they have no
# line of rtl/ to count and no unit to take a reset snapshot of. --coverage
# builds them without instrumentation, and run.json marks their tests.
MODEL_ONLY_TBS = ("parse_model",)


def heavy_build_limit():
    """Top-level builds that fit the machine's memory at once."""
    with open("/proc/meminfo") as handle:
        total_kb = int(handle.readline().split()[1])
    return max(1, int(total_kb / (1 << 20) // HEAVY_BUILD_GB))


# Without C++ optimization (-O0) a model compiles in about half the CPU time
# and simulates about seven times slower (exact_path at the minimum point), so
# a build whose recorded tests are all short is compiled that way.
O0_COMPILE_SHARE = 0.5
O0_SLOWDOWN = 7.0


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
def read_regress():
    """Tests of dv/regress.txt: tb/test/point, then the plusargs that make
    regress runs it with."""
    entries = {}
    if REGRESS.exists():
        for number, line in enumerate(REGRESS.read_text().splitlines(), 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if fields[0].count("/") != 2 or fields[0] in entries:
                raise SystemExit(f"{REGRESS.relative_to(ROOT)}:{number}: bad or repeated test '{fields[0]}'")
            entries[fields[0]] = fields[1:]
    return entries


def read_lines():
    """Every tests.txt line as (tb, name, point, plusargs)."""
    lines = []
    for tests_file in sorted(TB_DIR.glob("*/tests.txt")):
        tb = tests_file.parent.name
        for line in tests_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2:
                raise SystemExit(f"{tests_file}: no point in line '{line}'")
            if fields[1] not in POINTS:
                raise SystemExit(f"{tests_file}: unknown point {fields[1]}")
            lines.append((tb, fields[0], fields[1], fields[2:]))
    return lines


def read_tests(only, suite="test"):
    """Tests of one suite. make test runs every tests.txt line but those
    listed in dv/regress.txt, and make regress runs every line, those listed
    with the plusargs of their regress.txt line, and the tests that
    regress.txt adds."""
    regress = read_regress()
    tests = []
    for tb, name, point, plusargs in read_lines():
        full = f"{tb}/{name}/{point}"
        if full in regress:
            if suite == "test":
                regress.pop(full)
                continue
            plusargs = regress.pop(full)
        if only and not any(re.search(pattern, full) for pattern in only):
            continue
        tests.append((tb, name, point, plusargs))

    # the rest are added tests, each running a test of its testbench
    names = {(tb, name) for tb, name, _, _ in read_lines()}
    for full, plusargs in regress.items():
        tb, name, point = full.split("/")
        runs = [arg[len("+test="):] for arg in plusargs if arg.startswith("+test=")]
        if point not in POINTS or len(runs) != 1 or (tb, runs[0]) not in names:
            raise SystemExit(f"{REGRESS.relative_to(ROOT)}: {full} is in no tests.txt and "
                             "names no test of its testbench with +test=")
        if suite == "regress" and (not only or any(re.search(pattern, full) for pattern in only)):
            tests.append((tb, name, point, plusargs))
    return tests


def read_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def source_digest():
    """Digest of every file under rtl/ and dv/, so coverage data can be
    matched to the tree that produced it."""
    digest = hashlib.sha256()
    for folder in ("rtl", "dv"):
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


def top_parameters(tb):
    """Names of the point parameters that the testbench top declares."""
    top = TB_DIR / tb / f"tb_{tb}.sv"
    text = top.read_text() if top.exists() else ""
    names = set()
    for param in POINTS["default"]:
        if re.search(rf"\bparameter\b[^;=]*\b{param}\s*=", text):
            names.add(param)
    return names


def source_size(tb):
    """Size of a testbench's sources relative to a mid-sized unit, used to
    guess build and run times before any are recorded."""
    files = {"files": [], "incdirs": [], "defines": []}
    flist.expand(str(TB_DIR / tb / "files.f"), str(TB_DIR / tb), files, [])
    return sum(os.path.getsize(path) for path in files["files"]) / 150e3


def build_key(tb, point):
    declared = top_parameters(tb)
    return tb, tuple(sorted((param, value) for param, value in POINTS[point].items()
                            if param in declared))


# -----------------------------------------------------------------------------
# Processes
# -----------------------------------------------------------------------------
RUNNING = set()


def stop_all(signum, frame):
    """Ends the builds and simulations in flight, each in its own group."""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(f"stopped by signal {signum}")


def execute(cmd, cwd, log, timeout, env=None, grace=0):
    """Runs cmd in its own process group with its output in log. Returns the
    exit code (None on a time-out), wall seconds and the CPU seconds of the
    process and its children. With a grace period a time-out sends SIGTERM
    first, so that a nested runner can stop the groups it started itself."""
    start = time.time()
    expired = threading.Event()
    finished = threading.Event()
    with open(log, "w") as handle:
        proc = subprocess.Popen(cmd, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True)

        def expire():
            expired.set()
            for sig in (signal.SIGTERM, signal.SIGKILL) if grace else (signal.SIGKILL,):
                try:
                    os.killpg(proc.pid, sig)
                except ProcessLookupError:
                    pass
                if finished.wait(grace):
                    break

        RUNNING.add(proc.pid)
        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        finally:
            finished.set()
            timer.cancel()
            RUNNING.discard(proc.pid)
        proc.returncode = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        with open(log, "a") as handle:
            handle.write(f"\nTIMEOUT after {timeout} s\n")
        return None, time.time() - start, usage.ru_utime + usage.ru_stime
    return proc.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def coverage_config(tb, out):
    """Writes a Verilator configuration that leaves the testbench files out of
    line coverage. They are not counted, and their points would only slow
    the simulation."""
    files = {"files": [], "incdirs": [], "defines": []}
    missing = []
    flist.expand(str(TB_DIR / tb / "files.f"), str(TB_DIR / tb), files, missing)
    rtl_names = {path.name for path in (ROOT / "rtl").rglob("*.sv")}
    lines = ["`verilator_config"]
    for path in files["files"]:
        path = pathlib.Path(path)
        if not path.is_relative_to(ROOT / "rtl") and path.name not in rtl_names:
            lines.append(f'coverage_off -file "*/{path.name}"')
    config = out / "coverage_off.vlt"
    config.write_text("\n".join(lines) + "\n")
    return config


def build(tb, params, out, coverage, build_jobs, timeout, unoptimized=False):
    obj = out / "obj"
    top = f"tb_{tb}"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", str(build_jobs),
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT",
           "--top-module", top, "-Mdir", str(obj), "-o", top]
    # -O1 in place of Verilator's -Os, because the top testbenches then
    # compile in slightly less CPU time and simulate about 15% faster
    cmd += ["-MAKEFLAGS", "OPT_FAST=-O0" if unoptimized else "OPT_FAST=-O1"]
    # absolute source paths, because testbenches find their case files from
    # `__FILE__ while they run in the build folder
    cmd += ["-F", str(TB_DIR / tb / "files.f")]
    if coverage:
        out.mkdir(parents=True, exist_ok=True)
        cmd += ["--coverage-line", "--coverage-user", "-DINV_COVERAGE",
                str(coverage_config(tb, out)), str(COVER_BIND)]
    for param, value in params:
        cmd.append(f"-G{param}={value}")

    # A folder built with other options is cleared first, because make would
    # keep objects compiled with the old defines.
    stamp = obj / "build_command.txt"
    wanted = " ".join(cmd[:4] + cmd[6:])
    if obj.exists() and (not stamp.exists() or stamp.read_text() != wanted):
        shutil.rmtree(obj)
    out.mkdir(parents=True, exist_ok=True)
    binary = obj / top
    if binary.exists():
        binary.unlink()
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", str(out.parent / "ccache"))
    code, seconds, cpu = execute(cmd, ROOT, out / "build.log", timeout, env)
    ok = code == 0 and binary.exists()

    # Only the binary runs, so the generated C++, the objects and the
    # precompiled headers (about 250 MB a build) go once it links. A rebuild
    # compiles again, mostly from ccache.
    if ok:
        for path in obj.iterdir():
            if path == binary:
                continue
            if path.is_dir():
                shutil.rmtree(path)
            else:
                path.unlink()
        stamp.write_text(wanted)
    return ok, seconds, cpu


def run(tb, name, plusargs, obj, out, seed_base, timeout, coverage):
    binary = obj / f"tb_{tb}"
    log = out / f"{name}.log"
    data = out / f"{name}.dat"
    reset_data = out / f"{name}.reset.dat"
    out.mkdir(parents=True, exist_ok=True)
    for stale in (log, data, reset_data):
        if stale.exists():
            stale.unlink()
    # A test line may name the test and the seed of the random start state
    # itself, for a second run of one test under another label.
    cmd = [str(binary)]
    if not any(arg.startswith("+test=") for arg in plusargs):
        cmd.append(f"+test={name}")
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        cmd.append(f"+verilator+seed+{seed_base}")
    cmd.append("+verilator+rand+reset+2")
    if coverage:
        cmd.append(f"+verilator+coverage+file+{data.name}")
        cmd.append(f"+coverage_reset_file={reset_data.name}")
    cmd += plusargs
    code, seconds, cpu = execute(cmd, out, log, timeout)
    text = log.read_text(errors="replace")
    match = PASS_RE.search(text)
    passed = (code == 0 and match is not None and int(match.group(1)) > 0
              and not ERROR_RE.search(text))
    return passed, log, seconds, cpu


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------
class Pool:
    """CPU slots shared by builds and simulations, one slot each. A build
    compiles with one process while other builds wait and with --build-jobs
    once slots are spare. Ready work starts longest chain first, except that
    a heavy build waits while heavy_limit of them run."""

    def __init__(self, slots, heavy_limit):
        self.slots = slots
        self.free = slots
        self.ready = []
        self.lock = threading.Condition()
        self.active = 0
        self.heavy_limit = heavy_limit
        self.heavy_active = 0

    def add(self, priority, jobs, action, heavy=False):
        with self.lock:
            self.ready.append((priority, jobs, action, heavy))
            self.ready.sort(key=lambda item: -item[0])
            self.lock.notify_all()

    def run(self, pending):
        """pending() tells how many tasks are still to be added later."""
        threads = []
        while True:
            with self.lock:
                while True:
                    eligible = [index for index, item in enumerate(self.ready)
                                if not item[3] or self.heavy_active < self.heavy_limit]
                    if eligible and self.free > 0:
                        break
                    if not self.ready and self.active == 0 and pending() == 0:
                        for thread in threads:
                            thread.join()
                        return
                    self.lock.wait()
                priority, jobs, action, heavy = self.ready.pop(eligible[0])
                # one compiler per build while builds wait for slots or no
                # slot is spare, so that builds do not oversubscribe the
                # cores and memory
                waiting = sum(1 for item in self.ready if item[1] > 1)
                if jobs > 1 and (self.free < 2 or waiting >= self.free):
                    jobs = 1
                self.free -= 1
                self.active += 1
                self.heavy_active += heavy

            def work(action=action, jobs=jobs, heavy=heavy):
                try:
                    action(jobs)
                finally:
                    with self.lock:
                        self.free += 1
                        self.active -= 1
                        self.heavy_active -= heavy
                        self.lock.notify_all()

            thread = threading.Thread(target=work, daemon=True)
            threads.append(thread)
            thread.start()


def read_durations():
    """CPU seconds per build and test from the committed list."""
    recorded = {"build": {}, "test": {}}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 3 and fields[0] in recorded:
                recorded[fields[0]][fields[1]] = float(fields[2])
    return recorded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("only", nargs="*", help="regular expressions on tb/test/point")
    parser.add_argument("--build-root", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="CPU slots shared by builds and simulations")
    parser.add_argument("--suite", choices=("test", "regress"), default="test",
                        help="test leaves out the tests of dv/regress.txt, regress runs them")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="compiler processes per build when slots are spare")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=2400, help="seconds per build")
    parser.add_argument("--heavy-builds", type=int, default=0,
                        help="top-level builds at once, 0 for one a HEAVY_BUILD_GB of memory")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument for line, branch and cover point coverage")
    parser.add_argument("--optimize", choices=("auto", "always"), default="auto",
                        help="auto compiles builds with only short recorded tests at -O0")
    parser.add_argument("--save-durations", action="store_true",
                        help="write the CPU seconds of this run to dv/test_durations.txt")
    args = parser.parse_args()

    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)
    tests = read_tests(args.only, args.suite)
    known = read_known()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    build_root = pathlib.Path(args.build_root).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    started = time.time()
    manifest_path = build_root / "run.json"
    if manifest_path.exists():
        manifest_path.unlink()
    digest = source_digest()

    # CPU seconds of earlier runs: the committed list, then this folder's own
    history = read_durations()
    history_path = build_root / "durations.json"
    try:
        for kind, values in json.loads(history_path.read_text()).items():
            history.setdefault(kind, {}).update(values)
    except (OSError, ValueError):
        pass

    # one build per testbench and parameter set, in the folder of its first point
    builds = {}
    for tb, name, point, plusargs in tests:
        key = build_key(tb, point)
        entry = builds.setdefault(key, {"tb": tb, "params": key[1], "points": [], "tests": [],
                                        "out": build_root / f"{tb}_{point}"})
        if point not in entry["points"]:
            entry["points"].append(point)
        entry["tests"].append((name, point, plusargs))

    sizes = {tb: source_size(tb) for tb, _, _, _ in tests}

    def build_guess(entry):
        label = f"{entry['tb']}/{entry['points'][0]}"
        guess = BUILD_GUESS * POINT_WEIGHT[entry["points"][0]] * sizes[entry["tb"]]
        return history["build"].get(label, guess)

    def test_guess(tb, name, point):
        guess = TEST_GUESS * POINT_WEIGHT[point] * sizes[tb]
        return history["test"].get(f"{tb}/{name}/{point}", guess)

    pool = Pool(max(1, args.jobs), args.heavy_builds or heavy_build_limit())
    lock = threading.Lock()
    results = []
    build_times = []
    unoptimized_builds = set()
    unoptimized_tests = set()
    errors = {}
    remaining = [len(builds)]

    # An exception in a build or a test (a full disk, a missing file) fails
    # that build and its tests, or that test, and the run goes on. Such a
    # failure is never counted as a known one.
    def start_tests(entry, ok, error):
        obj = entry["out"] / "obj"
        for name, point, plusargs in entry["tests"]:
            tb = entry["tb"]
            out = build_root / f"{tb}_{point}"
            if not ok:
                with lock:
                    results.append((tb, name, point, False, entry["out"] / "build.log", 0.0, 0.0))
                    if error:
                        errors[f"{tb}/{name}/{point}"] = "build " + error
                continue

            def action(granted, tb=tb, name=name, point=point, plusargs=plusargs, out=out):
                error = ""
                try:
                    passed, log, seconds, cpu = run(tb, name, plusargs, obj, out, 1, args.timeout,
                                                    args.coverage and tb not in MODEL_ONLY_TBS)
                except Exception as exc:
                    passed, log, seconds, cpu = False, out / f"{name}.log", 0.0, 0.0
                    error = f"{type(exc).__name__}: {exc}"
                with lock:
                    results.append((tb, name, point, passed, log, seconds, cpu))
                    if error:
                        errors[f"{tb}/{name}/{point}"] = error
                print(f"done  {tb}/{name}/{point} {'passed' if passed else 'failed'} "
                      f"({seconds:.1f} s, {cpu:.1f} s CPU){' ' + error if error else ''}", flush=True)

            pool.add(test_guess(tb, name, point), 1, action)

    def short_tests(entry):
        """True when every test of the build has a recorded duration and all
        together would lose less to -O0 than the build saves."""
        label = f"{entry['tb']}/{entry['points'][0]}"
        names = [f"{entry['tb']}/{name}/{point}" for name, point, _ in entry["tests"]]
        if label not in history["build"] or any(name not in history["test"] for name in names):
            return False
        total = sum(history["test"][name] for name in names)
        return total * (O0_SLOWDOWN - 1) < O0_COMPILE_SHARE * history["build"][label]

    for key, entry in builds.items():
        longest = max(test_guess(entry["tb"], name, point) for name, point, _ in entry["tests"])

        def action(granted, entry=entry):
            label = f"{entry['tb']}/{entry['points'][0]}"
            ok, seconds, cpu, unoptimized, error = False, 0.0, 0.0, False, ""
            try:
                unoptimized = args.optimize == "auto" and short_tests(entry)
                ok, seconds, cpu = build(entry["tb"], entry["params"], entry["out"],
                                         args.coverage and entry["tb"] not in MODEL_ONLY_TBS,
                                         granted, args.build_timeout, unoptimized)
            except Exception as exc:
                ok, error = False, f"{type(exc).__name__}: {exc}"

            # the count goes down whatever happens, or the pool would wait on it
            try:
                shared = f" shared by {'/'.join(entry['points'])}" if len(entry["points"]) > 1 else ""
                print(f"build {label}: {'ok' if ok else 'FAILED'} ({seconds:.0f} s, "
                      f"{cpu:.0f} s CPU, -j {granted}{', -O0' if unoptimized else ''}){shared}"
                      f"{' ' + error if error else ''}", flush=True)
                with lock:
                    build_times.append((label, ok, seconds, cpu, granted))
                    if unoptimized:
                        unoptimized_builds.add(label)
                        for name, point, _ in entry["tests"]:
                            unoptimized_tests.add(f"{entry['tb']}/{name}/{point}")
                start_tests(entry, ok, error)
            finally:
                with lock:
                    remaining[0] -= 1

        pool.add(build_guess(entry) + longest, args.build_jobs, action, entry["tb"] in HEAVY_TBS)

    pool.run(lambda: remaining[0])

    # a selected test without a result fails
    reported = {(tb, name, point) for tb, name, point, *_ in results}
    for tb, name, point, _ in tests:
        if (tb, name, point) not in reported:
            results.append((tb, name, point, False, build_root / f"{tb}_{point}" / f"{name}.log", 0.0, 0.0))
            errors.setdefault(f"{tb}/{name}/{point}", "no result")

    # report
    passed = failed = expected = 0
    records = []
    for tb, name, point, ok, log, seconds, cpu in sorted(results):
        full = f"{tb}/{name}/{point}"
        if ok:
            status = "PASS"
            passed += 1
        elif full in known and full not in errors:
            status = "KNOWN"
            expected += 1
        else:
            status = "FAIL"
            failed += 1
        shown = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
        print(f"{status:5} {full} ({seconds:.1f} s) {shown}"
              f"{': ' + errors[full] if full in errors else ''}")
        counted = args.coverage and tb not in MODEL_ONLY_TBS
        records.append({"test": full, "status": status, "seconds": round(seconds, 1),
                        "cpu": round(cpu, 1), "log": str(log), "model_only": tb in MODEL_ONLY_TBS,
                        "data": str(log.with_suffix(".dat")) if counted else None,
                        "reset_data": str(log.with_suffix(".reset.dat")) if counted else None})
        # durations are kept as if optimized, so that the choice stays stable
        if ok:
            factor = 1.0 / O0_SLOWDOWN if full in unoptimized_tests else 1.0
            history["test"][full] = round(cpu * factor, 1)
    for label, ok, seconds, cpu, granted in build_times:
        if ok:
            factor = 1.0 / O0_COMPILE_SHARE if label in unoptimized_builds else 1.0
            history["build"][label] = round(cpu * factor, 1)
    selected = {f"{tb}/{name}/{point}" for tb, name, point, _ in tests}
    for full, reason in sorted(known.items()):
        if full in selected:
            print(f"known issue: {full}: {reason}")

    total = time.time() - started
    slowest = sorted(results, key=lambda item: -item[5])[:10]
    print("slowest tests: " + ", ".join(f"{tb}/{name}/{point} {seconds:.0f} s"
                                        for tb, name, point, _, _, seconds, _ in slowest))
    print(f"builds: {len(build_times)}, {sum(item[2] for item in build_times):.0f} s wall, "
          f"{sum(item[3] for item in build_times):.0f} s CPU; tests: {len(results)}, "
          f"{sum(item[5] for item in results):.0f} s wall, {sum(item[6] for item in results):.0f} s CPU; "
          f"total {total:.0f} s on {args.jobs} slots")

    manifest = {"suite": args.suite, "coverage": args.coverage, "filter": args.only, "digest": digest,
                "seconds": round(total, 1), "jobs": args.jobs, "tests": records,
                "builds": [{"build": label, "ok": ok, "seconds": round(seconds, 1),
                            "cpu": round(cpu, 1), "jobs": granted}
                           for label, ok, seconds, cpu, granted in sorted(build_times)]}
    # a run whose record cannot be written fails, and leaves no partial record
    try:
        manifest_path.write_text(json.dumps(manifest, indent=1) + "\n")
        history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
        if args.save_durations:
            lines = ["# " + "=" * 77,
                     "# test_durations.txt : CPU seconds per build and test",
                     "# " + "=" * 77,
                     "# Written by dv/run_tests.py --save-durations. The runner starts the",
                     "# longest work first and compiles a build whose tests are all short",
                     "# at -O0. An entry that is missing or out of date changes only that",
                     "# order and that choice, never a result."]
            for kind in ("build", "test"):
                for label, value in sorted(history[kind].items()):
                    lines.append(f"{kind:5} {label:48} {value:8.1f}")
            DURATIONS.write_text("\n".join(lines) + "\n")
    except OSError as exc:
        print(f"run record not written: {exc}")
        manifest_path.unlink(missing_ok=True)
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator testbenches
# =============================================================================
"""Builds each (testbench, point) pair once and runs its tests.

Every testbench folder dv/tb/<name>/ holds files.f (sources, relative to the
folder) and tests.txt, one test a line: name, point, then plusargs. A test
passes only when the simulator exits 0, prints "TEST PASSED checks=N" with N
above zero, and prints no error. Tests named in dv/known_failures.txt run
and are reported, but do not fail the run.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"

POINTS = {
    "min": {"NUM_BANKS": 2, "BANK_ENTRIES": 1024, "TCAM_ENTRIES": 64, "TCAM_SLICE_BITS": 8},
    "default": {"NUM_BANKS": 4, "BANK_ENTRIES": 8192, "TCAM_ENTRIES": 512, "TCAM_SLICE_BITS": 8},
    "max": {"NUM_BANKS": 8, "BANK_ENTRIES": 16384, "TCAM_ENTRIES": 2048, "TCAM_SLICE_BITS": 8},
    "slice4": {"NUM_BANKS": 4, "BANK_ENTRIES": 8192, "TCAM_ENTRIES": 512, "TCAM_SLICE_BITS": 4},
    "na": {},
}

PASS_RE = re.compile(r"^TEST PASSED checks=(\d+)\s*$", re.M)
ERROR_RE = re.compile(r"(%Error|%Fatal|Assertion failed|assertion .* failed|TEST FAILED)", re.I)


def read_tests(only):
    tests = []
    for tests_file in sorted(TB_DIR.glob("*/tests.txt")):
        tb = tests_file.parent.name
        for line in tests_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            name, point, plusargs = fields[0], fields[1], fields[2:]
            if point not in POINTS:
                raise SystemExit(f"{tests_file}: unknown point {point}")
            full = f"{tb}/{name}/{point}"
            if only and not any(re.search(pattern, full) for pattern in only):
                continue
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


def build(tb, point, build_root, coverage):
    out = build_root / f"{tb}_{point}"
    out.mkdir(parents=True, exist_ok=True)
    top = f"tb_{tb}"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT",
           "--top-module", top, "-Mdir", str(out / "obj"), "-o", top,
           "-F", str(TB_DIR / tb / "files.f")]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", "-DINV_COVERAGE"]
    for param, value in POINTS[point].items():
        cmd.append(f"-G{param}={value}")
    log = out / "build.log"
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, out, time.time() - start


def run(tb, name, point, plusargs, out, seed_base, timeout):
    binary = out / "obj" / f"tb_{tb}"
    log = out / f"{name}.log"
    cmd = [str(binary), f"+test={name}", f"+verilator+seed+{seed_base}",
           "+verilator+rand+reset+2", f"+verilator+coverage+file+{name}.dat"] + plusargs
    start = time.time()
    try:
        result = subprocess.run(cmd, cwd=out, capture_output=True, text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += "\nTIMEOUT\n"
        code = -1
    log.write_text(text)
    match = PASS_RE.search(text)
    passed = code == 0 and match is not None and int(match.group(1)) > 0 and not ERROR_RE.search(text)
    return passed, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("only", nargs="*", help="regular expressions on tb/test/point")
    parser.add_argument("--build-root", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()

    tests = read_tests(args.only)
    known = read_known()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    build_root = pathlib.Path(args.build_root).resolve()
    if args.coverage:
        build_root = build_root.parent / "cov"

    pairs = sorted({(tb, point) for tb, _, point, _ in tests})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {pool.submit(build, tb, point, build_root, args.coverage): (tb, point) for tb, point in pairs}
        for job in concurrent.futures.as_completed(jobs):
            ok, out, seconds = job.result()
            built[jobs[job]] = (ok, out)
            print(f"build {jobs[job][0]}/{jobs[job][1]}: {'ok' if ok else 'FAILED'} ({seconds:.0f} s)", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs * 2)) as pool:
        jobs = {}
        for tb, name, point, plusargs in tests:
            ok, out = built[(tb, point)]
            if not ok:
                results.append((tb, name, point, False, out / "build.log", 0.0))
                continue
            jobs[pool.submit(run, tb, name, point, plusargs, out, 1, args.timeout)] = (tb, name, point)
        for job in concurrent.futures.as_completed(jobs):
            tb, name, point = jobs[job]
            passed, log, seconds = job.result()
            results.append((tb, name, point, passed, log, seconds))

    passed = failed = expected = 0
    for tb, name, point, ok, log, seconds in sorted(results):
        full = f"{tb}/{name}/{point}"
        if ok:
            status = "PASS"
            passed += 1
        elif full in known:
            status = "KNOWN"
            expected += 1
        else:
            status = "FAIL"
            failed += 1
        print(f"{status:5} {full} ({seconds:.1f} s) {log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}")
    for full, reason in sorted(known.items()):
        print(f"known issue: {full}: {reason}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

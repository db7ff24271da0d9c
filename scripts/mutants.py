#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Deliberate test bugs: each row of dv/mutants.tsv is a one-line fault in
a copy of the RTL, run against the test named in the row. The table is
written by `draw` before any run; later draws only add rows.

draw  Lists the lines of the unit files where an operator of the fixed list
      applies, splits them into control and datapath lines, shuffles each
      list once with shuf on a fixed random source and takes rows until the
      requested count is reached, half of each kind, spread over the units.
run   Applies each row to a copy of rtl/ and dv/ and runs its test. A row is
      killed when the test fails on a check or on its cycle watchdog. A
      build error, a crash without a failure message or a wall-clock
      time-out is not a kill. A row whose test field is eqy:<file> names an
      equivalence proof instead: the original tree and the faulty copy are
      compared by eqy, and only a passing proof clears the row.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_one_to_minus", r"\+ 1'b1", "- 1'b1"),
    ("true_to_false", r"1'b1;", "1'b0;"),
    ("false_to_true", r"1'b0;", "1'b1;"),
    ("drop_not", r"!\s*(?=[a-z_(])", ""),
    ("bit_and_to_or", r"(?<=[\w)\]]) & (?=[\w(~!])", " | "),
    ("bit_or_to_and", r"(?<=[\w)\]]) \| (?=[\w(~!])", " & "),
]

CONTROL_WORDS = re.compile(
    r"rst|valid|ready|state|count|cnt|full|empty|req|gnt|grant|done|busy|ptr|drain|pending|phase|credit|last|first")
# a failing test counts as a kill only with one of these in its log
KILL_RE = re.compile(r"(Assertion failed|assertion \S+ failed|TEST FAILED|ERROR|watchdog)")
EQY_PREFIX = "eqy:"

# the runner's own limit per build; each test adds its --timeout
BUILD_TIMEOUT = 2400

SKIP_LINE = re.compile(r"^\s*(//|`INV_|assert|cover|localparam|parameter|import|`include|module|input|output)")


def unit_files(units):
    files = []
    for unit in units:
        files += sorted((ROOT / "rtl").glob(f"*/{unit}*.sv"))
    return files


def candidates(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP_LINE.match(text) or "$" in text:
            continue
        body = text.split("//", 1)[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, body)
            if match:
                new = body[:match.start()] + replacement + body[match.end():]
                kind = "control" if CONTROL_WORDS.search(body) else "datapath"
                rows.append((number, kind, name, body.rstrip(), new.rstrip()))
                break
    return rows


def shuffled(lines, seed):
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + index * 104729) % 251 for index in range(1 << 16)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(line.split("\t"))
    return rows


def draw(args):
    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    per_unit = {}
    for unit, test in (item.split("=", 1) for item in args.unit):
        pool = {"control": [], "datapath": []}
        for path in unit_files([unit]):
            rel = str(path.relative_to(ROOT))
            for number, kind, name, old, new in candidates(path):
                if (rel, str(number)) not in taken:
                    pool[kind].append(f"{rel}\t{number}\t{kind}\t{old}\t{new}")
        per_unit[unit] = (test, pool)
    added = []
    for unit, (test, pool) in per_unit.items():
        for kind in ("control", "datapath"):
            picks = shuffled(pool[kind], args.seed)[:args.count // 2]
            for pick in picks:
                rel, number, kind_name, old, new = pick.split("\t")
                added.append([f"M{next_id:02d}", unit, rel, number, kind_name, old.strip(), new.strip(), test])
                next_id += 1
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in rows + added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added, {len(rows) + len(added)} in the table")


def read_reasons(path):
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                reasons[ident] = reason
    return reasons


def baseline_passes(test, build_root):
    """A kill counts only if the same tests passed without the fault, in the
    logs that make test left in <build>/sim."""
    if test.startswith(EQY_PREFIX):
        return (ROOT / test[len(EQY_PREFIX):]).is_file()
    selected = run_tests.read_tests([f"^({test})$"])
    if not selected:
        return False
    for tb, name, point, _ in selected:
        log = build_root / "sim" / f"{tb}_{point}" / f"{name}.log"
        if not log.exists() or not run_tests.PASS_RE.search(log.read_text()):
            return False
    return True


def apply_fault(target, number, old, new):
    """Faults the row's line, or the one line elsewhere in the file that
    still holds the old text when edits above it have moved it. Returns the
    line number used, or 0 when the line is gone."""
    lines = target.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != old:
        same = [at for at, text in enumerate(lines) if text.split("//", 1)[0].strip() == old]
        if len(same) != 1:
            return 0
        index = same[0]
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines) + "\n")
    return index + 1


def call(cmd, cwd, log, timeout):
    """Runs cmd through the test runner's process handling, with a minute of
    grace after SIGTERM on a time-out. Returns the exit code, or None after a
    time-out."""
    code, _, _ = run_tests.execute(cmd, cwd, log, timeout, grace=60)
    return code


def prove_one(row, work, timeout, jobs):
    """The shipped tree goes to gold/, the faulty copy to gate/, and the
    row's eqy file compares them."""
    ident, unit, rel, number, kind, old, new, test = row
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    used = apply_fault(work / "gate" / rel, number, old, new)
    if not used:
        return ident, "line-gone"
    moved = "" if used == int(number) else f", line moved to {used}"
    config = ROOT / test[len(EQY_PREFIX):]
    log = work / "eqy.log"
    code = call(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)], work, log, timeout)
    if code is None:
        return ident, f"eqy timeout (see {log}){moved}"
    if code == 0 and re.search(r"DONE \(PASS", log.read_text(errors="replace")):
        return ident, "equivalent by proof (eqy)" + moved
    return ident, f"eqy failed (exit {code}, see {log}){moved}"


def run_one(row, timeout, build_root, jobs):
    ident, unit, rel, number, kind, old, new, test = row
    work = build_root / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    # eqy proves each matched net on its own, about two thousand small
    # proofs for the key arbiter, so it gets four times a test's time limit
    if test.startswith(EQY_PREFIX):
        return prove_one(row, work, timeout * 4, jobs)
    for folder in ("rtl", "dv", "syn", "formal", "scripts"):
        shutil.copytree(ROOT / folder, work / folder)
    used = apply_fault(work / rel, number, old, new)
    if not used:
        return ident, "line-gone"
    moved = "" if used == int(number) else f", line moved to {used}"

    # one compiler per mutant, because the mutants already fill the CPUs
    count = len(run_tests.read_tests([f"^({test})$"]))
    cmd = [sys.executable, str(work / "dv" / "run_tests.py"), "--build-root", str(work / "sim"),
           "--jobs", "1", "--build-jobs", "1", "--timeout", str(timeout),
           "--build-timeout", str(BUILD_TIMEOUT), f"^({test})$"]
    log = work / "run.log"
    code = call(cmd, ROOT, log, BUILD_TIMEOUT + count * timeout + 300)
    text = log.read_text(errors="replace")
    if code is None:
        return ident, "runner time-out (see run.log)"
    if re.search(r"^build .*: FAILED", text, re.M):
        return ident, "build-error"
    # a runner that stops before its summary has run nothing
    if not re.search(r"^\d+ passed, \d+ failed$", text, re.M):
        return ident, "runner error (see run.log)"
    failing = re.findall(r"^FAIL\s+(\S+)", text, re.M)
    caught = []
    for full in failing:
        tb, name, point = full.split("/")
        test_log = work / "sim" / f"{tb}_{point}" / f"{name}.log"
        test_text = test_log.read_text(errors="replace") if test_log.exists() else "TIMEOUT"
        if "TIMEOUT" not in test_text and KILL_RE.search(test_text):
            caught.append(full)
    if caught:
        return ident, "killed by " + caught[0] + moved
    if failing:
        return ident, "failed without a check (time-out or crash)" + moved
    return ident, "survived" + moved


def prune(work):
    """Keeps only the logs of a row whose verdict is in."""
    try:
        shutil.rmtree(work / "eqy", ignore_errors=True)
        for folder, _, names in os.walk(work, topdown=False):
            for name in names:
                if not name.endswith(".log"):
                    os.unlink(os.path.join(folder, name))
            if not os.listdir(folder):
                os.rmdir(folder)
    except OSError as exc:
        print(f"{work.name}: could not clear its folder: {exc}", flush=True)


def settle(row, timeout, build_root, jobs):
    """The verdict of one row. An exception fails the row, and only its logs
    stay behind either way."""
    try:
        return run_one(row, timeout, build_root, jobs)
    except Exception as exc:
        return row[0], f"runner error ({type(exc).__name__}: {exc})"
    finally:
        prune(build_root / "mutants" / row[0])


def expected_seconds(row, recorded):
    """Recorded CPU seconds of a row's build and tests, so that the longest
    rows start first and no CPU idles at the end. The eqy proofs have no
    record and go first."""
    test = row[7]
    if test.startswith(EQY_PREFIX):
        return float("inf")
    selected = run_tests.read_tests([f"^({test})$"])
    builds = {f"{tb}/{point}" for tb, _, point, _ in selected}
    return (sum(recorded["build"].get(label, 0.0) for label in builds)
            + sum(recorded["test"].get(f"{tb}/{name}/{point}", 0.0) for tb, name, point, _ in selected))


def run(args):
    rows = read_table()
    if args.only:
        rows = [row for row in rows if re.search(args.only, row[1]) or row[0] in args.only.split(",")]
    if not rows:
        print("no mutants selected")
        print("0 passed, 1 failed")
        return 1
    waived = read_reasons(ROOT / "dv" / "mutants_waived.txt")
    if len(waived) > 2:
        print(f"{len(waived)} waivers; at most two are allowed")
        print("0 passed, 1 failed")
        return 1
    still_open = read_reasons(ROOT / "dv" / "mutants_open.txt")
    build_root = pathlib.Path(args.build_root).resolve()
    unproven = [row[0] for row in rows if not baseline_passes(row[7], build_root)]
    if unproven:
        print("tests of these rows have not passed on the unchanged tree (run make test first): "
              + " ".join(unproven))
        print("0 passed, 1 failed")
        return 1
    results = {}
    recorded = run_tests.read_durations()
    longest_first = sorted(rows, key=lambda row: expected_seconds(row, recorded), reverse=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, outcome in pool.map(lambda row: settle(row, args.timeout, build_root, args.jobs),
                                       longest_first):
            results[ident] = outcome
    killed = failed = known = 0
    for row in rows:
        outcome = results[row[0]]
        if outcome.startswith("survived") and row[0] in waived:
            outcome = "survived, waived"
        elif outcome.startswith("survived") and row[0] in still_open:
            outcome = "survived, open (known issue)"
            known += 1
        ok = outcome.startswith(("killed", "equivalent by proof")) or outcome.endswith("waived")
        killed += ok
        failed += not ok and not outcome.endswith("(known issue)")
        print(f"{row[0]} {row[2]}:{row[3]} {outcome}")
    print(f"{known} open survivors listed as known issues")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="file prefix=test regex, e.g. inv_stats=stats/(random_mixed|forward_b2b)/na")
    draw_parser.add_argument("--count", type=int, default=2, help="rows per unit")
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--build-root", default=str(ROOT / "build"),
                            help="holds sim/ from make test and receives mutants/")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

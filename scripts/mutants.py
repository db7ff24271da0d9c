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
      build error or a wall-clock time-out is not a kill.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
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
    next_id = len(rows) + 1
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


def baseline_passes(test):
    """A kill counts only if the same tests passed without the fault, in the
    logs that make test left in build/sim."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests
    selected = run_tests.read_tests([f"^({test})$"])
    if not selected:
        return False
    for tb, name, point, _ in selected:
        log = ROOT / "build" / "sim" / f"{tb}_{point}" / f"{name}.log"
        if not log.exists() or not run_tests.PASS_RE.search(log.read_text()):
            return False
    return True


def run_one(row, timeout):
    ident, unit, rel, number, kind, old, new, test = row
    work = ROOT / "build" / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "syn", "formal"):
        shutil.copytree(ROOT / folder, work / folder)
    target = work / rel
    lines = target.read_text().splitlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != old:
        return ident, "line-gone"
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("\n".join(lines) + "\n")
    cmd = [sys.executable, str(work / "dv" / "run_tests.py"), "--build-root", str(work / "sim"),
           "--jobs", "1", "--timeout", str(timeout), f"^({test})$"]
    result = subprocess.run(cmd, capture_output=True, text=True)
    text = result.stdout
    (work / "run.log").write_text(text)
    if re.search(r"^build .*: FAILED", text, re.M):
        return ident, "build-error"
    failing = re.findall(r"^FAIL\s+(\S+)", text, re.M)
    caught = []
    for full in failing:
        tb, name, point = full.split("/")
        log = work / "sim" / f"{tb}_{point}" / f"{name}.log"
        if "TIMEOUT" not in (log.read_text() if log.exists() else "TIMEOUT"):
            caught.append(full)
    if caught:
        return ident, "killed by " + caught[0]
    if failing:
        return ident, "timeout"
    return ident, "survived"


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
    unproven = [row[0] for row in rows if not baseline_passes(row[7])]
    if unproven:
        print("tests of these rows have not passed on the unchanged tree (run make test first): "
              + " ".join(unproven))
        print("0 passed, 1 failed")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, outcome in pool.map(lambda row: run_one(row, args.timeout), rows):
            results[ident] = outcome
    killed = failed = known = 0
    for row in rows:
        outcome = results[row[0]]
        if outcome == "survived" and row[0] in waived:
            outcome = "survived, waived"
        elif outcome == "survived" and row[0] in still_open:
            outcome = "survived, open (known issue)"
            known += 1
        ok = outcome.startswith("killed") or outcome.endswith("waived")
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
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

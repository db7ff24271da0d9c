#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge Verilator coverage and check it against the plan
# =============================================================================
"""Merges the coverage data of the last make test and checks it.

The run record (run.json in the simulation folder) must come from a whole
suite built with coverage on the current rtl/ and dv/ trees, and every test
that passed must have left its data file. verilator_coverage merges the
files. Only points in rtl/ count. Line coverage counts source lines of
statement blocks and branch arms, branch coverage counts arms of if, else
if, case items and the conditional operator. Both must reach the target.
Every cover point listed in the Coverage section of doc/verification.rst
must be hit at least once.

Lines in dv/coverage_exclusions.txt (file:first[-last] and a reason) are left
out of both counts; file:line:arm (for example :cond_then) leaves out only
that kind of branch arm starting on the line. An exclusion that matches no point, lacks a reason or
covers a line that a test reached is an error, so a stale or wrong
exclusion cannot hide reachable code. Every test also leaves the counts it
had at its first reset (<test>.reset.dat, written by a module bound from
dv/cover), and an excluded point counts as reached only when its count grew
after that. A hit before reset comes from the random start state.
"""

import argparse
import collections
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
PLAN = ROOT / "doc" / "verification.rst"
MERGE_TIMEOUT = 1200
ARM_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_record(sim):
    path = sim / "run.json"
    if not path.exists():
        raise CheckError(f"no run record {path}: run make test first")
    try:
        record = json.loads(path.read_text())
    except ValueError as exc:
        raise CheckError(f"{path} does not parse: {exc}")
    return record


def record_problems(record):
    problems = []
    if not record.get("coverage"):
        problems.append("the last run was built without coverage")
    if record.get("filter"):
        problems.append(f"the last run was a subset ({' '.join(record['filter'])})")
    if record.get("digest") != run_tests.source_digest():
        problems.append("rtl/ or dv/ changed since the last run")
    if record.get("suite", "test") != "test":
        problems.append(f"the last run was make {record['suite']}, not make test")
    suite = {f"{tb}/{name}/{point}" for tb, name, point, _ in run_tests.read_tests([], "test")}
    ran = {test["test"] for test in record.get("tests", [])}
    if suite != ran:
        problems.append(f"the last run does not match the test list ({len(suite ^ ran)} differ)")
    return problems


def read_plan():
    """Cover points from the first table of the Coverage section."""
    if not PLAN.exists():
        raise CheckError(f"{PLAN.relative_to(ROOT)} is missing")
    lines = PLAN.read_text().splitlines()
    start = None
    for index in range(len(lines) - 1):
        if re.fullmatch(r"\d+\.\s+Coverage", lines[index].strip()) \
                and re.fullmatch(r"=+", lines[index + 1].strip()):
            start = index + 2
            break
    if start is None:
        raise CheckError("doc/verification.rst has no Coverage section")
    end = len(lines)
    for index in range(start, len(lines) - 1):
        if re.fullmatch(r"=+", lines[index + 1].strip()) and lines[index].strip() \
                and not re.fullmatch(r"[= ]+", lines[index]):
            end = index
            break
    rules = [index for index in range(start, end) if re.fullmatch(r"=+( +=+)+", lines[index])]
    if len(rules) < 3:
        raise CheckError("the Coverage section has no cover point table")
    first, header, last = rules[0], rules[1], rules[2]
    columns = [match.span() for match in re.finditer(r"=+", lines[first])]
    points = []
    for line in lines[header + 1:last]:
        unit = line[columns[0][0]:columns[1][0]].strip()
        name = line[columns[1][0]:columns[2][0] if len(columns) > 2 else None].strip()
        if not unit and not name:
            continue
        if not unit or not name:
            raise CheckError(f"cover point table line does not parse: '{line.strip()}'")
        points.append((unit.strip("`"), name.strip("`")))
    if not points:
        raise CheckError("the cover point table is empty")
    return points


def parse_lines(text):
    result = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            result.update(range(int(first), int(last) + 1))
        elif part:
            result.add(int(part))
    return result


def read_data(path):
    """Points of a Verilator coverage file as (key, fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CheckError(f"{path}:{number} does not parse")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise CheckError(f"{path}:{number} lacks a file, line or type")
        points.append((match.group(1), fields, int(match.group(2))))
    if not points:
        raise CheckError(f"{path} holds no coverage point")
    return points


def read_exclusions():
    exclusions = []
    if not EXCLUSIONS.exists():
        raise CheckError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?(?::(\w+))?\s+(\S.*)", line.strip())
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if not match:
            raise CheckError(f"{where} does not parse (file:first[-last][:arm] reason)")
        path, first, last, arm, reason = match.groups()
        if arm is not None and arm not in ARM_KINDS:
            raise CheckError(f"{where}: {arm} is not a branch kind ({', '.join(sorted(ARM_KINDS))})")
        first = int(first)
        last = int(last or first)
        source = ROOT / path
        if not source.exists():
            raise CheckError(f"{where}: {path} does not exist")
        if last < first or last > len(source.read_text().splitlines()):
            raise CheckError(f"{where}: lines {first}-{last} are not in {path}")
        if len(reason.split()) < 4:
            raise CheckError(f"{where}: the reason is missing or too short")
        exclusions.append({"where": where, "file": path, "lines": set(range(first, last + 1)),
                           "arm": arm, "reason": reason, "points": 0, "hit": [], "early": []})
    return exclusions


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def check(sim, report):
    failures = []
    record = read_record(sim)
    for problem in record_problems(record):
        failures.append(f"coverage data is not from the whole suite on this tree: {problem}")

    data = []
    reset_data = []
    skipped = []
    for test in record["tests"]:
        # a testbench of the model alone has no RTL to count
        if test.get("model_only"):
            continue
        path = pathlib.Path(test["data"] or "")
        reset_path = pathlib.Path(test.get("reset_data") or "")
        if test["status"] == "PASS":
            if not test["data"] or not path.exists():
                failures.append(f"coverage data missing: {test['test']} passed but left no data file")
            elif not test.get("reset_data") or not reset_path.exists():
                failures.append(f"coverage data missing: {test['test']} passed but left no reset snapshot")
            else:
                data.append(path)
                reset_data.append(reset_path)
        else:
            skipped.append(test["test"])
    if not data:
        raise CheckError("no coverage data file")

    report.mkdir(parents=True, exist_ok=True)
    merged = report / "merged.dat"
    info = report / "merged.info"
    merged_reset = report / "merged_reset.dat"
    for args, files in ((["--write", str(merged)], data), (["--write-info", str(info)], data),
                        (["--write", str(merged_reset)], reset_data)):
        try:
            result = subprocess.run(["verilator_coverage"] + args + [str(path) for path in files],
                                    capture_output=True, text=True, timeout=MERGE_TIMEOUT)
        except subprocess.TimeoutExpired:
            raise CheckError(f"verilator_coverage {args[0]} did not finish in {MERGE_TIMEOUT} s")
        if result.returncode != 0 or not pathlib.Path(args[1]).exists():
            raise CheckError(f"verilator_coverage {args[0]} failed: {result.stdout}{result.stderr}")

    exclusions = read_exclusions()
    by_file = collections.defaultdict(list)
    for exclusion in exclusions:
        by_file[exclusion["file"]].append(exclusion)

    def excluded(path, line, arm=None):
        """The exclusion of a line (arm None) or of a branch arm."""
        for exclusion in by_file.get(path, []):
            if line in exclusion["lines"] and exclusion["arm"] in (None, arm):
                return exclusion
        return None

    # counts at the first reset of each test, summed like the final ones
    at_reset = {key: count for key, _, count in read_data(merged_reset)}

    lines = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    lines_late = collections.defaultdict(int)
    arms_late = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for key, fields, count in read_data(merged):
        source = (ROOT / fields["f"]).resolve() if not fields["f"].startswith("/") \
            else pathlib.Path(fields["f"]).resolve()
        kind = fields["t"]
        if kind == "user":
            page = fields.get("page", "")
            module = page.split("/", 1)[1] if "/" in page else page
            module = re.sub(r"__.*$", "", module)
            unit = "inv_" + module[len("inv_cover_"):] if module.startswith("inv_cover_") else module
            covers[(unit, fields.get("o", ""))] += count
            continue
        if not source.is_relative_to(ROOT / "rtl"):
            continue
        path = str(source.relative_to(ROOT))
        if kind not in ("line", "branch"):
            raise CheckError(f"unexpected coverage type {kind} at {path}:{fields['l']}")
        start = int(fields["l"])
        covered = parse_lines(fields.get("S", "")) or {start}
        after_reset = count - at_reset.get(key, 0)
        for line in covered:
            exclusion = excluded(path, line)
            if exclusion:
                exclusion["points"] += 1
                if after_reset:
                    exclusion["hit"].append(line)
                elif count:
                    exclusion["early"].append(line)
                continue
            lines[(path, line)] = max(lines[(path, line)], count)
            lines_late[(path, line)] = max(lines_late[(path, line)], after_reset)
        if fields.get("o") in ARM_KINDS:
            exclusion = excluded(path, start, fields["o"])
            if exclusion:
                exclusion["points"] += 1
                if after_reset:
                    exclusion["hit"].append(start)
                elif count:
                    exclusion["early"].append(start)
                continue
            arm = (path, start, fields.get("n", ""), fields["o"])
            arms[arm] = max(arms[arm], count)
            arms_late[arm] = max(arms_late[arm], after_reset)

    for exclusion in exclusions:
        if not exclusion["points"]:
            failures.append(f"exclusion {exclusion['where']} matches no coverage point (stale?)")
        if exclusion["hit"]:
            failures.append(f"exclusion {exclusion['where']} holds line {min(exclusion['hit'])}, "
                            "which a test reached after reset")
    if not lines or not arms:
        raise CheckError("the coverage data holds no RTL line or branch")

    # per-file figures and holes
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, line), count in lines.items():
        files[path][0] += 1
        files[path][1] += bool(count)
    for (path, line, column, kind), count in arms.items():
        files[path][2] += 1
        files[path][3] += bool(count)
    line_pct = 100.0 * sum(bool(count) for count in lines.values()) / len(lines)
    branch_pct = 100.0 * sum(bool(count) for count in arms.values()) / len(arms)

    summary = []
    summary.append(f"{'file':44} {'lines':>13} {'branches':>13}")
    for path, (total, hit, arm_total, arm_hit) in sorted(
            files.items(), key=lambda item: item[1][1] / item[1][0]):
        arm_text = f"{100.0 * arm_hit / arm_total:5.1f} % {arm_total:5}" if arm_total else "    -"
        summary.append(f"{path:44} {100.0 * hit / total:5.1f} % {total:5} {arm_text}")
    summary.append(f"line coverage   {line_pct:5.1f} % of {len(lines)} lines")
    summary.append(f"branch coverage {branch_pct:5.1f} % of {len(arms)} branches")
    late_line_pct = 100.0 * sum(bool(count) for count in lines_late.values()) / len(lines)
    late_branch_pct = 100.0 * sum(bool(count) for count in arms_late.values()) / len(arms)
    summary.append(f"counted from the first reset only: {late_line_pct:.1f} % of lines, "
                   f"{late_branch_pct:.1f} % of branches")

    holes = []
    sources = {}
    for path in sorted(files):
        text = sources.setdefault(path, (ROOT / path).read_text().splitlines())
        missed = sorted(line for (name, line), count in lines.items() if name == path and not count)
        missed_arms = sorted((line, kind) for (name, line, _, kind), count in arms.items()
                             if name == path and not count)
        if missed or missed_arms:
            holes.append(f"== {path}")
            for line in missed:
                holes.append(f"{path}:{line}: line  {text[line - 1].strip()}")
            for line, kind in missed_arms:
                holes.append(f"{path}:{line}: {kind:9} {text[line - 1].strip()}")
    (report / "summary.txt").write_text("\n".join(summary) + "\n")
    (report / "holes.txt").write_text("\n".join(holes) + "\n")

    # cover points of the plan
    plan = read_plan()
    cover_lines = []
    for unit, name in plan:
        if (unit, name) not in covers:
            failures.append(f"cover point {unit}.{name} is not in the coverage data")
            cover_lines.append(f"cover {unit}.{name}: missing")
        elif covers[(unit, name)] == 0:
            failures.append(f"cover point {unit}.{name} was never hit")
            cover_lines.append(f"cover {unit}.{name}: 0")
        else:
            cover_lines.append(f"cover {unit}.{name}: {covers[(unit, name)]}")
    unlisted = sorted(f"{unit}.{name}" for unit, name in covers if (unit, name) not in plan)

    print("\n".join(summary))
    print("\n".join(cover_lines))
    if unlisted:
        print("cover points not in the plan: " + ", ".join(unlisted))
    for test in skipped:
        print(f"not counted (test did not pass): {test}")
    for exclusion in exclusions:
        if exclusion["early"] and not exclusion["hit"]:
            print(f"exclusion {exclusion['where']}: line {min(exclusion['early'])} "
                  "reached only before reset, from the random start state")
    print(f"{len(data)} data files merged, {len(exclusions)} exclusions; "
          f"report in {report.relative_to(ROOT) if report.is_relative_to(ROOT) else report}")
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f} % is below {TARGET:.0f} %")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f} % is below {TARGET:.0f} %")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-root", default=str(ROOT / "build" / "sim"),
                        help="simulation folder of the last make test")
    parser.add_argument("--data-ready", action="store_true",
                        help="only tell (by exit code) whether usable data is there")
    args = parser.parse_args()
    sim = pathlib.Path(args.build_root).resolve()

    if args.data_ready:
        try:
            problems = record_problems(read_record(sim))
        except CheckError as exc:
            problems = [str(exc)]
        except Exception as exc:
            problems = [f"the run record cannot be read: {type(exc).__name__}: {exc}"]
        for problem in problems:
            print(f"coverage data not usable: {problem}")
        return 1 if problems else 0

    try:
        failures = check(sim, sim.parent / "coverage")
        stopped = False
    except CheckError as exc:
        failures, stopped = [str(exc)], True
    except Exception as exc:
        failures, stopped = [f"coverage check could not run: {type(exc).__name__}: {exc}"], True
    for failure in failures:
        print(f"FAIL  {failure}")

    # a check that stopped early has measured nothing, so every figure fails
    checks = ("coverage data", "exclusion", "line coverage", "branch coverage", "cover point")
    failed = {name for name in checks for failure in failures if name in failure.lower()}
    if stopped:
        failed = set(checks)
    elif failures and not failed:
        failed = {"coverage data"}
    print(f"{len(checks) - len(failed)} passed, {len(failed)} failed")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())

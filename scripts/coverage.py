#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge Verilator coverage and check line and branch figures
# =============================================================================
"""Merges every coverage file under build/cov, writes an lcov report and
checks line and branch coverage of the RTL against the target. Lines listed
in dv/coverage_exclusions.txt (file:line reason) are left out of both
counts."""

import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0


def main():
    data = sorted((ROOT / "build" / "cov").glob("*/*.dat"))
    if not data:
        print("no coverage data found")
        return 1
    info = ROOT / "build" / "cov" / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(path) for path in data], check=True)
    excluded = set()
    exclusions = ROOT / "dv" / "coverage_exclusions.txt"
    if exclusions.exists():
        for line in exclusions.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                excluded.add(line.split()[0])
    lines = {}
    branches = {}
    current = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = pathlib.Path(line[3:]).resolve()
            current = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT / "rtl") else None
        elif current and line.startswith("DA:"):
            number, hits = line[3:].split(",")[:2]
            if f"{current}:{number}" not in excluded:
                key = (current, number)
                lines[key] = max(lines.get(key, 0), int(hits))
        elif current and line.startswith("BRDA:"):
            number, block, branch, hits = line[5:].split(",")
            if f"{current}:{number}" not in excluded:
                key = (current, number, block, branch)
                branches[key] = max(branches.get(key, 0), 0 if hits == "-" else int(hits))
    if not lines:
        print("coverage data holds no RTL line")
        return 1
    line_pct = 100.0 * sum(1 for hits in lines.values() if hits) / len(lines)
    branch_pct = 100.0 * sum(1 for hits in branches.values() if hits) / max(1, len(branches))
    print(f"line coverage   {line_pct:5.1f} % of {len(lines)} lines")
    print(f"branch coverage {branch_pct:5.1f} % of {len(branches)} branches")
    ok = line_pct >= TARGET and branch_pct >= TARGET and branches
    print(f"{int(bool(ok))} passed, {int(not ok)} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# report_table.py : run summaries as reStructuredText table rows
# =============================================================================
"""Reads the <stage>_summary.txt lines that timing_report.tcl writes under
<build>/reports/asap7/<design>/<point>/ and prints one list-table row per
run, with the summed step times of its logs last if --minutes is given. A
summary with a missing field fails the script.

usage: report_table.py [--build build/syn] [--minutes] synth|grt|final
"""

import argparse
import pathlib
import re
import sys

COLUMNS = {
    "synth": ["cells", "macros", "macro_area_um2", "WC_setup_wns_ps"],
    "grt": ["cells", "hold_buffers", "WC_clock_min_ps", "WC_clock_max_ps", "BC_clock_min_ps",
            "BC_clock_max_ps", "WC_setup_wns_ps", "WC_hold_wns_ps", "BC_setup_wns_ps",
            "BC_hold_wns_ps"],
    "final": ["cells", "macros", "hold_buffers", "WC_clock_min_ps", "WC_clock_max_ps",
              "BC_clock_min_ps", "BC_clock_max_ps", "WC_setup_wns_ps", "WC_hold_wns_ps", "BC_setup_wns_ps", "BC_hold_wns_ps",
              "unrouted_nets", "drc"],
}

# Logs whose steps count toward the run time of each stage
STEP_LOGS = {"synth": "1_*.log", "grt": "[1-5]_*.log", "final": "[1-6]_*.log"}


def fields(line):
    words = line.split()
    values = {"design": words[0], "point": words[1], "stage": words[2]}
    for key, value in re.findall(r"(\w+) (\S+)", " ".join(words[3:])):
        values[key] = value
    return values


def number(column, text):
    value = float(text)
    if "_clock_" in column:
        return f"{value:,.1f}"
    if column.endswith("_ps"):
        return f"{value:+,.1f}"
    return f"{value:,.1f}" if "." in text else f"{int(value):,}"


def minutes(log_dir, stage):
    """Sum of the step times that the flow writes at the end of each log."""
    total = 0.0
    for log in log_dir.glob(STEP_LOGS[stage]):
        if log.name.endswith(".tmp.log"):
            continue
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text(errors="replace")):
            hours, mins, secs = match.groups()
            total += int(hours or 0) * 60 + int(mins) + float(secs) / 60
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stage", choices=sorted(COLUMNS))
    parser.add_argument("--build", default=str(pathlib.Path(__file__).resolve().parent.parent / "build" / "syn"))
    parser.add_argument("--minutes", action="store_true")
    args = parser.parse_args()

    summaries = sorted(pathlib.Path(args.build).glob(f"reports/asap7/*/*/{args.stage}_summary.txt"))
    if not summaries:
        print(f"no {args.stage} summaries under {args.build}", file=sys.stderr)
        return 1
    status = 0
    for path in summaries:
        values = fields(path.read_text().strip())
        row = [f"``{values['design']}``", values["point"]]
        for column in COLUMNS[args.stage]:
            if column not in values:
                print(f"{path}: no {column}", file=sys.stderr)
                status = 1
                row.append("missing")
                continue
            if column == "drc" and not values[column].isdigit():
                print(f"{path}: drc {values[column]}", file=sys.stderr)
                status = 1
            row.append(values[column] if column == "drc" else number(column, values[column]))
        if args.minutes:
            log_dir = pathlib.Path(args.build) / "logs" / "asap7" / values["design"] / values["point"]
            row.append(f"{minutes(log_dir, args.stage):,.0f}")
        print(f"   * - {row[0]}")
        for cell in row[1:]:
            print(f"     - {cell}")
    return status


if __name__ == "__main__":
    sys.exit(main())

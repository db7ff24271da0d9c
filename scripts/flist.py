#!/usr/bin/env python3
# =============================================================================
# flist.py : flatten a nested .f file list
# =============================================================================
"""Expands the -F and -f lines, +incdir+ and +define+ of a file list.

Paths in a list read with -F are relative to that list's folder, paths in a
list read with -f to the working folder, as in Verilator and slang.
"""

import argparse
import os
import sys


def resolve(base, path):
    return os.path.normpath(os.path.join(base, os.path.expandvars(path)))


def add(items, item):
    if item not in items:
        items.append(item)


def expand(list_path, base, out, missing):
    with open(list_path, encoding="utf-8") as handle:
        text = handle.read()

    words = []
    for line in text.splitlines():
        words += line.split("//")[0].split("#")[0].split()

    flag = None
    for word in words:
        if word in ("-F", "-f"):
            flag = word
            continue

        # nested list
        if flag is not None:
            nested = resolve(base, word)
            nested_base = os.path.dirname(nested) if flag == "-F" else os.getcwd()
            flag = None
            if os.path.isfile(nested):
                expand(nested, nested_base, out, missing)
            else:
                missing.append(nested)
            continue

        if word.startswith("+incdir+"):
            for folder in filter(None, word[len("+incdir+"):].split("+")):
                add(out["incdirs"], resolve(base, folder))
        elif word.startswith("+define+"):
            for define in filter(None, word[len("+define+"):].split("+")):
                add(out["defines"], define)
        elif word.startswith("-"):
            sys.exit(f"flist.py: option {word} in {list_path} is not supported")
        else:
            path = resolve(base, word)
            if os.path.isfile(path):
                add(out["files"], path)
            else:
                missing.append(path)

    if flag is not None:
        sys.exit(f"flist.py: {list_path} ends after {flag}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", help="file lists, each read as -F")
    parser.add_argument("--kind", choices=("files", "incdirs", "defines"),
                        default="files", help="what to print")
    parser.add_argument("--allow-missing", action="store_true",
                        help="warn about missing entries instead of failing")
    args = parser.parse_args()

    out = {"files": [], "incdirs": [], "defines": []}
    missing = []
    for list_path in args.lists:
        path = os.path.abspath(list_path)
        expand(path, os.path.dirname(path), out, missing)

    for path in missing:
        print(f"flist.py: missing {path}", file=sys.stderr)
    if missing and not args.allow_missing:
        sys.exit(1)

    print(" ".join(out[args.kind]))


if __name__ == "__main__":
    main()

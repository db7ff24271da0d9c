#!/usr/bin/env python3
# =============================================================================
# ram_macros.py : macro count and area of every RAM at a point
# =============================================================================
"""Elaborates a top with Yosys at one parameter point of syn/config.mk and
lists the macro tiles of every RAM wrapper, with the bare macro area from
the platform LEF and the placed footprint (pin channel and halo included).

usage: ram_macros.py [--top inv_fce_nic] [--list inv_fce_nic.f] POINT...
"""

import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys
import tempfile

SYN = pathlib.Path(__file__).resolve().parent
ROOT = SYN.parent
CHANNEL_UM = 10.0
HALO_UM = 2 * 2.0


def config():
    text = (SYN / "config.mk").read_text()
    points = {}
    for name, values in re.findall(r"^POINT_(\w+)\s*:=\s*([\d ]+)$", text, re.M):
        points[name] = [int(value) for value in values.split()]
    macros = re.search(r"^MACROS\s*:=((?:.*\\\n)*.*)$", text, re.M).group(1)
    return points, macros.replace("\\", " ").split()


def outlines(platform, macros):
    sizes = {}
    for macro in macros:
        lef = (platform / "lef" / f"{macro}.lef").read_text()
        width, height = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", lef).groups()
        sizes[macro] = (float(width), float(height))
    return sizes


def tiles(top, file_list, values, macros, platform, work):
    banks, entries, tcam, slice_bits = values
    params = {"NUM_BANKS": banks, "BANK_ENTRIES": entries, "TCAM_ENTRIES": tcam,
              "TCAM_SLICE_BITS": slice_bits}
    script = [f"read_liberty -lib {platform}/lib/NLDM/{macro}.lib" for macro in macros]
    tiler = " ".join(str(path) for path in sorted((ROOT / "rtl" / "asap7").glob("*.sv")))
    generics = " ".join(f"-G {name}={value}" for name, value in params.items())
    script.append(f"read_slang -D INV_ASAP7 -D SYNTHESIS --top {top} {generics} "
                  f"-F {ROOT}/rtl/{file_list} {tiler}")
    script.append(f"hierarchy -top {top}")
    script.append("flatten")
    for macro in macros:
        script.append(f"tee -q -o {work}/{macro}.txt select -list t:{macro}")
    (work / "macros.ys").write_text("\n".join(script) + "\n")
    subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-s", str(work / "macros.ys")],
                   check=True, stdout=subprocess.DEVNULL)
    found = collections.defaultdict(collections.Counter)
    for macro in macros:
        for line in (work / f"{macro}.txt").read_text().splitlines():
            name = line.split("/", 1)[-1].strip()
            if not name:
                continue
            ram = re.sub(r"\.g_macro\.u_tiles\..*$", "", name.replace("\\", ""))
            found[ram][macro] += 1
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("points", nargs="+")
    parser.add_argument("--top", default="inv_fce_nic")
    parser.add_argument("--list", default="inv_fce_nic.f")
    args = parser.parse_args()

    platform = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7"
    points, macros = config()
    sizes = outlines(platform, macros)

    for point in args.points:
        with tempfile.TemporaryDirectory() as work:
            found = tiles(args.top, args.list, points[point], macros, platform, pathlib.Path(work))
        # identical RAMs of a generate loop are counted together
        groups = collections.OrderedDict()
        for ram in sorted(found):
            kind = re.sub(r"\[\d+\]", "[*]", ram)
            shape = tuple(sorted(found[ram].items()))
            entry = groups.setdefault((kind, shape), [0])
            entry[0] += 1
        total = [0, 0.0, 0.0]
        print(f"{args.top} {point}")
        print(f"{'ram':64s} {'copies':>6s} {'macro':>20s} {'tiles':>6s} {'area_um2':>10s} {'placed_um2':>10s}")
        for (kind, shape), (copies,) in groups.items():
            for macro, count in shape:
                width, height = sizes[macro]
                area = copies * count * width * height
                placed = copies * count * (width + CHANNEL_UM) * (height + HALO_UM)
                total[0] += copies * count
                total[1] += area
                total[2] += placed
                print(f"{kind:64s} {copies:6d} {macro:>20s} {copies * count:6d} {area:10.1f} {placed:10.1f}")
        print(f"{'total':64s} {'':6s} {'':>20s} {total[0]:6d} {total[1]:10.1f} {total[2]:10.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

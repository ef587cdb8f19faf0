#!/usr/bin/env python3
"""Merge the Verilator coverage of every run under a build folder and report it per unit.

Usage: coverage_report.py BUILD_DIR [--goal 90]

Every run of a coverage build (make coverage: run_tests.py --extra "--coverage-line
--coverage-user") writes coverage.dat in its run folder when it reaches $finish. The files are
merged with verilator_coverage (BUILD_DIR/coverage_merged.dat, and BUILD_DIR/coverage.info in
LCOV form for other viewers). Line and branch points of the RTL (rtl/<unit>/...) are counted
per unit, a point covered when any instance of it in any run was hit; functional coverage
(covergroup bins) is listed per covergroup. Prints the units below the goal and every bin never
hit; exits 1 when anything is below the goal, when no coverage file was found or when a tool
fails.
"""
import argparse
import collections
import pathlib
import subprocess
import sys


def points(path):
    """Yield (fields dict, count) of every coverage point of a coverage.dat file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")  # \x01 name \x02 value
            fields[name] = value
        yield fields, int(count)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("build")
    ap.add_argument("--goal", type=float, default=90.0, help="line and branch goal, percent")
    args = ap.parse_args()
    build = pathlib.Path(args.build)
    files = sorted(build.glob("**/runs/*/coverage.dat"))
    if not files:
        print(f"coverage: no coverage.dat under {build} (no run reached $finish)")
        return 1
    merged = build / "coverage_merged.dat"
    res = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files])
    if res.returncode != 0:
        print("coverage: verilator_coverage --write failed")
        return 1
    subprocess.run(["verilator_coverage", "--write-info", str(build / "coverage.info"),
                    str(merged)], check=False)
    hit = {}  # (type, file, line, column, kind) -> covered in any instance
    bins = {}  # (covergroup page, bin hierarchy) -> count
    for fields, count in points(merged):
        t = fields.get("t", "")
        if t == "covergroup":
            k = (fields.get("page", ""), fields.get("h", ""))
            bins[k] = bins.get(k, 0) + count
            continue
        f = fields.get("f", "")
        if t not in ("line", "branch") or "/rtl/" not in f and not f.startswith("rtl/"):
            continue
        k = (t, f, fields.get("l"), fields.get("n"), fields.get("o"))
        hit[k] = hit.get(k, False) or count > 0
    per_unit = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (t, f, *_), covered in hit.items():
        parts = f[f.index("rtl/"):].split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        per_unit[unit][t][0] += covered
        per_unit[unit][t][1] += 1
    below = 0
    print(f"coverage: {len(files)} runs merged into {merged}")
    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    for unit in sorted(per_unit):
        row = []
        for t in ("line", "branch"):
            c, n = per_unit[unit][t]
            pct = 100.0 * c / n if n else 100.0
            low = n and pct < args.goal
            below += bool(low)
            row.append(f"{c:>5}/{n:<5} {pct:5.1f}%{'<' if low else ' '}")
        print(f"{unit:10} {row[0]:>16} {row[1]:>16}")
    never = sorted(k for k, v in bins.items() if v == 0)
    print(f"covergroup bins: {len(bins)}, never hit: {len(never)}")
    for page, h in never:
        print(f"  not hit: {page.replace('v_covergroup/', '')} {h}")
    if below or never:
        print(f"coverage: {below} unit figures below {args.goal:.0f} %, "
              f"{len(never)} bins never hit")
        return 1
    print("coverage: every unit at or above the goal, every bin hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())

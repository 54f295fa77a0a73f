#!/usr/bin/env python3
"""Merge Verilator coverage from every test and report line and branch
coverage of the RTL per file and per unit, after the exclusions listed in
dv/coverage_exclusions.txt (one RTL line each, with its reason)."""
import argparse
import collections
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0


def read_exclusions(path):
    excluded = {}
    problems = []
    if not path.exists():
        return excluded, problems
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        if not reason.strip():
            problems.append(f"{path.name}:{number}: exclusion without a reason")
        file_name, _, line_number = where.rpartition(":")
        source = ROOT / file_name
        if (not line_number.isdigit() or not source.is_file()
                or int(line_number) > len(source.read_text().splitlines())):
            problems.append(f"{path.name}:{number}: no such line '{where}'")
        excluded[where] = reason.strip()
    return excluded, problems


def source_name(text):
    path = pathlib.Path(text)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return text


def read_info(info):
    """Line hits and branch hits keyed by file and line.

    Every instance and every build of a module repeats its points, so hits
    of one line, block and branch name are added, as lcov merges them."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    current = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            current = source_name(raw[3:])
        elif raw.startswith("DA:") and current:
            number, hits = raw[3:].split(",")[:2]
            lines[(current, int(number))] += int(hits)
        elif raw.startswith("BRDA:") and current:
            number, block, branch, hits = raw[5:].split(",")
            key = (current, int(number), f"{block}/{branch}")
            branches[key] += 0 if hits == "-" else int(hits)
    return lines, branches


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    return "/".join(parts[:2]) if len(parts) > 2 else path


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("cov", nargs="?", default=str(ROOT / "build/test/cov"),
                    help="folder of .dat files")
    ap.add_argument("--unit", action="append", default=[],
                    help="report only files under this folder, e.g. rtl/hist")
    ap.add_argument("--missed", action="store_true",
                    help="list every line and branch that was not reached")
    opts = ap.parse_args()

    cov = pathlib.Path(opts.cov)
    data = sorted(cov.glob("*.dat"))
    if not data:
        print("no coverage data")
        return 1
    info = cov / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in data],
                   check=True)

    excluded, problems = read_exclusions(ROOT / "dv" / "coverage_exclusions.txt")
    lines, branches = read_info(info)

    def selected(path):
        if not path.startswith("rtl/"):
            return False
        return not opts.unit or any(path.startswith(u.rstrip("/") + "/") for u in opts.unit)

    # an exclusion whose every point was reached is wrong
    missed_at = collections.defaultdict(int)
    for (path, number), hits in lines.items():
        missed_at[f"{path}:{number}"] += 0 if hits else 1
    for (path, number, _), hits in branches.items():
        missed_at[f"{path}:{number}"] += 0 if hits else 1
    for where in excluded:
        if where in missed_at and not missed_at[where]:
            problems.append(f"excluded line {where} was reached")

    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, number), hits in sorted(lines.items()):
        if not selected(path) or f"{path}:{number}" in excluded:
            continue
        files[path][0] += 1
        files[path][1] += 1 if hits else 0
        if not hits:
            missed.append(f"{path}:{number} line")
    for (path, number, name), hits in sorted(branches.items()):
        if not selected(path) or f"{path}:{number}" in excluded:
            continue
        files[path][2] += 1
        files[path][3] += 1 if hits else 0
        if not hits:
            missed.append(f"{path}:{number} branch {name}")

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, counts in files.items():
        for i in range(4):
            units[unit_of(path)][i] += counts[i]
    total = [sum(c[i] for c in files.values()) for i in range(4)]

    print(f"{'file':45s} {'lines':>16s} {'branches':>16s}")
    for path, (lt, lh, bt, bh) in sorted(files.items()):
        print(f"{path:45s} {percent(lh, lt):6.1f}% of {lt:5d} {percent(bh, bt):6.1f}% of {bt:5d}")
    print()
    for unit, (lt, lh, bt, bh) in sorted(units.items()):
        print(f"{unit:45s} {percent(lh, lt):6.1f}% of {lt:5d} {percent(bh, bt):6.1f}% of {bt:5d}")
    if opts.missed:
        print()
        print("\n".join(missed))
    for problem in problems:
        print(problem)
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    print(f"line coverage {line_pct:.1f}%, branch coverage {branch_pct:.1f}% "
          f"(target {TARGET:.0f}%, {len(excluded)} lines excluded)")
    ok = line_pct >= TARGET and branch_pct >= TARGET and not problems
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

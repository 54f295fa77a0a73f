#!/usr/bin/env python3
"""Apply each planted fault of mutants.tsv to a copy of the design and run its test.

These are deliberate test bugs. The product is never changed: each fault is
written into build/mutants/<id>/, a copy of rtl/, include/ and dv/, and the
row's test runs there. A fault is killed when the test fails, including by
the testbench's cycle watchdog. A build error or a wall-clock time-out is
not a kill.
"""
import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("ids", nargs="*")
    opts = ap.parse_args()
    rows = [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]
    killed = survived = errors = 0
    for mid, path, line, kind, op, old, new, test in rows:
        if opts.ids and mid not in opts.ids:
            continue
        if test == "-":
            print(f"{mid} NO-TEST {path}:{line}")
            errors += 1
            continue
        copy = ROOT / "build" / "mutants" / mid
        shutil.rmtree(copy, ignore_errors=True)
        for part in ("rtl", "include", "dv"):
            if (ROOT / part).exists():
                shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
        target = copy / path
        text = target.read_text().splitlines()
        number = int(line)
        if text[number - 1].strip() != old:
            # the line may have moved; it is gone only when its text is not found once
            moved = [i + 1 for i, t in enumerate(text) if t.strip() == old]
            if len(moved) != 1:
                print(f"{mid} LINE-GONE {path}:{line}")
                errors += 1
                continue
            number = moved[0]
        indent = text[number - 1][: len(text[number - 1]) - len(text[number - 1].lstrip())]
        text[number - 1] = indent + new
        target.write_text("\n".join(text) + "\n")
        proc = subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "-k", test,
                               "-j", "2"], cwd=copy, capture_output=True, text=True)
        out = proc.stdout
        if any(l.startswith("build ") and ": FAILED" in l for l in out.splitlines()):
            print(f"{mid} BUILD-ERROR {test}")
            errors += 1
            continue
        if "wall-clock time-out" in out:
            print(f"{mid} TIMEOUT {test}")
            survived += 1
            continue
        if proc.returncode != 0:
            print(f"{mid} KILLED by {test}")
            killed += 1
        else:
            print(f"{mid} SURVIVED {test}")
            survived += 1
    print(f"{killed} killed, {survived} survived, {errors} not run")
    return 0 if survived == 0 and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the planted faults of mutants.tsv against their tests.

These are deliberate test bugs. Each row is written into its own copy of
rtl/, include/ and dv/ under build/mutants/<id>/, never into the design.
A fault is killed when its test fails, including by the testbench's cycle
watchdog. A build error or a wall-clock time-out is not a kill. A row whose
test reads proven runs the Yosys script proofs/<id>.ys instead, which compares
the faulty copy (gate/) with an unchanged one (gold/) and must pass.
"""
import argparse
import concurrent.futures as cf
import fnmatch
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
WAIVERS = pathlib.Path(__file__).with_name("waivers.txt")
PROOFS = pathlib.Path(__file__).with_name("proofs")
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(line.split("\t"))
    return rows


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mid, _, reason = line.strip().partition(" ")
                waivers[mid] = reason.strip()
    return waivers


def unit_area(path):
    return f"dv/unit/{pathlib.Path(path).parts[1]}"


def make_copy(name, row, base):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    parts = [p for p in ("rtl", "include", "dv") if (ROOT / p).exists()]
    if base:
        copy.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", base] + parts, cwd=ROOT, capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(copy)], input=archive.stdout, check=True)
    else:
        for part in parts:
            shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
    if row is None:
        return copy, None
    _, path, line, _, _, old, new, _ = row
    target = copy / path
    text = target.read_text().splitlines()
    number = int(line)
    if number > len(text) or text[number - 1].strip() != old:
        # the line may have moved; it is gone only when its text is not found once
        moved = [i + 1 for i, t in enumerate(text) if t.strip() == old]
        if len(moved) != 1:
            return copy, "LINE-GONE"
        number = moved[0]
    indent = text[number - 1][: len(text[number - 1]) - len(text[number - 1].lstrip())]
    text[number - 1] = indent + new
    target.write_text("\n".join(text) + "\n")
    return copy, None


def run_suite(copy, args, jobs, simulator):
    proc = subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "-j", str(jobs),
                           "--simulator", simulator] + args,
                          cwd=copy, env=dict(os.environ, CCACHE_DIR=str(WORK / "ccache")),
                          capture_output=True, text=True)
    (copy / "run.log").write_text(proc.stdout + proc.stderr)
    build_failed = any(l.startswith("build ") and ": FAILED" in l for l in proc.stdout.splitlines())
    return proc, build_failed


def timed_out(copy, test):
    log = copy / "build" / "test" / "logs" / f"{test}.log"
    return log.exists() and "wall-clock time-out" in log.read_text()


def prove(row, base):
    mid, path, line = row[:3]
    # a Yosys script (.ys), or a Tcl script (.tcl) that finds the copies by GOLD and GATE
    scripts = [PROOFS / f"{mid}.{ext}" for ext in ("ys", "tcl")]
    script = next((path for path in scripts if path.exists()), None)
    if script is None:
        return f"{mid} NO-PROOF {scripts[0].relative_to(ROOT)}", "error"
    make_copy(f"{mid}/gold", None, base)
    _, problem = make_copy(f"{mid}/gate", row, base)
    if problem:
        return f"{mid} {problem} {path}:{line}", "error"
    mode = "-s" if script.suffix == ".ys" else "-c"
    env = dict(os.environ, GOLD="gold", GATE="gate")
    proc = subprocess.run(["yosys", "-q", "-l", "proof.log", mode, str(script)],
                          cwd=WORK / mid, env=env, capture_output=True, text=True)
    if proc.returncode != 0:
        return f"{mid} NOT PROVEN, see {WORK / mid / 'proof.log'}", "error"
    return f"{mid} PROVEN equivalent by {script.relative_to(ROOT)}", "proven"


def check(row, waivers, jobs, base, simulator):
    mid, path, line, _, _, _, _, test = row
    if test == "waived":
        if waivers.get(mid):
            return f"{mid} WAIVED ({waivers[mid]})", "waived"
        return f"{mid} WAIVED without a reason", "error"
    if test == "proven":
        return prove(row, base)
    if test == "-":
        return f"{mid} NO-TEST {path}:{line}", "error"
    copy, problem = make_copy(mid, row, base)
    if problem:
        return f"{mid} {problem} {path}:{line}", "error"
    proc, build_failed = run_suite(copy, ["-k", test], jobs, simulator)
    if build_failed:
        return f"{mid} BUILD-ERROR {test}", "error"
    if "no tests selected" in proc.stdout:
        return f"{mid} NO-SUCH-TEST {test}", "error"
    if timed_out(copy, test):
        return f"{mid} TIMEOUT {test}", "survived"
    if proc.returncode != 0:
        return f"{mid} KILLED by {test}", "killed"
    return f"{mid} SURVIVED {test}", "survived"


def matches(name, patterns):
    return any(fnmatch.fnmatch(name, p) for p in patterns.split(","))


def area_tests(base, area, patterns):
    names = []
    for path in sorted((base / area).glob("**/tests.txt")):
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) > 1 and words[0] == "test" and matches(words[1], patterns):
                names.append(words[1])
    return names


def keep_tests(copy, area, patterns, timeout):
    # drop the other tests from the copy so that only their builds are made
    for path in (copy / area).glob("**/tests.txt"):
        kept = []
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) > 1 and words[0] == "test":
                if not matches(words[1], patterns):
                    continue
                if timeout:
                    words = [w for w in words if not w.startswith("timeout=")]
                    raw = " ".join(words[:3] + [f"timeout={timeout}"] + words[3:])
            kept.append(raw)
        path.write_text("\n".join(kept) + "\n")


def find(row, area, pattern, jobs, base, timeout, simulator):
    area = area or unit_area(row[1])
    name = row[0] if row else "clean-" + pathlib.Path(area).name
    copy, problem = make_copy(name, row, base)
    if problem:
        return f"{name} {problem}", "error"
    keep_tests(copy, area, pattern, timeout)
    proc, build_failed = run_suite(copy, ["--area", area], jobs, simulator)
    status = {}
    for l in proc.stdout.splitlines():
        words = l.split()
        if len(words) > 1 and words[0] in ("PASS", "FAIL", "KNOWN"):
            status[words[1]] = "pass" if words[0] == "PASS" else "fail"
    order = area_tests(copy, area, pattern)
    kills = [t for t in order if status.get(t) == "fail" and not timed_out(copy, t)]
    slow = [t for t in order if status.get(t) == "fail" and timed_out(copy, t)]
    passed = [t for t in order if status.get(t) == "pass"]
    text = f"{name} {area}: {len(passed)} pass"
    if build_failed:
        text += ", BUILD-ERROR"
    if slow:
        text += ", time-out " + " ".join(slow)
    text += ", fail " + (" ".join(kills) if kills else "none")
    if row is None:
        return text, "error" if kills or slow or build_failed else "clean"
    return text, "killed" if kills else "survived"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("ids", nargs="*", help="rows to run, all when none are given")
    ap.add_argument("--find", nargs="?", const="", metavar="AREA",
                    help="run every test of AREA (the row's own unit when empty) and list the kills")
    ap.add_argument("--clean", action="store_true", help="with --find, run an unchanged copy instead")
    ap.add_argument("-k", "--pattern", default="*",
                    help="with --find, only tests matching one of these comma-separated patterns")
    ap.add_argument("--base", metavar="REV",
                    help="copy the design as committed at REV instead of the working tree")
    ap.add_argument("--timeout", type=int, help="with --find, wall-clock limit of each test in seconds")
    ap.add_argument("--rows", type=int, default=1, help="rows run at the same time")
    ap.add_argument("-j", "--jobs", type=int, default=2, help="jobs given to the runner of each row")
    ap.add_argument("--simulator", default="verilator",
                    help="command that takes Verilator's options and builds each testbench")
    opts = ap.parse_args()
    if opts.clean and not opts.find:
        ap.error("--clean needs --find AREA")

    rows = [r for r in read_table() if not opts.ids or r[0] in opts.ids]
    waivers = read_waivers()
    if opts.find is not None:
        if opts.clean:
            jobs = [(None, opts.find)]
        else:
            jobs = [(r, opts.find) for r in rows]
        work = lambda job: find(job[0], job[1], opts.pattern, opts.jobs, opts.base, opts.timeout, opts.simulator)
    else:
        jobs = rows
        work = lambda row: check(row, waivers, opts.jobs, opts.base, opts.simulator)

    tally = {"killed": 0, "proven": 0, "survived": 0, "waived": 0, "error": 0, "clean": 0}
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.rows)) as pool:
        for text, result in pool.map(work, jobs):
            print(text, flush=True)
            tally[result] += 1

    if opts.clean:
        print(f"{tally['clean']} clean copies passed, {tally['error']} failed")
        return 0 if tally["error"] == 0 else 1
    print(f"{tally['killed']} killed, {tally['proven']} proven, {tally['survived']} survived, "
          f"{tally['waived']} waived, {tally['error']} not run or not proven")
    if opts.find is not None:
        return 0
    if tally["waived"] > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} rows waived")
        return 1
    return 0 if tally["survived"] == 0 and tally["error"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/**/tests.txt with Verilator, or with
another simulator that takes Verilator's options (--simulator).

A tests.txt holds two kinds of lines:
  build <name> [nocov] <verilator arguments and C++ sources>
  test  <name> <build> [timeout=<s>] [plusargs...]
A test passes when it exits 0, prints 'TEST PASSED' and prints no
'%Error' or failed assertion. Tests named in dv/known_issues.txt are run
and reported, but their failure does not fail the suite.
"""
import argparse
import concurrent.futures as cf
import fnmatch
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
# KLT_BUILD moves the build folder, which must stay two levels below the root
BUILD = (ROOT / os.environ.get("KLT_BUILD", "build/test")).resolve()
FAIL_RE = re.compile(r"%Error|Assertion failed|%Fatal|TEST FAILED")
# A compiler job of the largest testbench builds peaks near 1.2 GB, so two builds of two
# jobs each stay well inside the memory of a two-core machine.
BUILDS_AT_ONCE = 2


def read_lists(areas):
    builds, tests = {}, []
    files = sorted((ROOT / "dv").glob("**/tests.txt"))
    for path in files:
        rel = path.parent.relative_to(ROOT)
        if areas and not any(str(rel).startswith(a.rstrip("/")) for a in areas):
            continue
        for raw in path.read_text().splitlines():
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if words[0] == "build":
                # 'nocov' keeps a build out of coverage collection
                nocov = len(words) > 2 and words[2] == "nocov"
                builds[words[1]] = (path.parent, words[3:] if nocov else words[2:], nocov)
            elif words[0] == "test":
                tests.append((words[1], words[2], words[3:]))
            else:
                raise SystemExit(f"{path}: cannot parse '{raw}'")
    return builds, tests


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build(name, where, args, nocov, coverage, simulator):
    coverage = coverage and not nocov
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    sources = [a for a in args if a.endswith((".cpp", ".cc"))]
    # an elaboration $error stays fatal, because a parameter check must stop the build
    cmd = shlex.split(simulator) + ["-Wno-fatal", "-Werror-USERERROR", "-Wno-lint", "-Wno-style", "--assert",
           "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
           "--Mdir", str(out / "obj"), "-o", str(out / "sim"),
           "+incdir+" + str(ROOT / "include")]
    # the model's run-once code (constructors, initial and settle) is compiled unoptimized,
    # which takes about a quarter off a top-level build. Coverage builds use -Og, which
    # costs about half again their -O0 compile time and runs their tests four to five
    # times faster, so the unit tests no longer outweigh their builds.
    level = "-Og" if coverage else "-O1"
    for option in (f"OPT_FAST={level}", "OPT_SLOW=-O0", f"OPT_GLOBAL={level}"):
        cmd += ["-MAKEFLAGS", option]
    if sources:
        cmd += ["--cc", "--exe", "--build"]
    else:
        cmd += ["--binary", "--timing"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", "-DKLT_COVERAGE"]
    cmd += args
    # every testbench compiles the same simulator runtime, so a compiler cache shared by
    # the builds of one run compiles it once for each set of flags
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    t0 = time.time()
    proc = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True)
    (out / "build.log").write_text(proc.stdout + proc.stderr)
    ok = proc.returncode == 0 and (out / "sim").exists()
    return name, ok, time.time() - t0


def run(test, bname, extra, seed, coverage):
    timeout = 600
    plus = []
    for word in extra:
        if word.startswith("timeout="):
            timeout = int(word.split("=", 1)[1])
        else:
            plus.append(word)
    out = BUILD / bname
    log = BUILD / "logs" / f"{test}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    cmd = [str(out / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+seed={seed}"] + plus
    if coverage:
        cmd.append(f"+verilator+coverage+file+{BUILD / 'cov' / (test + '.dat')}")
        (BUILD / "cov").mkdir(exist_ok=True)
    t0 = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                              timeout=timeout, env=dict(os.environ, KLT_RUN=test))
        text = proc.stdout + proc.stderr
        rc = proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        rc = -1
    log.write_text(text)
    ok = rc == 0 and "TEST PASSED" in text and not FAIL_RE.search(text)
    return test, ok, time.time() - t0, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("-k", "--pattern", default="*")
    ap.add_argument("--area", action="append", default=[])
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)) or 2)
    ap.add_argument("--coverage", action="store_true")
    ap.add_argument("--simulator", default="verilator",
                    help="command that takes Verilator's options and builds each testbench")
    opts = ap.parse_args()

    builds, tests = read_lists(opts.area)
    tests = [t for t in tests if any(fnmatch.fnmatch(t[0], p) for p in opts.pattern.split(","))]
    needed = sorted({t[1] for t in tests})
    missing = [b for b in needed if b not in builds]
    known = known_issues()

    # The top-level builds (nocov), whose tests run longest, go first, then those with the
    # most tests. Builds and tests share the workers, so the tests' wall-clock limits hold as
    # before, and each finished build queues its tests ahead of the next build.
    order = sorted((b for b in needed if b in builds),
                   key=lambda b: (not builds[b][2], -sum(t[1] == b for t in tests)))
    results = {}
    for b in missing:
        print(f"build {b}: FAILED (not defined)")
        for t in tests:
            if t[1] == b:
                results[t[0]] = False
                print(f"FAIL {t[0]} (build {b} failed)")
    with cf.ThreadPoolExecutor(opts.jobs) as pool:
        start_build = lambda b: pool.submit(build, b, *builds[b], opts.coverage, opts.simulator)
        pending = {start_build(b) for b in order[:BUILDS_AT_ONCE]}
        queued = order[BUILDS_AT_ONCE:]
        while pending:
            done, pending = cf.wait(pending, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                result = fut.result()
                if len(result) == 3:
                    name, ok, secs = result
                    print(f"build {name}: {'ok' if ok else 'FAILED'} ({secs:.0f} s)", flush=True)
                    if not ok:
                        print((BUILD / name / "build.log").read_text()[-3000:])
                    for t in tests:
                        if t[1] != name:
                            continue
                        if ok:
                            pending.add(pool.submit(run, t[0], t[1], t[2], opts.seed, opts.coverage))
                        else:
                            results[t[0]] = False
                            print(f"FAIL {t[0]} (build {t[1]} failed)")
                    if queued:
                        pending.add(start_build(queued.pop(0)))
                    continue
                name, ok, secs, log = result
                results[name] = ok
                tag = "PASS" if ok else ("KNOWN" if name in known else "FAIL")
                print(f"{tag} {name} ({secs:.1f} s)", flush=True)
                if not ok:
                    lines = log.read_text().splitlines()
                    print("\n".join("    " + l for l in lines[-15:]))

    gating = {k: v for k, v in results.items() if k not in known}
    known_run = {k: v for k, v in results.items() if k in known}
    for name, ok in sorted(known_run.items()):
        state = "passes now" if ok else "fails"
        print(f"known issue {name}: {state} ({known[name]})")
    passed = sum(1 for v in gating.values() if v)
    failed = sum(1 for v in gating.values() if not v)
    if not results:
        print("no tests selected")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the proof harness testbenches of dv/formal/tests.txt under another simulator.

usage: run_twins.py SEED COMMAND...
COMMAND is the simulator's compile-and-run command. The build arguments of each
test's build line and its plusargs are appended, with +seed=SEED. A test passes
when the command exits 0, prints 'TEST PASSED' and reports no failed check.
"""
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
WORK = ROOT / "build" / "formal" / "twins"
FAIL_RE = re.compile(r"%Error|Assertion failed|%Fatal|TEST FAILED")


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    seed = sys.argv[1]
    command = sys.argv[2:]
    builds, tests = {}, []
    for raw in (ROOT / "dv" / "formal" / "tests.txt").read_text().splitlines():
        words = shlex.split(raw.split("#", 1)[0])
        if not words:
            continue
        if words[0] == "build":
            builds[words[1]] = words[2:]
        elif words[0] == "test":
            tests.append((words[1], words[2], words[3:]))

    WORK.mkdir(parents=True, exist_ok=True)
    failed = 0
    for name, build, plusargs in tests:
        args = [str(ROOT / a) if (ROOT / a).is_file() else a for a in builds.get(build, [])]
        cmd = command + args + plusargs + [f"+seed={seed}"]
        proc = subprocess.run(cmd, cwd=WORK, capture_output=True, text=True)
        text = proc.stdout + proc.stderr
        (WORK / f"{name}.log").write_text(text)
        ok = bool(args) and proc.returncode == 0 and "TEST PASSED" in text and not FAIL_RE.search(text)
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {name}", flush=True)
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())

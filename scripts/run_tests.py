#!/usr/bin/env python3
"""Compile and run every test bench listed under dv/ and print one summary line."""

import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
VERILATOR = [
    "verilator", "--binary", "--assert", "--timing", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1", "--top-module", "tb",
]


def benches(selected):
    """Yield (name, file list, test list) for every bench that has a test list."""
    found = []
    top = ROOT / "dv" / "tb"
    for name, flist, tests in (("top", "tb.f", "tests.txt"), ("top_c2c", "tb_c2c.f", "tests_c2c.txt")):
        if (ROOT / "dv" / tests).exists():
            found.append((name, top / flist, ROOT / "dv" / tests))
    for folder in sorted((ROOT / "dv" / "unit").glob("*")):
        if (folder / "tests.txt").exists():
            found.append((folder.name, folder / "tb.f", folder / "tests.txt"))
    return [b for b in found if not selected or b[0] in selected]


def read_runs(list_file):
    """Each line is 'name plusargs... [# known-issue: reason]'."""
    runs = []
    for line in list_file.read_text().splitlines():
        text, _, comment = line.partition("#")
        words = text.split()
        if not words:
            continue
        known = comment.strip().startswith("known-issue")
        runs.append((words[0], words[1:], known, comment.strip()))
    return runs


def compile_bench(name, flist, jobs):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    cmd = VERILATOR + ["-j", str(jobs), "-f", str(flist), "-Mdir", str(out)]
    log = out / "compile.log"
    with log.open("w") as handle:
        code = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return code == 0, log


def run_one(name, test, args, timeout):
    exe = BUILD / name / "Vtb"
    log = BUILD / name / f"{test}.log"
    start = time.time()
    try:
        with log.open("w") as handle:
            code = subprocess.call([str(exe)] + args, cwd=ROOT, stdout=handle,
                                   stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock limit of {timeout} s", log, time.time() - start
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    reason = ""
    if not passed:
        bad = [l for l in text.splitlines() if "TEST FAILED" in l or "Error" in l]
        reason = bad[0].strip() if bad else f"exit code {code}, no TEST PASSED line"
    return passed, reason, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("bench", nargs="*", help="bench names to run (default all)")
    opts = parser.parse_args()

    selected = benches(opts.bench)
    if not selected:
        print("no test benches found")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = known_passed = 0
    compile_jobs = max(1, opts.jobs // max(1, min(len(selected), opts.jobs)))
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        # the two top-level benches are most of the compile time, so they get more jobs
        builds = {b[0]: pool.submit(compile_bench, b[0], b[1],
                                    max(compile_jobs, opts.jobs // 2) if b[0].startswith("top") else compile_jobs)
                  for b in selected}
        runs = []
        for name, _, list_file in selected:
            ok, log = builds[name].result()
            entries = read_runs(list_file)
            if not ok:
                print(f"FAIL {name}: compile error, see {log.relative_to(ROOT)}")
                failed += len(entries) or 1
                continue
            if not entries:
                print(f"FAIL {name}: empty test list")
                failed += 1
                continue
            for test, args, known, comment in entries:
                runs.append((name, test, known, comment,
                             pool.submit(run_one, name, test, args, opts.timeout)))
        for name, test, known, comment, job in runs:
            ok, reason, log, secs = job.result()
            tag = f"{name}/{test}"
            if ok and not known:
                passed += 1
                print(f"PASS {tag} ({secs:.0f} s)")
            elif ok and known:
                known_passed += 1
                print(f"PASS {tag} ({secs:.0f} s), listed as a known issue")
            elif known:
                known_failed += 1
                print(f"KNOWN {tag}: {reason} [{comment}]")
            else:
                failed += 1
                print(f"FAIL {tag}: {reason}, see {log.relative_to(ROOT)}")

    if known_failed or known_passed:
        print(f"known issues: {known_failed} failing as listed, {known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

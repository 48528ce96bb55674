#!/usr/bin/env python3
"""Compile and run every test bench listed under dv/ and print one summary line."""

import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
COVERAGE = ROOT / "build" / "cov"
# Only the per-cycle code is optimized (OPT_FAST). The cold constructor code, which holds one
# registration call per coverage point in a single function, stays unoptimized, because gcc takes
# many times longer to optimize that function than to compile it.
VERILATOR = [
    "verilator", "--binary", "--assert", "--timing", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O1", "--top-module", "tb",
]
# every bench is built with line and branch coverage of the RTL and the cover points, so that
# the test runs also give the coverage data; exclusions are in dv/coverage.vlt
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]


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
    """Each line is 'name plusargs... [# known-issue: reason | expect: text of the expected failure]'.

    The third field of a run is the expected failure text of a known-issue row, "" for such a row
    without one, and None for any other row.
    """
    runs = []
    for line in list_file.read_text().splitlines():
        text, _, comment = line.partition("#")
        words = text.split()
        if not words:
            continue
        comment = comment.strip()
        expected = None
        if comment.startswith("known-issue"):
            expected = comment.partition("| expect:")[2].strip()
        runs.append((words[0], words[1:], expected, comment))
    return runs


def compile_bench(name, flist, jobs, build=BUILD, coverage=True):
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    cmd = VERILATOR + ["-j", str(jobs)]
    cmd += COVERAGE_OPTIONS if coverage else []
    cmd += ["-f", str(flist), "-Mdir", str(out)]
    log = out / "compile.log"
    with log.open("w") as handle:
        code = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return code == 0, log


def test_passed(code, text):
    """The pass rule of a run: exit code 0, a TEST PASSED line and no TEST FAILED line."""
    return code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text


# lines that report a failure, and the lines with which the testbench or the simulator ends any
# failing run: the testbench's error total and its closing $fatal, and the stop after every $fatal
# or failed assertion
FAILURE = re.compile(r"TEST FAILED|Error|%Fatal|further errors are counted")
CLOSING = re.compile(r"^TEST FAILED: \d+ errors$|%Fatal: .*: TEST FAILED$|%Error: \S+: Verilog \$stop$")


def failure_lines(text):
    return [l.strip() for l in text.splitlines() if FAILURE.search(l)]


def known_failure(code, text, expected):
    """Whether a failing run of a known-issue row failed exactly as its row says.

    Every failure line must hold the expected text or be a closing line, at least one must hold
    it, and the run must have stopped through the testbench or an assertion (exit code 1 and the
    simulator's stop line), so a crash, a watchdog, a second check or an error that is counted and
    not printed makes the run a failure. Returns (known, reason).
    """
    if not expected:
        return False, "known-issue row without the text of its expected failure ('| expect: ...')"
    lines = failure_lines(text)
    other = [l for l in lines if expected not in l and not CLOSING.search(l)]
    if other:
        return False, f"failure other than the listed one: {other[0]}"
    matched = [l for l in lines if expected in l]
    if not matched:
        bad = [l for l in lines if not CLOSING.search(l)] or lines
        return False, (f"the listed failure '{expected}' is absent: "
                       + (bad[0] if bad else f"exit code {code}, no TEST PASSED line"))
    if code != 1 or not any("Verilog $stop" in l for l in lines):
        return False, f"the run did not end through the testbench or an assertion (exit code {code})"
    return True, matched[0]


def run_one(name, test, args, timeout, build=BUILD, expected=None):
    """Run one test. A failing run of a known-issue row (expected not None) is judged by
    known_failure and returns passed False with known True when it failed as listed."""
    exe = build / name / "Vtb"
    log = build / name / f"{test}.log"
    args = args + [f"+verilator+coverage+file+{build / name / test}.dat"]
    start = time.time()
    try:
        with log.open("w") as handle:
            code = subprocess.call([str(exe)] + args, cwd=ROOT, stdout=handle,
                                   stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, False, f"wall-clock limit of {timeout} s", log, time.time() - start
    text = log.read_text(errors="replace")
    passed = test_passed(code, text)
    known = False
    reason = ""
    if not passed and expected is not None:
        known, reason = known_failure(code, text, expected)
    elif not passed:
        bad = [l for l in failure_lines(text) if not CLOSING.search(l)] or failure_lines(text)
        reason = bad[0] if bad else f"exit code {code}, no TEST PASSED line"
    return passed, known, reason, log, time.time() - start


def read_points(data_file):
    """Each point of a verilator_coverage data file as a dict of its fields and its count."""
    points = []
    for line in data_file.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        text, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in text.split("\x01") if "\x02" in item)
        points.append((fields, int(count)))
    return points


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if first:
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def coverage_report(data_files, target):
    """Merge the runs, then report line and branch coverage of rtl/ per file and the cover points."""
    merged = COVERAGE / "coverage.dat"
    code = subprocess.call(["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
                           cwd=ROOT)
    if code != 0 or not merged.exists():
        print("FAIL coverage: verilator_coverage could not merge the data")
        return False
    lines, branches, covers, unit_covers = {}, {}, {}, {}
    for fields, count in read_points(merged):
        source, kind = fields.get("f", ""), fields.get("t", "")
        if kind == "line" and source.startswith("rtl/"):
            for number in span(fields.get("S", fields.get("l", ""))):
                key = (source, number)
                lines[key] = lines.get(key, False) or count > 0
        elif kind == "branch" and source.startswith("rtl/"):
            key = (source, fields.get("l"), fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, False) or count > 0
        elif kind == "user" and source.endswith("azd_tb_cover.sv"):
            key = fields.get("h", "")
            key = key if key.endswith("." + fields.get("o", "")) else f"{key}.{fields.get('o', '')}"
            covers[key] = covers.get(key, 0) + count
        elif kind == "covergroup" and source.endswith("azd_tb_cover.sv") and "bin_type" not in fields:
            key = fields.get("h", "")
            covers[key] = covers.get(key, 0) + count
        elif kind == "covergroup" and source.startswith("dv/unit/") and "bin_type" not in fields:
            # cover points of the test plan that only a unit bench reaches, named after the bench
            key = f"{source.split('/')[2]}:{fields.get('h', '')}"
            covers[key] = covers.get(key, 0) + count
        elif kind == "user" and source.startswith("rtl/checkers/"):
            key = f"{source.split('/')[-1]}:{fields.get('o', '')}"
            unit_covers[key] = unit_covers.get(key, 0) + count
    units = sorted({key[0] for key in lines} | {key[0] for key in branches})
    if not units:
        print("FAIL coverage: no RTL coverage points in the data")
        return False

    def ratio(table, unit=None):
        keys = [k for k in table if unit is None or k[0] == unit]
        hit = sum(1 for k in keys if table[k])
        return hit, len(keys), 100.0 * hit / len(keys) if keys else 100.0

    # a file of rtl/ without any line point must carry its reason in dv/coverage.vlt
    reasons = {}
    for text in (ROOT / "dv" / "coverage.vlt").read_text().splitlines():
        if text.startswith("// unmeasured "):
            path, _, reason = text[len("// unmeasured "):].partition(":")
            reasons[path.strip()] = reason.strip()
    measured = {key[0] for key in lines}
    unmeasured = sorted(str(f.relative_to(ROOT)) for f in (ROOT / "rtl").rglob("*.v")
                        if str(f.relative_to(ROOT)) not in measured)
    unexplained = [f for f in unmeasured if f not in reasons]

    report = [f"{'unit':44} {'lines':>16} {'branches':>16}"]
    for unit in units + [None]:
        lh, lt, lp = ratio(lines, unit)
        bh, bt, bp = ratio(branches, unit)
        report.append(f"{unit or 'total':44} {lh:6}/{lt:<6} {lp:5.1f}% {bh:6}/{bt:<6} {bp:5.1f}%")
    # points no test hits yet, each with its reason, are reported and do not fail the target
    listed = {}
    for text in (ROOT / "dv" / "coverage_known.txt").read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            point, _, reason = text.partition(" ")
            listed[point] = reason.strip()
    stale = sorted(k for k in listed if k not in covers)
    all_missed = sorted(k for k, n in covers.items() if n == 0)
    missed = [k for k in all_missed if k not in listed]
    report.append(f"cover points: {len(covers) - len(all_missed)} of {len(covers)} hit")
    report += [f"cover point not hit: {k}" for k in missed]
    report += [f"cover point not hit, listed as a known issue: {k} ({listed[k]})"
               for k in all_missed if k in listed]
    report += [f"cover point listed in dv/coverage_known.txt is now hit: {k}"
               for k in listed if covers.get(k, 0) > 0]
    report += [f"cover point listed in dv/coverage_known.txt does not exist: {k}" for k in stale]
    report += [f"file without line points, reason in dv/coverage.vlt: {f}" for f in unmeasured
               if f in reasons]
    report += [f"file without line points and no reason in dv/coverage.vlt: {f}" for f in unexplained]
    unit_missed = sorted(k for k, n in unit_covers.items() if n == 0)
    report.append(f"checker cover properties, not judged: {len(unit_covers) - len(unit_missed)} "
                  f"of {len(unit_covers)} hit")
    report += [f"checker cover property not hit: {k}" for k in unit_missed]
    (COVERAGE / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    total_lines, total_branches = ratio(lines)[2], ratio(branches)[2]
    ok = (total_lines >= target and total_branches >= target and bool(covers) and not missed
          and not stale and not unexplained)
    if not covers:
        print("no cover points in the data, the top-level benches did not run")
    print(f"{'PASS' if ok else 'FAIL'} coverage: lines {total_lines:.1f}%, branches "
          f"{total_branches:.1f}%, target {target:.0f}%, {len(missed)} cover points not hit, "
          f"{len(all_missed) - len(missed)} listed as known issues")
    return ok


def report_runs(selected, target):
    """Merge the data of every listed run; a bench without data or a run without its file is named."""
    data = []
    for name, _, list_file in selected:
        found = [BUILD / name / f"{test}.dat" for test, _, _, _ in read_runs(list_file)]
        for lost in [f for f in found if not f.exists()]:
            print(f"no coverage data from {lost.relative_to(ROOT)}")
        found = [f for f in found if f.exists()]
        if not found:
            print(f"FAIL coverage: no data from bench {name}, run make test first")
            return False
        data += found
    COVERAGE.mkdir(parents=True, exist_ok=True)
    return coverage_report(data, target)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    parser.add_argument("bench", nargs="*", help="bench names to run (default all)")
    parser.add_argument("--report", action="store_true",
                        help="merge and report the coverage data that the test runs left in build/test")
    opts = parser.parse_args()
    build = BUILD
    if opts.report:
        return 0 if report_runs(benches(opts.bench), opts.target) else 1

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
                                    max(compile_jobs, opts.jobs // 2) if b[0].startswith("top") else compile_jobs,
                                    build)
                  for b in selected}
        # each bench's runs start as soon as it is built, so the unit tests run beside the top compiles
        lists = {name: list_file for name, _, list_file in selected}
        runs = []
        for built in cf.as_completed(builds.values()):
            name = next(n for n, job in builds.items() if job is built)
            ok, log = built.result()
            entries = read_runs(lists[name])
            if not ok:
                print(f"FAIL {name}: compile error, see {log.relative_to(ROOT)}")
                failed += len(entries) or 1
                continue
            if not entries:
                print(f"FAIL {name}: empty test list")
                failed += 1
                continue
            for test, args, expected, comment in entries:
                (build / name / f"{test}.dat").unlink(missing_ok=True)
                runs.append(pool.submit(run_one, name, test, args, opts.timeout, build, expected))
                runs[-1].entry = (name, test, expected, comment)
        for job in cf.as_completed(runs):
            name, test, expected, comment = job.entry
            ok, known, reason, log, secs = job.result()
            tag = f"{name}/{test}"
            listed = expected is not None
            if ok and not listed:
                passed += 1
                print(f"PASS {tag} ({secs:.0f} s)", flush=True)
            elif ok:
                known_passed += 1
                print(f"PASS {tag} ({secs:.0f} s), listed as a known issue", flush=True)
            elif known:
                known_failed += 1
                print(f"KNOWN {tag}: {reason} [{comment}]", flush=True)
            else:
                failed += 1
                note = " (a known-issue row)" if listed else ""
                print(f"FAIL {tag}: {reason}{note}, see {log.relative_to(ROOT)}", flush=True)

    if known_failed or known_passed:
        print(f"known issues: {known_failed} failing as listed, {known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

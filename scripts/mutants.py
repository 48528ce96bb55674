#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv, or run them against their tests.

draw: the candidate lines of each group of RTL files (comma-separated) are pooled and
shuffled with shuf (fixed random source), and the first control line and the first
data line of the group are taken, or one of them, alternating, when its count is 1.
Each line's fault is the first operator of OPERATORS that applies, rotated by the row
number so that the operators spread. Rows are only ever appended.

run: each row's test is first compiled and run on the unchanged design, and a row
whose test does not pass there fails. The row is then applied to a copy of the tree
under build/mutants/<id> and its test is compiled and run there with the flags of
scripts/run_tests.py. When the old text is not at the row's line, the unique line of
the file holding it is used and the run says so; a text that is gone or not unique
fails the row. A mutant is killed when the test fails or its cycle watchdog fires;
a build error or a wall-clock time-out is not a kill. A survivor passes only when its
last column says "equivalent" and names its proof under dv/formal/mutants, which is run
again and must pass within the time limit, or carries one of at most two waivers with a
reason. A survivor marked "open" is reported as a listed known issue until it gets a test
or a proof.
"""

import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is a one-line fault that is applied to a copy of the\n"
          "# design, never to the product, and must make the named test fail.\n"
          "# id\tfile\tline\tclass\toperator\told\tnew\tbench\ttest\tproof or waiver\n")

# operator name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bit1-to-0", r"1'b1", "1'b0"),
    ("bit0-to-1", r"1'b0", "1'b1"),
    ("add-to-sub", r"(?<=\w|\)) \+ (?=\w|\()", " - "),
    ("sub-to-add", r"(?<=\w|\)) - (?=\w|\()", " + "),
    ("not-drop", r"!(?=[\w(])", ""),
    ("band-to-bor", r"(?<=\w|\)) & (?=[\w(~])", " | "),
    ("bor-to-band", r"(?<=\w|\)) \| (?=[\w(~])", " & "),
    ("xor-to-and", r"(?<=\w|\)) \^ (?=[\w(~])", " & "),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![->])>(?![>=])", ">="),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|state|valid|_en\b|enable|ready|lock|cnt|count|ptr|"
                     r"full|empty|hold|adv|take|err|bad|last|first|sop|eop|_q\b")
SKIP = re.compile(r"^\s*(//|for\s*\(|input|output|inout|wire|reg|integer|localparam|parameter|`|module|"
                  r"endmodule|end\b|begin\b|else\s*$|default|endcase|genvar|generate|endgenerate)")


def candidates(path):
    lines = path.read_text().splitlines()
    out = []
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        if any(re.search(p, code) for _, p, _ in OPERATORS):
            out.append((number, code))
    return out


def shuffled(items, seed):
    source = ROOT / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"azd-mutants-{seed}\n" * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.split("\t"))
    return rows


def draw(opts):
    rows = read_table()
    used = {(r[1], r[2]) for r in rows}
    next_id = len(rows) + 1
    new_rows = []
    for spec in opts.files:
        files, bench, test, count = (spec.split(":") + ["2"])[:4]
        pool = [(file, number, code) for file in files.split(",") for number, code in candidates(ROOT / file)]
        picked = {"control": None, "data": None}
        for file, number, code in shuffled(pool, opts.seed + next_id):
            kind = "control" if CONTROL.search(code) else "data"
            if picked[kind] is None and (file, str(number)) not in used:
                picked[kind] = (file, number, code)
        kinds = ("control", "data") if count == "2" else (("control",) if next_id % 2 else ("data",))
        for kind in kinds:
            if picked[kind] is None:
                continue
            file, number, code = picked[kind]
            applicable = [op for op in OPERATORS if re.search(op[1], code)]
            name, pattern, repl = applicable[next_id % len(applicable)]
            old = (ROOT / file).read_text().splitlines()[number - 1]
            new = re.sub(pattern, repl, old, count=1)
            new_rows.append([f"M{next_id:02d}", file, str(number), kind, name,
                             old.strip(), new.strip(), bench, test, ""])
            next_id += 1
    with TABLE.open("a" if TABLE.exists() else "w") as handle:
        if handle.tell() == 0:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


def apply(work, file, line, old, new):
    """Write the fault into the copy; return the line used and a note, or None and the reason."""
    target = work / file
    lines = target.read_text().splitlines(keepends=True)
    number = int(line)
    note = ""
    if number > len(lines) or lines[number - 1].strip() != old:
        # a line that moved is followed only when its text stands exactly once in the file
        found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
        if len(found) != 1:
            return None, f"line gone, {len(found)} lines of {file} hold the old text"
        number = found[0]
        note = f", line {line} moved to {number}"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    target.write_text("".join(lines))
    return number, note


def build_and_run(work, obj, bench, tests, timeout):
    """Compile bench from work into obj and run each test; return {test: "passed", "failed" or why not}."""
    found = run_tests.benches([bench])
    if not found:
        return {test: f"no bench {bench}" for test in tests}
    _, flist, list_file = found[0]
    runs = {name: args for name, args, _, _ in run_tests.read_runs(list_file)}
    obj.mkdir(parents=True, exist_ok=True)
    build = subprocess.run(run_tests.VERILATOR + ["-j", "2", "-f", str(flist.relative_to(ROOT)),
                                                  "-Mdir", str(obj)],
                           cwd=work, capture_output=True, text=True)
    results = {}
    for test in tests:
        if test not in runs:
            results[test] = f"test {test} not in {list_file.relative_to(ROOT)}"
        elif build.returncode != 0:
            results[test] = "no build"
        else:
            try:
                result = subprocess.run([str(obj / "Vtb")] + runs[test], cwd=work, capture_output=True,
                                        text=True, timeout=timeout)
            except subprocess.TimeoutExpired:
                results[test] = "wall-clock time-out"
                continue
            text = result.stdout + result.stderr
            (obj / f"{test}.log").write_text(text)
            results[test] = "passed" if run_tests.test_passed(result.returncode, text) else "failed"
    return results


def run_row(row, timeout):
    """Return the row's outcome (killed, survived, proved, or why it did not run) and a note."""
    ident, file, line, _, _, old, new, bench, test, waiver = row
    work = ROOT / "build" / "mutants" / ident
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, work / part)
    number, note = apply(work, file, line, old, new)
    if number is None:
        return note, ""
    outcome = build_and_run(work, work / "obj", bench, [test], timeout)[test]
    if outcome != "passed":
        return ("killed" if outcome == "failed" else outcome), note
    proof = re.search(r"dv/formal/mutants/\S+\.sby", waiver)
    if not (waiver.startswith("equivalent") and proof):
        return "survived", note
    # a claimed equivalence holds only while its proof passes on the current files
    proc = subprocess.Popen(["sby", "-f", "--prefix", str(work / "proof"), proof.group(0)], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        text = proc.communicate(timeout=timeout)[0]
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        return "survived, its proof timed out", note
    if proc.returncode != 0 or "DONE (PASS" not in text:
        return "survived, its proof did not pass", note
    return "proved", note


def run(opts):
    rows = [(r + [""] * 10)[:10] for r in read_table()]
    if opts.only:
        rows = [r for r in rows if r[0] in opts.only]
    if not rows:
        print("no mutants in the table")
        print("0 passed, 1 failed")
        return 1
    counts = {"ok": 0, "waived": 0, "known": 0, "bad": 0}
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        # a test that fails on the unchanged design would count every fault as killed
        wanted = {}
        for row in rows:
            wanted.setdefault(row[7], set()).add(row[8])
        base = dict(zip(wanted, pool.map(
            lambda b: build_and_run(ROOT, ROOT / "build" / "mutants" / f"base-{b}", b, sorted(wanted[b]),
                                    opts.timeout), wanted)))
        todo = [r for r in rows if base[r[7]][r[8]] == "passed"]
        for row in rows:
            if row not in todo:
                counts["bad"] += 1
                print(f"{row[0]} not run, {row[8]} on the unchanged design: {base[row[7]][row[8]]}")
        for row, (status, note) in zip(todo, pool.map(lambda r: run_row(r, opts.timeout), todo)):
            ident, waiver = row[0], row[9]
            if status in ("killed", "proved"):
                kind = "ok"
            elif status == "survived" and waiver.startswith("open"):
                kind = "known"
            elif status == "survived" and waiver and not waiver.startswith("equivalent"):
                kind = "waived"
            else:
                kind = "bad"
            counts[kind] += 1
            print(f"{ident} {status}{note}" + (f", {waiver}" if status != "killed" and waiver else ""))
    if counts["waived"] > 2:
        print(f"{counts['waived']} waivers, at most two are allowed")
        counts["bad"] += 1
    print(f"mutants: {counts['ok']} killed or proved equivalent, {counts['waived']} waived, "
          f"{counts['known']} open and listed, {counts['bad']} not killed")
    return 1 if counts["bad"] else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", type=int, default=2026)
    d.add_argument("files", nargs="+", help="file[,file...]:bench:test[:count], count 1 or 2")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--timeout", type=int, default=600, help="seconds for each test and each proof")
    r.add_argument("only", nargs="*")
    opts = parser.parse_args()
    return draw(opts) if opts.command == "draw" else run(opts)


if __name__ == "__main__":
    sys.exit(main() or 0)

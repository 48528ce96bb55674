#!/usr/bin/env python3
"""Write the mutated copy of one row of dv/mutants.tsv, with its module renamed <name>_mut.

Run from the repository root (or a copy of its rtl/ and dv/mutants.tsv): mutate.py <id> <out-dir> [keep]
With keep, the module keeps its name, so that a parent can be read around it.
"""

import pathlib
import re
import sys

ident, out = sys.argv[1], pathlib.Path(sys.argv[2])
rows = [line.split("\t") for line in pathlib.Path("dv/mutants.tsv").read_text().splitlines()]
file, number, old, new = next((r[1], int(r[2]), r[5], r[6]) for r in rows if r[0] == ident)
path = pathlib.Path(file)
lines = path.read_text().splitlines(keepends=True)
if number > len(lines) or lines[number - 1].strip() != old:
    # a moved line is followed only when its text stands exactly once in the file
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(f"{ident}: {len(found)} lines of {file} read: {old}")
    print(f"{ident}: line {number} of {file} moved to {found[0]}")
    number = found[0]
lines[number - 1] = lines[number - 1].replace(old, new)
text = "".join(lines)
name = path.stem if sys.argv[3:] == ["keep"] else f"{path.stem}_mut"
text = re.sub(rf"^module {path.stem}\b", f"module {name}", text, count=1, flags=re.M)
out.mkdir(parents=True, exist_ok=True)
(out / f"{name}.v").write_text(text)

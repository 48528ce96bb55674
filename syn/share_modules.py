#!/usr/bin/env python3
# Two per-instance modules of the slang front end are the same when their
# text matches after their child types are merged and the numbered internal
# names ($123) are renumbered in order of appearance.
import collections
import hashlib
import re
import sys

BLOCK = re.compile(r"((?:^attribute [^\n]*\n)*)^module (\S+)\n(.*?^end\n)", re.S | re.M)
CELL = re.compile(r"^(  cell )(\S+)( )", re.M)
NUMBER = re.compile(r"\$[0-9]+(?=[\s_$.\[]|$)", re.M)


def main(source, target):
    text = open(source).read()
    blocks = {}
    for match in BLOCK.finditer(text):
        blocks[match.group(2)] = (match.group(1), match.group(3))

    # children before parents
    order = []
    seen = set()

    def visit(name):
        if name in seen or name not in blocks:
            return
        seen.add(name)
        for child in CELL.findall(blocks[name][1]):
            visit(child[1])
        order.append(name)

    for name in blocks:
        visit(name)

    kept = {}
    first = {}
    for name in order:
        attributes, body = blocks[name]
        body = CELL.sub(lambda m: m.group(1) + kept.get(m.group(2), m.group(2)) + m.group(3), body)
        blocks[name] = (attributes, body)
        numbers = {}
        shape = NUMBER.sub(lambda m: numbers.setdefault(m.group(0), "$%d" % len(numbers)), body)
        key = (name.split("$")[0], hashlib.sha1((attributes + shape).encode()).hexdigest())
        kept[name] = first.setdefault(key, name)

    uses = collections.Counter()
    for name in set(kept.values()):
        for child in CELL.findall(blocks[name][1]):
            uses[child[1]] += 1

    with open(target, "w") as out:
        out.write(text[: BLOCK.search(text).start()])
        for name in order:
            if kept[name] != name:
                continue
            attributes, body = blocks[name]
            if uses[name] > 1 and "attribute \\blackbox" not in attributes:
                attributes += "attribute \\keep_hierarchy 1\n"
            out.write(attributes + "module " + name + "\n" + body)
    merged = len(blocks) - len(set(kept.values()))
    print("merged %d of %d modules, %d marked to keep" % (
        merged, len(blocks), sum(1 for n in set(kept.values()) if uses[n] > 1)))


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])

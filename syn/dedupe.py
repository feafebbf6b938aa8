#!/usr/bin/env python3
"""Merges identical modules in an RTLIL file.

read_slang emits one module per instance, so the sixteen tiles and the repeated blocks
inside them reach synthesis as hundreds of copies. Modules whose text is the same once
their submodules are merged become one module, bottom up, and every instance points to it.
Generated names carry a global counter ($procmux$25749), so the counters are renumbered
in order of appearance before two modules are compared.
"""
import re
import sys

CELL = re.compile(r"^(\s+cell )(\S+)( .*)$")
COUNTER = re.compile(r"\$(\d+)(?!\d)")


def renumber(lines):
    numbers = {}

    def replace(match):
        return "$n" + str(numbers.setdefault(match.group(1), len(numbers)))

    return [COUNTER.sub(replace, line) for line in lines]


def split(text):
    """Returns the file's preamble and its modules as (name, attribute lines, body lines)."""
    preamble = []
    modules = []
    pending = []
    current = None
    for line in text.split("\n"):
        if current is None:
            if line.startswith("module "):
                current = (line[len("module "):], pending, [])
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            elif line:
                preamble.append(line)
        elif line == "end":
            modules.append(current)
            current = None
        else:
            current[2].append(line)
    if current is not None or pending:
        sys.exit("dedupe: unterminated module in RTLIL input")
    return preamble, modules


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        preamble, modules = split(handle.read())

    bodies = {name: (attributes, body) for name, attributes, body in modules}
    children = {}
    for name, (_, body) in bodies.items():
        children[name] = {m.group(2) for m in map(CELL.match, body) if m and m.group(2) in bodies}

    # canonical name of each module, children first
    canonical = {}
    seen = {}

    def visit(name):
        if name in canonical:
            return canonical[name]
        for child in sorted(children[name]):
            visit(child)
        attributes, body = bodies[name]
        # library cells stay as they are
        if any(line.split()[1] in ("\\blackbox", "\\whitebox") for line in attributes):
            canonical[name] = name
            return name
        key_lines = [line for line in attributes if not line.startswith("attribute \\top ")]
        for line in body:
            match = CELL.match(line)
            if match and match.group(2) in bodies:
                line = match.group(1) + canonical[match.group(2)] + match.group(3)
            key_lines.append(line)
        key = "\n".join(renumber(key_lines))
        canonical[name] = seen.setdefault(key, name)
        return canonical[name]

    sys.setrecursionlimit(10000)
    for name in bodies:
        visit(name)

    out = list(preamble)
    kept = 0
    for name, attributes, body in modules:
        if canonical[name] != name:
            continue
        kept += 1
        out.extend(attributes)
        out.append("module " + name)
        for line in body:
            match = CELL.match(line)
            if match and match.group(2) in bodies:
                line = match.group(1) + canonical[match.group(2)] + match.group(3)
            out.append(line)
        out.append("end")
    with open(target, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"dedupe: {len(modules)} modules in, {kept} out")


if __name__ == "__main__":
    main()

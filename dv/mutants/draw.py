#!/usr/bin/env python3
"""Draw one-line RTL mutants for a unit and append them to the mutant table.

usage: draw.py [--since REV] UNIT TEST COUNT SEED FILE...

Candidate lines are drawn once with shuf (seeded); the first operator from the
fixed list below that applies to a drawn line gives its fault. Half of each
draw is taken from control lines (conditions, state, handshakes). With --since,
only lines added or changed after commit REV are candidates.
"""
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("negate-if", re.compile(r"\bif \((.*)\)(\s*begin)?\s*$"), None),
    ("eq-to-ne", re.compile(r" == "), " != "),
    ("ne-to-eq", re.compile(r" != "), " == "),
    ("and-to-or", re.compile(r" && "), " || "),
    ("or-to-and", re.compile(r" \|\| "), " && "),
    ("lt-to-le", re.compile(r" < "), " <= "),
    ("ge-to-gt", re.compile(r" >= "), " > "),
    ("plus-to-minus", re.compile(r" \+ "), " - "),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("drop-not", re.compile(r"!(?=[a-z_(])"), ""),
    ("bitand-to-bitor", re.compile(r" & "), " | "),
]

CONTROL = re.compile(r"\bif \(|\bcase\b|state|valid|ready|_en\b|enable|ack|grant|credit")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|a_\w+\s*:|\$|`|input|output|localparam|parameter|typedef|import)")


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if name == "negate-if":
            match = pattern.search(text)
            if match and "else" not in text:
                cond = match.group(1)
                return name, text.replace(f"if ({cond})", f"if (!({cond}))", 1)
            continue
        if pattern.search(text):
            return name, pattern.sub(replacement, text, count=1)
    return None, None


def changed_lines(rev, path):
    out = subprocess.run(["git", "diff", "-U0", rev, "--", path], capture_output=True, text=True,
                         check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out.stdout, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + length))
    return numbers


def candidates(files, since=None):
    lines = []
    for path in files:
        in_assert = False
        wanted = changed_lines(since, path) if since else None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "`endif" in text:
                        in_assert = False
                    continue
                if SKIP.search(text) or not text.strip():
                    continue
                if wanted is not None and number not in wanted:
                    continue
                name, new = mutate(text.rstrip("\n"))
                if name:
                    lines.append((path, number, text.rstrip("\n"), new, bool(CONTROL.search(text))))
    return lines


def shuffled(items, seed):
    keys = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(f"shuf --random-source=<(yes {seed})", input=keys, capture_output=True,
                         text=True, shell=True, executable="/bin/bash", check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    args = sys.argv[1:]
    since = None
    if args and args[0] == "--since":
        since, args = args[1], args[2:]
    unit, test, count, seed = args[0], args[1], int(args[2]), args[3]
    files = args[4:]
    pool = shuffled(candidates(files, since), seed)
    control = [c for c in pool if c[4]]
    data = [c for c in pool if not c[4]]
    picked = control[: (count + 1) // 2] + data[: count // 2]
    with open(TABLE) as handle:
        rows = [line for line in handle if line.strip() and not line.startswith("#")]
    # ids are never reused, also after a row has left the table
    next_id = max(int(line.split("\t")[0][1:]) for line in rows) + 1 if rows else 1
    with open(TABLE, "a") as handle:
        for path, number, old, new, is_control in picked:
            kind = "control" if is_control else "data"
            handle.write(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{old.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()

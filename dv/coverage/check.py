#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

TARGET = 90.0
COVER_FILE = "dv/tb/tb_cover.sv"
EXCLUSIONS = "dv/coverage/exclusions.tsv"


def parse_points(path, keep):
    # one point per line: C '<key>\x02<value>\x01...' <count>
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '") or not keep(text):
                continue
            end = text.rindex("' ")
            fields = {}
            for item in text[3:end].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(text[end + 2:])))
    return points


def load_exclusions(errors):
    excluded = {}
    if not os.path.exists(EXCLUSIONS):
        errors.append(f"{EXCLUSIONS} is missing")
        return excluded
    with open(EXCLUSIONS, encoding="utf-8") as table:
        for number, row in enumerate(table, 1):
            row = row.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            cells = row.split("\t")
            if len(cells) != 3 or not cells[2].strip():
                errors.append(f"{EXCLUSIONS}:{number}: needs file, line text and reason")
                continue
            path, text, reason = cells
            if not os.path.exists(path):
                errors.append(f"{EXCLUSIONS}:{number}: {path} does not exist")
                continue
            with open(path, encoding="utf-8") as source:
                lines = source.read().split("\n")
            if text == "*":
                matches = list(range(1, len(lines) + 1))
            else:
                matches = [i + 1 for i, line in enumerate(lines) if line.strip() == text.strip()]
            if not matches:
                errors.append(f"{EXCLUSIONS}:{number}: no line of {path} reads '{text}'")
                continue
            for line in matches:
                excluded[(path, line)] = (number, reason)
    return excluded


def run_name(path):
    name = os.path.basename(path)[: -len(".dat")]
    kind, _, test = name.partition("_")
    return test.split(".")[0] if kind in ("top", "unit") else name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    errors = []
    data_dir = os.path.join(args.build, "coverage")
    out_dir = os.path.join(data_dir, "report")
    runs = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not runs:
        print(f"FAIL coverage: no data file in {data_dir} (run make test first)")
        return 1
    tool = shutil.which("verilator_coverage")
    if not tool:
        print("FAIL coverage: verilator_coverage is not on PATH")
        return 1
    os.makedirs(out_dir, exist_ok=True)

    # merge every run
    merged = os.path.join(out_dir, "merged.dat")
    result = subprocess.run([tool, "--write", merged] + runs, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print("FAIL coverage: verilator_coverage could not merge the data files")
        print(result.stdout + result.stderr)
        return 1

    # line and branch points over rtl/, merged over instances
    counts = collections.defaultdict(int)
    for fields, count in parse_points(merged, lambda text: "\x01f\x02rtl/" in text):
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        counts[key] += count
    if not counts:
        errors.append("no line or branch point of rtl/ in the data (was the build instrumented?)")

    excluded = load_exclusions(errors)
    used_exclusions = set()
    totals = {kind: [0, 0] for kind in ("line", "branch")}
    units = collections.defaultdict(lambda: {kind: [0, 0] for kind in ("line", "branch")})
    uncovered = []
    for (path, line, column, kind, comment), count in sorted(counts.items()):
        if (path, line) in excluded:
            number, _ = excluded[(path, line)]
            used_exclusions.add(number)
            if count:
                errors.append(f"{path}:{line} is excluded by row {number} of {EXCLUSIONS} and was hit")
            continue
        unit = path.split("/")[1] if path.count("/") > 1 else "rtl"
        for figure in (totals[kind], units[unit][kind]):
            figure[0] += 1
            figure[1] += 1 if count else 0
        if not count:
            uncovered.append(f"{path}:{line}:{column} {kind} {comment}")
    with open(os.path.join(out_dir, "uncovered.txt"), "w", encoding="utf-8") as listing:
        listing.write("\n".join(uncovered) + "\n")
    for number in sorted({number for number, _ in excluded.values()} - used_exclusions):
        errors.append(f"row {number} of {EXCLUSIONS} excludes no coverage point")

    def percent(figure):
        return 100.0 * figure[1] / figure[0] if figure[0] else 0.0

    # whole rtl/ and every unit directory on its own against the same figure
    for unit in sorted(os.listdir("rtl")):
        if glob.glob(os.path.join("rtl", unit, "*.sv")) and unit not in units:
            errors.append(f"rtl/{unit}: no line or branch point in the data (did its unit test run and pass?)")
    print(f"coverage of rtl/ from {len(runs)} data files, {len(excluded)} lines excluded")
    print(f"{'directory':14} {'lines':>8} {'hit':>6} {'points':>6} {'branches':>9} {'hit':>6} {'points':>6}  result")
    rows = [(f"rtl/{unit}", units[unit]) for unit in sorted(units)] + [("rtl (total)", totals)]
    for name, figures in rows:
        line, branch = figures["line"], figures["branch"]
        low = [kind for kind, figure in (("lines", line), ("branches", branch)) if percent(figure) < TARGET]
        print(f"{name:14} {percent(line):7.1f}% {line[1]:6} {line[0]:6} {percent(branch):8.1f}% "
              f"{branch[1]:6} {branch[0]:6}  {'below ' + ' and '.join(low) if low else 'ok'}")
        for kind, figure in (("line", line), ("branch", branch)):
            if figure[0] and percent(figure) < TARGET:
                errors.append(f"{name}: {kind} coverage {percent(figure):.1f}% is below the "
                              f"specification's {TARGET:.0f}%")

    # cover points of the test plan, per run
    with open(COVER_FILE, encoding="utf-8") as source:
        declared = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", source.read(), re.M)
    hits = {name: [] for name in declared}
    seen = set()
    for run in runs:
        run_hits = collections.defaultdict(int)
        for fields, count in parse_points(run, lambda text: COVER_FILE in text):
            if fields.get("t") != "user" or fields.get("f") != COVER_FILE:
                continue
            name = fields.get("o", "")
            seen.add(name)
            run_hits[name] += count
        for name, count in run_hits.items():
            if count and name in hits and run_name(run) not in hits[name]:
                hits[name].append(run_name(run))
    with open(os.path.join(out_dir, "cover_points.txt"), "w", encoding="utf-8") as table:
        for name in declared:
            table.write(f"{name}\t{' '.join(hits[name]) or '-'}\n")
    print(f"cover points of {COVER_FILE}: {sum(1 for name in declared if hits[name])} of {len(declared)} hit")
    for name in declared:
        if name not in seen:
            errors.append(f"cover point {name} is in no data file (no instrumented top-level run)")
        elif not hits[name]:
            errors.append(f"cover point {name} was never hit")

    print(f"report: {out_dir} (uncovered.txt, cover_points.txt, merged.dat)")
    for error in errors:
        print(f"FAIL coverage: {error}")
    if errors:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""One line per unit from the OpenROAD flow's reports of make pnr.

A missing or unreadable report fails the unit, and the script exits non-zero.
"""
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
WRAPPERS = Path(__file__).resolve().parent / "afifo"


class Missing(Exception):
    pass


def synth_cells(reports):
    path = reports / "synth_stat.txt"
    if not path.exists():
        raise Missing(f"no {path.name}")
    text = path.read_text()
    cells = re.findall(r"^\s+(\d+)\s+[\d.eE+]+\s+cells$", text, re.M)
    area = re.findall(r"Chip area for (?:top )?module '.*?':\s+([\d.]+)", text)
    if not cells or not area:
        raise Missing(f"no cell count or area in {path.name}")
    return int(cells[-1]), float(area[-1])


def metric(path, key):
    if not path.exists():
        raise Missing(f"no {path.name}")
    try:
        values = json.loads(path.read_text())
    except json.JSONDecodeError:
        raise Missing(f"{path.name} does not parse")
    if key not in values:
        raise Missing(f"no {key} in {path.name}")
    return values[key]


def layout(unit, reports, logs):
    path = reports / "6_ppn_layout.rpt"
    if not path.exists():
        raise Missing(f"no {path.name}")
    slack = {}
    counts = {}
    skew = {}
    ports = None
    free = []
    unused = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[0] in ("setup", "hold") and fields[1] in CORNERS:
            slack[(fields[0], fields[1])] = (float(fields[2]), fields[3], fields[4])
        elif len(fields) == 2 and fields[0] in ("nets", "unrouted"):
            counts[fields[0]] = int(fields[1])
        elif len(fields) == 8 and fields[0] == "ports" and fields[2::2] == ["setup_free", "hold_free", "unused"]:
            ports = {"ports": int(fields[1]), "setup": int(fields[3]), "hold": int(fields[5]),
                     "unused": int(fields[7])}
        elif len(fields) == 3 and fields[0] == "free" and fields[1] in ("setup", "hold"):
            free.append((fields[1], fields[2]))
        elif len(fields) == 3 and fields[0] == "unused" and fields[1] in ("unconnected", "constant"):
            unused.append((fields[1], fields[2]))
        elif len(fields) == 5 and fields[0] == "skew" and fields[1] in CORNERS:
            if fields[3] == "none":
                raise Missing(f"no first-stage flop of {fields[2]} at {fields[1]}")
            skew[(fields[1], fields[2])] = float(fields[3])
        else:
            raise Missing(f"unparsed line in {path.name}: {line}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise Missing(f"no {check} slack at {corner} in {path.name}")
    if set(counts) != {"nets", "unrouted"}:
        raise Missing(f"no net counts in {path.name}")
    if ports is None:
        raise Missing(f"no port count in {path.name}")
    if len(free) != ports["setup"] + ports["hold"] or len(unused) != ports["unused"]:
        raise Missing(f"the ports listed in {path.name} do not match their counts")
    ports["free"] = free
    ports["unused_list"] = unused
    # a clock-crossing FIFO has a pointer synchronizer each way
    if (WRAPPERS / f"{unit}.sv").exists():
        for corner in CORNERS:
            if len([key for key in skew if key[0] == corner]) != 2:
                raise Missing(f"no pointer skew of both synchronizers at {corner} in {path.name}")
    if not (reports / "5_route_drc.rpt").exists():
        raise Missing("no 5_route_drc.rpt")
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = int(metric(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    area = float(metric(logs / "6_report.json", "finish__design__instance__area"))
    return slack, counts, ports, skew, drc, cells, area


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--stage", default="finish", choices=["synth", "finish"])
    parser.add_argument("--paths", action="store_true", help="also print the worst paths")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    for unit in args.units:
        reports = args.work / "reports" / "asap7" / unit / "base"
        logs = args.work / "logs" / "asap7" / unit / "base"
        try:
            synth, synth_area = synth_cells(reports)
            if args.stage == "synth":
                print(f"PASS {unit:<18} synth cells {synth:>7} area_um2 {synth_area:>10.1f}")
                continue
            slack, counts, ports, skew, drc, cells, area = layout(unit, reports, logs)
        except Missing as error:
            print(f"FAIL {unit}: {error}")
            failed = True
            continue

        worst = min(value[0] for value in slack.values())
        good = worst >= 0 and drc == 0 and counts["unrouted"] == 0 and ports["setup"] == 0
        failed |= not good
        figures = " ".join(f"{check}_{corner} {slack[(check, corner)][0]:+.1f}"
                           for corner in CORNERS for check in ("setup", "hold"))
        print(f"{'PASS' if good else 'FAIL'} {unit:<18} cells {cells:>7} area_um2 {area:>10.1f} "
              f"{figures} unrouted {counts['unrouted']}/{counts['nets']} drc {drc} "
              f"untimed {ports['setup']}/{ports['ports']} hold_free {ports['hold']} unused {ports['unused']}"
              + (f" skew {max(skew.values()):.1f}" if skew else ""))
        if args.paths and skew:
            for (corner, sync), value in sorted(skew.items()):
                print(f"  skew {corner} {value:.1f} ps at the first stage of {sync}")
        for check, port in ports["free"]:
            if check == "setup" or args.paths:
                print(f"  port {port} has no constrained {check} path")
        if args.paths:
            for use, port in ports["unused_list"]:
                print(f"  port {port} is {use}")
        if args.paths or not good:
            for (check, corner), (value, start, end) in sorted(slack.items()):
                if args.paths or value < 0:
                    print(f"  {check} {corner} {value:+.1f} ps from {start} to {end}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Reset check of unit netlists in Icarus: every register starts at X, and every control
output listed in controls.txt must be known in each of the cycles after reset is released.

Exits non-zero when a unit fails or cannot be checked.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
RESET_CYCLES = 10
CHECK_CYCLES = 64
PACKAGES = ["rtl/common/ppn_pkg.sv", "rtl/diag/ppn_diag_pkg.sv"]


def read_controls():
    controls = {}
    for line in (HERE / "controls.txt").read_text().splitlines():
        fields = line.split("#")[0].split()
        if not fields:
            continue
        unit, port, *rest = fields
        struct = rest[0] if rest else None
        controls.setdefault(unit, []).append((port, struct, rest[1:]))
    return controls


def field_offsets(controls, work):
    """lsb and width of each struct field, printed by a Verilator build of the packages"""
    fields = sorted({(struct, field) for entries in controls.values()
                     for _, struct, names in entries if struct for field in names})
    lines = ["module field_offsets;", "  import ppn_pkg::*;", "  import ppn_diag_pkg::*;",
             "  initial begin"]
    for index, (struct, field) in enumerate(fields):
        lines += [f"    begin : f{index}",
                  f"      {struct} value;",
                  f"      logic [$bits({struct})-1:0] bits;",
                  "      int lsb, width;",
                  "      value = '0;",
                  f"      value.{field} = '1;",
                  "      bits = value;",
                  "      lsb = -1;",
                  "      width = 0;",
                  "      for (int i = 0; i < $bits(bits); i++) begin",
                  "        if (bits[i]) begin",
                  "          if (lsb < 0) lsb = i;",
                  "          width++;",
                  "        end",
                  "      end",
                  f'      $display("field {struct} {field} %0d %0d %0d", lsb, width, $bits(bits));',
                  "    end"]
    lines += ["    $finish;", "  end", "endmodule"]
    source = work / "field_offsets.sv"
    source.write_text("\n".join(lines) + "\n")
    build = work / "field_offsets"
    command = ["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "field_offsets", "-Mdir", str(build), "-o", "field_offsets"]
    command += [str(ROOT / package) for package in PACKAGES] + [str(source)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"FAIL netlist-check: field offsets do not build\n{result.stderr[-2000:]}")
    result = subprocess.run([str(build / "field_offsets")], capture_output=True, text=True)
    offsets = {}
    for line in result.stdout.splitlines():
        parts = line.split()
        if parts and parts[0] == "field":
            lsb, width, total = map(int, parts[3:])
            if lsb < 0 or width == 0:
                sys.exit(f"FAIL netlist-check: no bits for {parts[1]}.{parts[2]}")
            offsets[(parts[1], parts[2])] = (lsb, width, total)
    for key in fields:
        if key not in offsets:
            sys.exit(f"FAIL netlist-check: no offset for {key[0]}.{key[1]}")
    return offsets


def netlist_ports(netlist, unit):
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(unit)}\s*\(", text, re.M)
    if not start:
        raise ValueError(f"no module {unit} in {netlist.name}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = {}
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", body, re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports[name] = (direction, width)
    if not ports:
        raise ValueError(f"no ports of {unit} in {netlist.name}")
    return ports


def testbench(unit, ports, checks):
    # a unit has clk_i and rst_ni, ppn_top has clk_noc and rst_noc_n, the AXI side of the
    # NI (ppn_ni_axi) has only aclk_i and aresetn_i, and a clock-crossing FIFO has a write
    # and a read side; aclk is one bit per tile
    main_clock = next((name for name in ("clk_i", "clk_noc", "aclk_i", "wclk_i") if name in ports),
                      None)
    side_clock = next((name for name in ("aclk_i", "aclk", "rclk_i")
                       if name in ports and name != main_clock), None)
    resets = [name for name in ("rst_ni", "rst_noc_n", "aresetn_i", "aresetn", "wrst_ni", "rrst_ni")
              if name in ports]
    if not main_clock or not resets:
        raise ValueError("no clock or reset port")
    lines = ["`timescale 1ns/1ps", "module tb;"]
    for name, (direction, width) in ports.items():
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            lines.append(f"  reg {vector}{name} = 0;")
        else:
            lines.append(f"  wire {vector}{name};")
    connections = ",\n".join(f"    .{name}({name})" for name in ports)
    lines += [f"  {unit} dut (", connections, "  );", ""]
    lines.append(f"  always #1.5 {main_clock} = ~{main_clock};")
    if side_clock:
        lines.append(f"  always #1.9 {side_clock} = ~{side_clock};")
    lines += ["", "  integer errors = 0;", "  integer cycle;"]
    for index, _ in enumerate(checks):
        lines.append(f"  reg seen{index} = 0;")
    lines += ["", "  initial begin", f"    repeat ({RESET_CYCLES}) @(posedge {main_clock});",
              "    #0.2;"]
    lines += [f"    {reset} = '1;" for reset in resets]
    lines += [f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              f"      @(negedge {main_clock});"]
    for index, (label, port, msb, lsb) in enumerate(checks):
        select = f"{port}[{msb}:{lsb}]" if ports[port][1] > 1 else port
        lines += [f"      if (^({select}) === 1'bx && !seen{index}) begin",
                  f"        seen{index} = 1;",
                  "        errors = errors + 1;",
                  f'        $display("X {label} in cycle %0d after reset: %b", cycle, {select});',
                  "      end"]
    lines += ["    end",
              f'    $display("checked {len(checks)} control fields for %0d cycles, %0d left X",'
              f" {CHECK_CYCLES}, errors);",
              '    if (errors == 0) $display("RESULT PASS");',
              '    else $display("RESULT FAIL");',
              "    $finish;", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def unit_checks(unit, entries, ports, offsets):
    checks = []
    for port, struct, names in entries:
        if port not in ports:
            raise ValueError(f"no port {port}")
        direction, width = ports[port]
        if direction != "output":
            raise ValueError(f"{port} is not an output")
        if not struct:
            checks.append((port, port, width - 1, 0))
            continue
        size = offsets[(struct, names[0])][2]
        if width % size != 0:
            raise ValueError(f"{port} is {width} bits, not a whole number of {struct}")
        for element in range(width // size):
            base = element * size
            suffix = f"[{element}]" if width > size else ""
            for name in names:
                lsb, field_width, _ = offsets[(struct, name)]
                checks.append((f"{port}{suffix}.{name}", port, base + lsb + field_width - 1,
                               base + lsb))
    return checks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path, help="make pnr work folder")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--flow", required=True, type=Path)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--netlist", action="append", default=[], metavar="UNIT=FILE",
                        help="a synthesis netlist read in place of the make pnr results")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    given = dict(choice.split("=", 1) for choice in args.netlist)

    args.out.mkdir(parents=True, exist_ok=True)
    controls = read_controls()
    offsets = field_offsets(controls, args.out)
    stdcell = args.flow / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(str(path) for path in stdcell.glob("*RVT*.v")) + [str(stdcell / "empty.v")]
    # Icarus cannot parse the edge paths in the macro models' specify blocks, so the
    # models are read from copies without them
    macros = [str(ROOT / "syn/macro_check/fakeregfile_128x64.sv")]
    for macro in ("fakeram7_2048x39", "fakeram_256x64"):
        model = (args.flow / "platforms/asap7/verilog" / f"{macro}.v").read_text()
        copy = args.out / f"{macro}.v"
        copy.write_text(re.sub(r"\bspecify\b.*?\bendspecify\b", "", model, flags=re.S))
        macros.append(str(copy))

    failed = False
    for unit in args.units:
        results = args.work / "results" / "asap7" / unit / "base"
        netlist = results / "6_final.v"
        kind = "layout"
        if unit in given:
            netlist = Path(given[unit])
            kind = "synthesis"
        elif not netlist.exists():
            netlist = results / "1_2_yosys.v"
            kind = "synthesis"
        if not netlist.exists():
            print(f"FAIL {unit}: no netlist")
            failed = True
            continue
        try:
            if unit not in controls:
                raise ValueError("no control outputs listed")
            ports = netlist_ports(netlist, unit)
            checks = unit_checks(unit, controls[unit], ports, offsets)
            folder = args.out / unit
            folder.mkdir(exist_ok=True)
            (folder / "tb.v").write_text(testbench(unit, ports, checks))
            compiled = subprocess.run(
                ["iverilog", "-g2012", "-o", str(folder / "sim"), "-s", "tb", str(folder / "tb.v"),
                 str(netlist)] + models + macros, capture_output=True, text=True)
            (folder / "compile.log").write_text(compiled.stdout + compiled.stderr)
            if compiled.returncode != 0:
                raise ValueError(f"iverilog failed, see {folder / 'compile.log'}")
            run = subprocess.run(["vvp", "-n", str(folder / "sim")], capture_output=True,
                                 text=True, timeout=args.timeout)
            (folder / "sim.log").write_text(run.stdout + run.stderr)
        except subprocess.TimeoutExpired:
            print(f"FAIL {unit}: simulation timed out")
            failed = True
            continue
        except ValueError as error:
            print(f"FAIL {unit}: {error}")
            failed = True
            continue
        lines = run.stdout.splitlines()
        verdict = [line for line in lines if line.startswith("RESULT ")]
        summary = [line for line in lines if line.startswith("checked ")]
        if verdict != ["RESULT PASS"]:
            failed = True
        state = "PASS" if verdict == ["RESULT PASS"] else "FAIL"
        print(f"{state} {unit} ({kind} netlist): {summary[0] if summary else 'no summary'}")
        for line in lines:
            if line.startswith("X "):
                print(f"  {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

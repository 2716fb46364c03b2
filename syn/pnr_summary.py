#!/usr/bin/env python3
"""Layout summary per unit"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_unit_report(path):
    patterns = {
        "signal_nets": re.compile(r"^signal nets: (\d+)$"),
        "routed_nets": re.compile(r"^routed nets: (\d+)$"),
        "cells": re.compile(r"^cells: (\d+)$"),
        "macros": re.compile(r"^macros: (\d+)$"),
        "clock_gates": re.compile(r"^clock gates: (\d+)$"),
        "area": re.compile(r"^area um2: ([0-9.]+)$"),
    }
    slack = re.compile(r"^corner (\w+) (setup|hold) worst (-?[0-9.]+) total (-?[0-9.]+)$")
    die = re.compile(r"^die um: ([0-9.]+) by ([0-9.]+)$")
    mask = re.compile(r"^corner (\w+) write mask setup worst (-?[0-9.]+|none)$")
    figures = {}
    for line in read_lines(path):
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                figures[key] = float(match.group(1))
                break
        else:
            match = die.match(line)
            if match:
                figures["die"] = (float(match.group(1)), float(match.group(2)))
                continue
            match = mask.match(line)
            if match:
                worst = match.group(2)
                figures[f"{match.group(1)}_mask_worst"] = None if worst == "none" else float(worst)
                continue
            match = slack.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse line: {line!r}")
            corner, check, worst, total = match.groups()
            figures[f"{corner}_{check}_worst"] = float(worst)
            figures[f"{corner}_{check}_total"] = float(total)
    needed = list(patterns)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            needed += [f"{corner}_{check}_worst", f"{corner}_{check}_total"]
    if figures.get("macros"):
        needed += [f"{corner}_mask_worst" for corner in CORNERS]
    missing = [key for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing sections {', '.join(missing)}")
    return figures


def parse_power(path):
    for line in read_lines(path):
        fields = line.split()
        if fields and fields[0] == "Total" and len(fields) >= 5:
            try:
                return float(fields[4])
            except ValueError as error:
                raise ReportError(f"{path}: cannot parse line: {line!r}") from error
    raise ReportError(f"{path}: no Total line")


def parse_drc(path):
    # The router writes one block per violation, each opened by its type
    count = 0
    for line in read_lines(path):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}: cannot parse line: {line!r}")
    return count


def netlist_ports(path, top):
    """Bits of every port of module top, as (name, direction)"""
    declaration = re.compile(
        r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[^\s;]+)\s*;")
    ports = []
    inside = False
    for line in read_lines(path):
        if not inside:
            inside = re.match(rf"^\s*module\s+\\?{re.escape(top)}\b", line) is not None
            continue
        if re.match(r"^\s*endmodule\b", line):
            break
        match = declaration.match(line)
        if not match:
            continue
        direction, msb, lsb, name = match.groups()
        name = name.lstrip("\\")
        if msb is None:
            ports.append((name, direction))
        else:
            low, high = sorted((int(msb), int(lsb)))
            ports += [(f"{name}[{bit}]", direction) for bit in range(low, high + 1)]
    if not ports:
        raise ReportError(f"{path}: no ports of module {top}")
    return ports


def sdc_ports(command):
    names = []
    for braced, bare in re.findall(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]", command):
        names += [name.replace("\\", "") for name in (braced or bare).split()]
    return names


def parse_port_delays(sdc_path, netlist_path, top):
    """Ports that lack a minimum or a maximum delay, leaving out clocks"""
    delays = {}
    exempt = set()
    lines = []
    for line in read_lines(sdc_path):
        if lines and lines[-1].endswith("\\"):
            lines[-1] = lines[-1][:-1] + " " + line
        else:
            lines.append(line)
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("set_input_delay", "set_output_delay"):
            kinds = {kind for kind in ("min", "max") if f"-{kind}" in fields} or {"min", "max"}
            for name in sdc_ports(line):
                delays.setdefault((fields[0], name), set()).update(kinds)
        elif fields[0] == "create_clock":
            exempt.update(sdc_ports(line))
    missing = []
    timed = 0
    for name, direction in netlist_ports(netlist_path, top):
        if name in exempt:
            continue
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        if delays.get((command, name), set()) == {"min", "max"}:
            timed += 1
        else:
            missing.append(name)
    return timed, sorted(exempt), missing


def parse_key_file(path, key):
    for line in read_lines(path):
        match = re.match(rf"^{key}: (\S+)$", line)
        if match:
            return match.group(1)
    raise ReportError(f"{path}: no {key} line")


def summarize(unit_dir, unit):
    reports = unit_dir / "layout" / "reports" / "asap7" / unit / "base"
    figures = parse_unit_report(reports / "6_unit.rpt")
    figures["drc"] = parse_drc(reports / "5_route_drc.rpt")
    results = unit_dir / "layout" / "results" / "asap7" / unit / "base"
    figures["ports_timed"], figures["ports_exempt"], figures["ports_missing"] = \
        parse_port_delays(results / "6_final.sdc", results / "6_final.v", unit)
    for corner in CORNERS:
        figures[f"{corner}_power"] = parse_power(reports / f"6_power_{corner}.rpt")
    figures["equivalence"] = int(parse_key_file(unit_dir / "equiv" / "result.txt", "exit"))
    figures["seconds"] = int(parse_key_file(unit_dir / "time.txt", "seconds"))
    return figures


def failures(figures):
    found = []
    if figures["routed_nets"] != figures["signal_nets"]:
        found.append("unrouted nets")
    if figures["drc"]:
        found.append("router DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{corner}_{check}_worst"] < 0:
                found.append(f"negative {check} slack at {corner}")
    if figures["ports_missing"]:
        found.append(f"{len(figures['ports_missing'])} ports without a minimum and a maximum delay")
    if figures["equivalence"] != 0:
        found.append(f"equivalence exit {figures['equivalence']}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", type=Path, help="folder of the unit layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    header = ("unit", "cells", "area um2", "routed", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold",
              "power WC mW", "power BC mW", "equiv", "time s")
    print(" | ".join(header))
    status = 0
    for unit in args.units:
        print(f"Reading the reports of {unit}", file=sys.stderr)
        try:
            figures = summarize(args.build_dir / unit, unit)
        except ReportError as error:
            print(f"{unit}: FAIL: {error}")
            status = 1
            continue

        def slack(corner, check):
            worst = figures[f"{corner}_{check}_worst"]
            total = figures[f"{corner}_{check}_total"]
            return f"{min(worst, 0.0):.0f}/{total:.0f} ({worst:.0f})"

        row = (unit, f"{figures['cells']:.0f} ({figures['macros']:.0f} macros, "
               f"{figures['clock_gates']:.0f} clock gates)",
               f"{figures['area']:.0f}",
               f"{figures['routed_nets']:.0f}/{figures['signal_nets']:.0f}",
               str(figures["drc"]),
               slack("WC", "setup"), slack("WC", "hold"),
               slack("BC", "setup"), slack("BC", "hold"),
               f"{figures['WC_power'] * 1e3:.3f}", f"{figures['BC_power'] * 1e3:.3f}",
               "pass" if figures["equivalence"] == 0 else "FAIL",
               str(figures["seconds"]))
        print(" | ".join(row))
        if "die" in figures:
            print(f"{unit}: die {figures['die'][0]:.1f} by {figures['die'][1]:.1f} um")
        else:
            print(f"{unit}: die size not in its report, which predates that line")
        print(f"{unit}: {figures['ports_timed']} port bits with a minimum and a maximum delay, "
              f"{len(figures['ports_missing'])} without, clocks left out: "
              f"{' '.join(figures['ports_exempt']) or 'none'}")
        if figures["ports_missing"]:
            print(f"{unit}: ports without both delays: {' '.join(figures['ports_missing'][:20])}"
                  + (" ..." if len(figures["ports_missing"]) > 20 else ""))
        if figures["macros"] and figures["WC_mask_worst"] is None:
            print(f"{unit}: tile write masks tied, no timed path")
        elif figures["macros"]:
            print(f"{unit}: tile write mask worst setup slack "
                  f"WC {figures['WC_mask_worst']:.0f} ps, BC {figures['BC_mask_worst']:.0f} ps")
        found = failures(figures)
        if found:
            print(f"{unit}: FAIL: {', '.join(found)}")
            status = 1
        else:
            print(f"{unit}: pass")
    print("Slacks are WNS/TNS in ps, with the worst slack in parentheses.")
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Summarize the layout runs of the units and check their targets."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CLOCK_PORT = "clk"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path.name} missing")
    return path.read_text()


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} does not parse: {error}")


def metric(values, key, source):
    if key not in values:
        raise ReportError(f"{key} missing from {source}")
    try:
        return float(values[key])
    except (TypeError, ValueError):
        raise ReportError(f"{key} in {source} is not a number: {values[key]!r}")


def section(text, title, source):
    # The sections of a report are separated by rows of '=' and headed by
    # their command
    match = re.search(r"^=+\n[^\n]*" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)",
                      text, re.MULTILINE | re.DOTALL)
    if not match:
        raise ReportError(f"section '{title}' missing from {source}")
    return match.group(1)


# Slack per corner, from the sign-off hook
def corner_slacks(text):
    slacks = {}
    for check in ("setup", "hold"):
        for corner in CORNERS:
            match = re.search(rf"^{check} {corner} slack (-?[0-9.]+) failing (\d+) "
                              rf"from (\S+) to (\S+)$", text, re.MULTILINE)
            if not match:
                raise ReportError(f"no {check} slack at {corner} in 6_signoff.rpt")
            slacks[check, corner] = (float(match.group(1)), int(match.group(2)),
                                     match.group(3), match.group(4))
    return slacks


def signoff_count(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {name} in 6_signoff.rpt")
    return int(match.group(1))


# Earliest and latest clock arrival at the registers, per corner, from the
# hook after clock tree synthesis
def clock_latency(text):
    latency = {}
    for corner in CORNERS:
        match = re.search(rf"^corner {corner}\n(.*?)(?=^corner |\Z)", text,
                          re.MULTILINE | re.DOTALL)
        if not match:
            raise ReportError(f"no corner {corner} in 4_clock_latency.rpt")
        figures = re.search(r"^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$", match.group(1),
                            re.MULTILINE)
        if not figures:
            raise ReportError(f"no latency of clk at {corner} in 4_clock_latency.rpt")
        latency[corner] = (float(figures.group(1)), float(figures.group(2)))
    return latency


# Total power of each corner, from the report_power section
def corner_power(text):
    body = section(text, "report_power", "6_finish.rpt")
    power = {}
    for corner, table in re.findall(r"^Corner: (\S+)\n(.*?)(?=^Corner: |\Z)", body,
                                    re.MULTILINE | re.DOTALL):
        match = re.search(r"^Total\s+\S+\s+\S+\s+\S+\s+([0-9.eE+-]+)", table, re.MULTILINE)
        if not match:
            raise ReportError(f"no total power at {corner} in 6_finish.rpt")
        power[corner] = float(match.group(1))
    for corner in CORNERS:
        if corner not in power:
            raise ReportError(f"no power of corner {corner} in 6_finish.rpt")
    return power


# Ports of the unit's module in the routed netlist, one name per bit
def netlist_ports(path, top):
    ports = {"input": set(), "output": set()}
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if re.match(rf"^module {re.escape(top)}\b", line):
                inside = True
                continue
            if not inside:
                continue
            if line.startswith("endmodule"):
                break
            match = declaration.match(line)
            if not match:
                continue
            direction, high, low, names = match.groups()
            for name in names.split(","):
                name = name.strip()
                if high is None:
                    ports[direction].add(name)
                else:
                    step = 1 if int(high) >= int(low) else -1
                    for bit in range(int(low), int(high) + step, step):
                        ports[direction].add(f"{name}[{bit}]")
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"no ports of {top} read from {path.name}")
    return ports


# Ports that lack a minimum or maximum delay in the final constraints
def unconstrained_ports(sdc, ports):
    given = {}
    command = re.compile(r"^(set_input_delay|set_output_delay) .*?-(min|max)\b.*"
                         r"\[get_ports \{([^}]*)\}\]\s*$")
    for line in sdc.splitlines():
        match = command.match(line)
        if match:
            kind, bound, names = match.groups()
            for name in names.split():
                given.setdefault((kind, name), set()).add(bound)
    missing = []
    for direction, kind in (("input", "set_input_delay"), ("output", "set_output_delay")):
        for port in sorted(ports[direction]):
            if direction == "input" and port == CLOCK_PORT:
                continue
            bounds = given.get((kind, port), set())
            if bounds != {"min", "max"}:
                missing.append(f"{port} ({'/'.join(sorted({'min', 'max'} - bounds))})")
    return missing


def folders(work_home, unit, variant):
    return {kind: Path(work_home) / kind / PLATFORM / f"glc_{unit}" / variant
            for kind in ("logs", "reports", "results")}


def summarize(work_home, variant, unit):
    top = f"glc_{unit}"
    folder = folders(work_home, unit, variant)
    logs, reports, results = folder["logs"], folder["reports"], folder["results"]

    signoff = read(reports / "6_signoff.rpt")
    slacks = corner_slacks(signoff)
    routed = signoff_count(signoff, r"^routed (\d)$", "routing state")
    wiring = signoff_count(signoff, r"^wiring faults (\d+)$", "wiring fault count")
    latency = clock_latency(read(reports / "4_clock_latency.rpt"))

    finish = metrics(logs / "6_report.json")
    source = "6_report.json"
    cells = metric(finish, "finish__design__instance__count__stdcell", source)
    repair = metric(finish, "finish__design__instance__count__class:timing_repair_buffer", source)
    setup_tns = metric(finish, "finish__timing__setup__tns", source)
    hold_tns = metric(finish, "finish__timing__hold__tns", source)
    cell_area = metric(finish, "finish__design__instance__area__stdcell", source)
    macro_area = metric(finish, "finish__design__instance__area__macros", source)
    macros = metric(finish, "finish__design__instance__count__macros", source)
    utilization = metric(finish, "finish__design__instance__utilization", source)
    die_area = metric(finish, "finish__design__die__area", source)
    skew_setup = metric(finish, "finish__clock__skew__setup", source)
    skew_hold = metric(finish, "finish__clock__skew__hold", source)
    power = corner_power(read(reports / "6_finish.rpt"))

    route = metrics(logs / "5_2_route.json")
    drc = int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    drc_report = read(reports / "5_route_drc.rpt")
    if drc == 0 and drc_report.strip():
        raise ReportError("5_route_drc.rpt lists violations but the router counted none")

    ports = netlist_ports(results / "6_final.v", top)
    missing = unconstrained_ports(read(results / "6_final.sdc"), ports)

    print(f"layout {top} ({variant})")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack, failing, start, end = slacks[check, corner]
            print(f"  {check:5} {corner}  slack {slack:9.1f} ps  failing ends {failing:6d}"
                  f"  worst {start} -> {end}")
    print(f"  total negative {setup_tns:12.1f} ps setup, {hold_tns:.1f} ps hold (both corners)")
    print(f"  cells          {cells:12.0f} (without fill and tap)")
    print(f"  repair buffers {repair:12.0f} (setup and hold)")
    print(f"  cell area      {cell_area:12.1f} um2")
    print(f"  macro area     {macro_area:12.1f} um2 ({macros:.0f} macros)")
    print(f"  die area       {die_area:12.1f} um2")
    print(f"  utilization    {100 * utilization:12.1f} %")
    for corner in CORNERS:
        early, late = latency[corner]
        print(f"  clock {corner}       {early:7.1f} to {late:.1f} ps from the clock port")
    print(f"  clock skew     {skew_setup:12.1f} ps setup, {skew_hold:.1f} ps hold")
    for corner in CORNERS:
        print(f"  power {corner}       {1000 * power[corner]:12.1f} mW")
    print(f"  router DRC     {drc:12d} violations after detailed routing")
    print(f"  routed         {'yes' if routed else 'no':>12}, {wiring} wiring faults")
    print(f"  ports          {len(ports['input'])} inputs, {len(ports['output'])} outputs, "
          f"{len(missing)} without both delays")

    misses = []
    for (check, corner), (slack, failing, start, end) in slacks.items():
        if slack < 0:
            misses.append(f"{check} slack {slack:.1f} ps at {corner}, {failing} ends")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if not routed or wiring:
        misses.append("unrouted nets")
    if missing:
        misses.append(f"ports without a minimum and maximum delay: {', '.join(missing[:10])}")
    row = [top, f"{cells:,.0f}", f"{repair:,.0f}", f"{macros:.0f}", f"{100 * utilization:.1f}"]
    row += [f"{slacks[check, corner][0]:.1f}" for corner in CORNERS for check in ("setup", "hold")]
    row += [f"{setup_tns:.1f}", f"{hold_tns:.1f}", str(drc), "yes" if routed and not wiring else "no"]
    return row, misses


def summarize_tree(work_home, variant, unit):
    reports = folders(work_home, unit, variant)["reports"]
    latency = clock_latency(read(reports / "4_clock_latency.rpt"))
    return [f"glc_{unit}"] + [f"{figure:.1f}" for corner in CORNERS
                              for figure in latency[corner]], latency


def table(header, rows):
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))


def main():
    arguments = sys.argv[1:]
    trees = arguments[:1] == ["--trees"]
    if trees:
        arguments = arguments[1:]
    if len(arguments) < 3:
        sys.exit("usage: pnr_summary.py [--trees] WORK_HOME VARIANT UNIT[:VARIANT]...")
    work_home, default_variant, units = arguments[0], arguments[1], arguments[2:]

    rows = []
    failed = False
    latest = None
    for entry in units:
        # A unit laid out in a run folder of its own is named as rtr:hold
        unit, _, variant = entry.partition(":")
        variant = variant or default_variant
        try:
            if trees:
                row, latency = summarize_tree(work_home, variant, unit)
                if latest is None or latency["WC"][1] > latest[1]:
                    latest = (f"glc_{unit}", latency["WC"][1])
                rows.append(row)
                continue
            row, misses = summarize(work_home, variant, unit)
        except (ReportError, OSError) as error:
            print(f"pnr summary glc_{unit}: {error}")
            failed = True
            continue
        for miss in misses:
            print(f"MISSED glc_{unit}: {miss}")
        failed = failed or bool(misses)
        rows.append(row)

    print()
    if trees:
        table(["unit", "WC early", "WC late", "BC early", "BC late"], rows)
        if latest:
            print(f"latest register clock at WC: {latest[1]:.1f} ps in {latest[0]}")
    else:
        table(["unit", "cells", "buffers", "macros", "util %", "WC setup", "WC hold", "BC setup",
               "BC hold", "setup TNS", "hold TNS", "DRC", "routed"], rows)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

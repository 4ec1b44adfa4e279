#!/usr/bin/env python3
"""Summarize a finished layout run from the flow's reports and check its targets."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "glc"
CORNERS = ("WC", "BC")
CLOCK_PORT = "clk"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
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


# Ports of the routed netlist, one name per bit
def netlist_ports(path):
    ports = {"input": set(), "output": set()}
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
    with open(path) as netlist:
        for line in netlist:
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
        raise ReportError(f"no ports read from {path.name}")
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


def summarize(work_home, variant):
    folder = lambda kind: Path(work_home) / kind / PLATFORM / DESIGN / variant
    logs, reports, results = folder("logs"), folder("reports"), folder("results")

    signoff = read(reports / "6_signoff.rpt")
    slacks = corner_slacks(signoff)
    routed = signoff_count(signoff, r"^routed (\d)$", "routing state")
    wiring = signoff_count(signoff, r"^wiring faults (\d+)$", "wiring fault count")

    finish = metrics(logs / "6_report.json")
    cell_area = metric(finish, "finish__design__instance__area__stdcell", "6_report.json")
    macro_area = metric(finish, "finish__design__instance__area__macros", "6_report.json")
    macros = metric(finish, "finish__design__instance__count__macros", "6_report.json")
    utilization = metric(finish, "finish__design__instance__utilization", "6_report.json")
    skew_setup = metric(finish, "finish__clock__skew__setup", "6_report.json")
    skew_hold = metric(finish, "finish__clock__skew__hold", "6_report.json")
    power = corner_power(read(reports / "6_finish.rpt"))

    route = metrics(logs / "5_2_route.json")
    drc = int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    drc_report = read(reports / "5_route_drc.rpt")
    if drc == 0 and drc_report.strip():
        raise ReportError("5_route_drc.rpt lists violations but the router counted none")

    ports = netlist_ports(results / "6_final.v")
    missing = unconstrained_ports(read(results / "6_final.sdc"), ports)

    print(f"layout {DESIGN} ({variant})")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack, failing, start, end = slacks[check, corner]
            print(f"  {check:5} {corner}  slack {slack:9.1f} ps  failing ends {failing:6d}"
                  f"  worst {start} -> {end}")
    print(f"  cell area      {cell_area:12.1f} um2")
    print(f"  macro area     {macro_area:12.1f} um2 ({macros:.0f} macros)")
    print(f"  utilization    {100 * utilization:12.1f} %")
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
    return misses


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_summary.py WORK_HOME VARIANT")
    try:
        misses = summarize(sys.argv[1], sys.argv[2])
    except (ReportError, OSError) as error:
        print(f"pnr summary: {error}")
        return 1
    for miss in misses:
        print(f"MISSED: {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())

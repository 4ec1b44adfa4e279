#!/usr/bin/env python3
"""Collect the gatesyn reports of one or more synthesis runs into one table."""

import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path.name} missing")
    return path.read_text()


def field(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {name}")
    return match


def path_ends(text, name):
    start = field(text, r"^Startpoint ([^,\s]+)", f"start point in {name}").group(1)
    end = field(text, r"^Endpoint (\S+), slack (-?[0-9.]+)", f"end point in {name}")
    return start, end.group(1), float(end.group(2))


def path_cells(text):
    return re.findall(r"-> \S+ \((\S+)\) ", text)


def unit_row(folder):
    top = folder.name
    status = read(folder / "status").strip()
    if status != "0":
        raise ReportError(f"gatesyn exited {status}")
    log = read(folder / "synth.log")
    if re.search(r"\b(ERROR|SDC-002)\b", log):
        raise ReportError("error or unread SDC line in synth.log")
    if re.search(r"\[FLOW-040\].*no timed path", log):
        raise ReportError("no timed path, nothing to report")
    estimate = field(log, r"\[FLOW-040\] \d+ cells.*? is (met with|missed by) (\d+) ps",
                     "layout estimate (FLOW-040)")
    estimate_slack = int(estimate.group(2))
    if estimate.group(1) == "missed by":
        estimate_slack = -estimate_slack

    results = read(folder / f"{top}.results")
    cells = int(field(results, r"^cells (\d+)$", "cell count").group(1))
    registers = int(field(results, r"^registers (\d+)$", "register count").group(1))
    area = float(field(results, r"^area ([0-9.]+)$", "area").group(1))
    worst = field(results, r"^worst slack (\S+)$", "worst slack").group(1)
    if worst == "none":
        raise ReportError("no timed path")
    worst = float(worst)
    tns = float(field(results, r"^total negative slack (-?[0-9.]+)$", "TNS").group(1))
    macros = len(re.findall(r"^\s*fake(?:ram7|regfile)_\w+ ",
                            read(folder / f"{top}.v"), re.MULTILINE))

    worst_text = read(folder / f"{top}.worst")
    start, end, slack = path_ends(worst_text, f"{top}.worst")
    if abs(slack - worst) > 0.1:
        raise ReportError("worst path and worst slack disagree")

    internal_text = read(folder / f"{top}.internal")
    in_start, in_end, in_slack = path_ends(internal_text, f"{top}.internal")

    port_paths = int(field(read(folder / f"{top}.ports"),
                           r"^paths from input to output ports: (\d+)$",
                           f"count in {top}.ports").group(1))

    return {
        "top": top, "cells": cells, "registers": registers, "macros": macros,
        "area": area, "wns": worst, "tns": tns, "estimate": estimate_slack,
        "start": start, "end": end,
        "internal_start": in_start, "internal_end": in_end,
        "internal_slack": in_slack, "internal_cells": path_cells(internal_text),
        "port_paths": port_paths,
    }


def main(args):
    if len(args) < 2:
        print("usage: synth_summary.py SUMMARY FOLDER...", file=sys.stderr)
        return 2
    summary = Path(args[0])
    failed = []
    lines = []
    header = (f"{'top':<10} {'cells':>7} {'regs':>6} {'macros':>6} {'area um2':>10} "
              f"{'WNS ps':>8} {'TNS ps':>10} {'est. ps':>8}  worst path")
    lines.append(header)
    details = []
    for name in args[1:]:
        folder = Path(name)
        try:
            row = unit_row(folder)
        except ReportError as error:
            failed.append(folder.name)
            lines.append(f"{folder.name:<10} FAILED: {error}")
            continue
        lines.append(
            f"{row['top']:<10} {row['cells']:>7} {row['registers']:>6} {row['macros']:>6} "
            f"{row['area']:>10.1f} {row['wns']:>8.1f} {row['tns']:>10.1f} "
            f"{row['estimate']:>8}  {row['start']} -> {row['end']}")
        details.append(
            f"{row['top']}: worst register to register {row['internal_slack']:.1f} ps, "
            f"{row['internal_start']} -> {row['internal_end']}, "
            f"{len(row['internal_cells'])} cells; "
            f"{row['port_paths']} port to port pairs without a register ({row['top']}.ports)")
    text = "\n".join(lines + [""] + details) + "\n"
    summary.write_text(text)
    print(text, end="")
    if failed:
        print(f"synthesis failed or left reports that could not be read: {' '.join(failed)}",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

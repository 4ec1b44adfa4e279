#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, and the functional bins."""

import argparse
import glob
import os
import re
import sys

UNITS = ["sp", "rt", "ht", "dir", "push", "msg", "rtr", "link", "regs", "pm", "common", "top"]
TARGET = 90.0

# Bound checkers and the behavioral models of the macros are not design
EXCLUDED = ("rtl/sva/", "rtl/common/macros/")

# A unit whose RTL holds only instances and continuous assignments has no
# line or branch points, so it is reported without figures
WITHOUT_POINTS = {"top": "instances and continuous assignments only"}

# Arms of if/else chains and case items are line points with these comments.
# An if without an else, and every ?: operator, gives a pair of branch points.
ARM_COMMENTS = {"if", "elsif", "else", "case"}


class Fail(Exception):
    pass


def parse_point(key):
    fields = {}
    for item in key.split("\001")[1:]:
        if "\002" not in item:
            raise Fail("coverage key field without a value: %r" % item)
        name, value = item.split("\002", 1)
        fields[name] = value
    for name in ("f", "l", "t", "page"):
        if name not in fields:
            raise Fail("coverage key without %s: %r" % (name, key))
    return fields


def span(text):
    lines = set()
    if not text:
        return lines
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def rtl_path(path):
    at = path.find("rtl/")
    if at < 0:
        return None
    return path[at:]


def unit_of(path):
    if path.startswith(EXCLUDED):
        return None
    parts = path.split("/")
    if len(parts) == 3 and parts[1] in UNITS:
        return parts[1]
    raise Fail("RTL file in no unit: %s" % path)


def read_merged(name):
    """Points keyed by source location, summed over the hierarchy."""
    if not os.path.isfile(name):
        raise Fail("no merged coverage file %s" % name)
    points = {}
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    with open(name, encoding="latin-1") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise Fail("%s is not a coverage file" % name)
        for number, text in enumerate(data, 2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = line_re.match(text)
            if not match:
                raise Fail("%s:%d: line not understood: %r" % (name, number, text[:80]))
            fields = parse_point(match.group(1))
            path = rtl_path(fields["f"])
            if path is None:
                continue
            unit = unit_of(path)
            if unit is None:
                continue
            kind = fields["t"]
            if kind not in ("line", "branch"):
                raise Fail("%s:%d: point of unknown type %s" % (name, number, kind))
            where = (path, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
            point = points.setdefault(where, {"unit": unit, "count": 0, "lines": set()})
            point["count"] += int(match.group(2))
            point["lines"] |= span(fields.get("S", ""))
    if not points:
        raise Fail("%s holds no point of the RTL" % name)
    return points


def read_waivers(name):
    waivers = {}
    if not os.path.isfile(name):
        raise Fail("no waiver list %s" % name)
    with open(name) as listing:
        for number, text in enumerate(listing, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3 or not columns[1].isdigit() or not columns[2].strip():
                raise Fail("%s:%d: want file, line and reason separated by tabs" % (name, number))
            waivers[(columns[0], int(columns[1]))] = columns[2]
    return waivers


def measure(points, waivers):
    """Per unit: line and branch tallies after waivers, and the misses."""
    lines = {}
    branches = {}
    used = set()
    hit_waived = []
    for (path, line, _, kind, comment), point in points.items():
        waived = (path, line) in waivers
        if waived:
            used.add((path, line))
            if point["count"]:
                hit_waived.append("%s:%d" % (path, line))
            continue
        for source in point["lines"]:
            key = (point["unit"], path, source)
            lines[key] = lines.get(key, 0) + point["count"]
        if kind == "branch" or comment in ARM_COMMENTS:
            branches[(point["unit"], path, line, comment, _)] = point["count"]
    stale = sorted("%s:%d" % w for w in waivers if w not in used)
    return lines, branches, stale, hit_waived


def read_functional(folder):
    files = sorted(glob.glob(os.path.join(folder, "func-*.txt")))
    if not files:
        raise Fail("no functional coverage files in %s" % folder)
    totals = {}
    names = None
    for name in files:
        these = {}
        with open(name) as data:
            for number, text in enumerate(data, 1):
                columns = text.split()
                if len(columns) != 2 or not columns[1].isdigit():
                    raise Fail("%s:%d: line not understood: %r" % (name, number, text.rstrip()))
                these[columns[0]] = int(columns[1])
        if names is None:
            names = list(these)
        elif set(these) != set(names):
            raise Fail("%s lists other bins than %s" % (name, files[0]))
        for bin_name, count in these.items():
            totals[bin_name] = totals.get(bin_name, 0) + count
    return names, totals, len(files)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--functional", required=True)
    parser.add_argument("--missed", help="write every missed line and branch here")
    args = parser.parse_args()

    points = read_merged(args.merged)
    waivers = read_waivers(args.waivers)
    lines, branches, stale, hit_waived = measure(points, waivers)
    failed = []

    print("Line and branch coverage of the RTL, after waivers")
    print("%-8s %18s %8s %18s %8s" % ("unit", "lines", "", "branches", ""))
    rows = []
    for unit in UNITS + ["design"]:
        pick = (lambda key: True) if unit == "design" else (lambda key, u=unit: key[0] == u)
        line_total = sum(1 for key in lines if pick(key))
        line_hit = sum(1 for key, count in lines.items() if pick(key) and count)
        branch_total = sum(1 for key in branches if pick(key))
        branch_hit = sum(1 for key, count in branches.items() if pick(key) and count)
        if unit != "design" and not line_total and not branch_total:
            if unit in WITHOUT_POINTS:
                rows.append((unit, None, WITHOUT_POINTS[unit]))
                continue
            failed.append("unit %s has no coverage points" % unit)
        line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
        mark = ""
        if unit != "design" and (line_pct < TARGET or branch_pct < TARGET):
            mark = "  under %.0f%%" % TARGET
            failed.append("unit %s under %.0f%%" % (unit, TARGET))
        rows.append((unit, (line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct), mark))
    for unit, figures, mark in rows:
        if figures is None:
            print("%-8s no line or branch points: %s" % (unit, mark))
        else:
            print("%-8s %8d / %-7d %6.1f%% %8d / %-7d %6.1f%%%s" % ((unit,) + figures + (mark,)))
    print("waived locations: %d" % len(waivers))
    for name in stale:
        failed.append("waiver matches no coverage point: %s" % name)
    for name in hit_waived:
        failed.append("waived location was reached: %s" % name)

    if args.missed:
        with open(args.missed, "w") as out:
            for (unit, path, source), count in sorted(lines.items()):
                if not count:
                    out.write("line\t%s\t%s:%d\n" % (unit, path, source))
            for (unit, path, line, comment, column), count in sorted(branches.items()):
                if not count:
                    out.write("branch\t%s\t%s:%d\t%s col %d\n" % (unit, path, line, comment, column))

    names, totals, runs = read_functional(args.functional)
    missing = [name for name in names if not totals[name]]
    print("\nFunctional bins over %d harness runs: %d of %d hit" % (runs, len(names) - len(missing), len(names)))
    for name in names:
        print("  %-48s %10d%s" % (name, totals[name], "" if totals[name] else "  MISSED"))
    if missing:
        failed.append("%d functional bins never hit" % len(missing))

    if failed:
        print("\ncoverage: FAIL")
        for reason in failed:
            print("  " + reason)
        return 1
    print("\ncoverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Fail as error:
        print("coverage: FAIL: %s" % error)
        sys.exit(1)
    except (OSError, ValueError) as error:
        print("coverage: FAIL: %s" % error)
        sys.exit(1)

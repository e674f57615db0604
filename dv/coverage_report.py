#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : coverage figures per RTL file and unit
# ============================================================================
import argparse
import collections
import os
import re
import sys
import time

KINDS = ("line", "branch")


# Points of one source location are joined over instances and parameter
# sets, so a point counts as hit when any instance hit it.
def read_points(path):
    points = collections.Counter()
    with open(path, encoding="latin-1") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            key = (source(fields.get("f", "")), int(fields.get("l", 0)), int(fields.get("n", 0)),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


# Paths are cut back to the repository, whichever folder the build ran in
def source(path):
    for top in ("rtl/", "dv/"):
        if top in path:
            return top + path.split(top, 1)[1]
    return path


# A waiver names its file, its lines and a word of its first line, so that
# a waiver left behind by an edit of the RTL stops the report.
def read_waivers(path):
    waivers = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = text.split(None, 3)
            if len(fields) < 4 or not fields[3].strip():
                sys.exit(f"{where}: a waiver needs a file, lines, an anchor and a reason")
            first, _, last = fields[1].partition("-")
            first, last = int(first), int(last or first)
            with open(fields[0]) as rtl:
                lines = rtl.read().splitlines()
            if first > len(lines) or fields[2] not in lines[first - 1]:
                sys.exit(f"{where}: line {first} of {fields[0]} no longer holds {fields[2]}")
            waivers.append({"file": fields[0], "first": first, "last": last,
                            "where": where, "used": 0})
    return waivers


# Line and branch points come from procedural blocks, so a file of
# continuous assignments and instances alone has none.
def has_logic(path):
    try:
        with open(path) as rtl:
            return re.search(r"\balways\b", rtl.read()) is not None
    except OSError:
        return True


def read_covers(paths):
    covers = {}
    for path in paths:
        with open(path) as checker:
            text = checker.read()
        for match in re.finditer(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.M):
            covers[(path, match.group(1))] = text.count("\n", 0, match.end()) + 1
    return covers


def unit(path):
    if "/wrap/" in path:
        return "wrap"
    stem = os.path.basename(path).split(".")[0]
    return stem.split("_")[1] if stem.startswith("pk_") else stem


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else f"{'-':>7s}"


def figure(counts):
    return f"{counts[0]:6d}/{counts[1]:<6d} {percent(*counts)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the list of points never hit")
    parser.add_argument("--sva", nargs="*", default=[], help="checkers bound in the build")
    parser.add_argument("--plan", nargs="*", default=[],
                        help="checkers of the test plan's cover points")
    parser.add_argument("--start", type=int, help="start of the run, in seconds since the epoch")
    parser.add_argument("--rtl", nargs="*", default=[], help="RTL files expected in the data")
    options = parser.parse_args()

    points = read_points(options.data)
    waivers = read_waivers(options.waivers)

    # Sums per file
    files = {path: {kind: [0, 0] for kind in KINDS + ("waived",)} for path in options.rtl}
    hits = {}
    misses = []
    for (path, line, column, kind, name), count in sorted(points.items()):
        if kind == "user" and path.startswith(("dv/sva/", "dv/formal/")):
            hits[(path, name)] = hits.get((path, name), 0) + count
        if kind not in KINDS or not path.startswith("rtl/"):
            continue
        entry = files.setdefault(path, {kind: [0, 0] for kind in KINDS + ("waived",)})
        waiver = next((w for w in waivers
                       if w["file"] == path and w["first"] <= line <= w["last"]), None)
        if waiver:
            waiver["used"] += 1
            entry["waived"][1] += 1
            continue
        entry[kind][1] += 1
        entry[kind][0] += count > 0
        if count == 0:
            misses.append(f"{path}:{line}:{column} {kind} {name}")

    # Per file and per unit. A file with logic but no point in the data was
    # not built or not run, which fails the target.
    units = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    absent = []
    print(f"{'file':32s} {'lines':>21s} {'branches':>21s} {'waived':>7s}")
    for path in sorted(files):
        entry = files[path]
        note = ""
        if not any(entry[kind][1] for kind in KINDS + ("waived",)) and has_logic(path):
            absent.append(path)
            note = " no coverage data"
        print(f"{path:32s} {figure(entry['line'])} {figure(entry['branch'])} "
              f"{entry['waived'][1]:7d}{note}")
        for kind in KINDS:
            units[unit(path)][kind][0] += entry[kind][0]
            units[unit(path)][kind][1] += entry[kind][1]
    # Every unit is held to the limit on its own, so that a well covered
    # unit cannot hide a poorly covered one in the total.
    print()
    print(f"{'unit':32s} {'lines':>21s} {'branches':>21s}")
    short = []
    for name in sorted(units):
        under = [kind for kind in KINDS if units[name][kind][1]
                 and 100.0 * units[name][kind][0] < options.limit * units[name][kind][1]]
        verdict = f" under {options.limit:g}% in {' and '.join(under)}" if under else ""
        if under:
            short.append(name)
        print(f"{name:32s} {figure(units[name]['line'])} {figure(units[name]['branch'])}"
              f"{verdict}")

    # Totals against the limit
    print()
    failed = bool(short)
    if short:
        print(f"units under the limit: {' '.join(short)}")
    shares = {}
    for kind in KINDS:
        hit = sum(units[name][kind][0] for name in units)
        total = sum(units[name][kind][1] for name in units)
        shares[kind] = 100.0 * hit / total if total else 0.0
        failed |= shares[kind] < options.limit
        print(f"total {kind:8s} {hit}/{total} {shares[kind]:.1f}% (limit {options.limit:g}%)")
    if absent:
        failed = True
        print(f"{len(absent)} RTL files with logic have no coverage data")
    for waiver in waivers:
        if not waiver["used"]:
            print(f"{waiver['where']}: waiver matches no coverage point")

    # Cover points, from the checker sources so that one missing from the
    # data shows. Every checker is bound, so a point fails when it is
    # missing or never hit.
    covers = read_covers(sorted(set(options.sva) | set(options.plan)))
    plan = set(options.plan)
    print()
    print(f"{'cover point':48s} {'hits':>10s}")
    missed = 0
    for (path, name), line in sorted(covers.items(), key=lambda item: (item[0][0], item[1])):
        where = f"{path}:{line} {name}"
        if (path, name) not in hits:
            verdict = "missing from the data"
            missed += 1
        elif not hits[(path, name)]:
            verdict = "never hit"
            missed += 1
        else:
            verdict = ""
        count = hits.get((path, name))
        print(f"{where:48s} {'-' if count is None else count:>10} {verdict}".rstrip())
    planned = [key for key in covers if key[0] in plan]
    reached = sum(1 for key in planned if hits.get(key))
    failed |= missed > 0

    # Summary line for CI
    seconds = f", {int(time.time()) - options.start} s" if options.start else ""
    print()
    print(f"coverage: lines {shares['line']:.1f}%, branches {shares['branch']:.1f}%, "
          f"{len(short)} units under the limit, "
          f"test plan cover points {reached} of {len(planned)} hit{seconds}")

    if options.uncovered:
        with open(options.uncovered, "w") as listing:
            listing.write("".join(miss + "\n" for miss in misses))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

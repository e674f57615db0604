#!/usr/bin/env python3
# ============================================================================
# layout_report.py : layout table of every unit for the README
# ============================================================================
import argparse
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = ("WC", "BC")
ROUTED_LINE = re.compile(r"^routed (all|incomplete)$")
CORNER_LINE = re.compile(r"^corner (\S+) delay (max|min)$")
SLACK_LINE = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)")
VERDICTS = {0: "equal", 1: "different", 2: "no answer"}
TREE = Path(__file__).resolve().parent.parent / "rtl"
PORT_DELAYS_SCRIPT = Path(__file__).resolve().parent / "port_delays.tcl"


class Missing(Exception):
    pass


def read_json(path):
    if not path.exists():
        raise Missing(f"no report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Missing(f"unreadable report {path}: {error}") from error


def metric(figures, name, path):
    if name not in figures:
        raise Missing(f"no {name} in {path}")
    return figures[name]


# ----------------------------------------------------------------------------
# Routing state and worst slack of each corner
# ----------------------------------------------------------------------------
def corner_report(path):
    if not path.exists():
        raise Missing(f"no report {path}")
    routed = None
    slacks = {}
    key = None
    for line in path.read_text().splitlines():
        match = ROUTED_LINE.match(line)
        if match:
            routed = match.group(1)
            continue
        match = CORNER_LINE.match(line)
        if match:
            key = match.groups()
            continue
        match = SLACK_LINE.match(line)
        if match and key:
            slack = float(match.group(1))
            slacks[key] = min(slack, slacks.get(key, slack))
    if routed is None:
        raise Missing(f"no routing state in {path}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks:
                raise Missing(f"no {delay} delay path of corner {corner} in {path}")
    return routed, slacks


# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every port but the clock needs a minimum and a maximum delay in the
# constraints that the router wrote with the routed netlist.
PORT_LINE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
DELAY_LINE = re.compile(r"^set_(input|output)_delay\s.*-(min|max)\b.*\[get_ports \{([^}]*)\}\]")
CLOCK_LINE = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]")


def port_declarations(path, unit):
    if not path.exists():
        raise Missing(f"no netlist {path}")
    declarations = []
    inside = False
    for line in path.read_text().splitlines():
        if line.startswith(f"module {unit}"):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        match = PORT_LINE.match(line) if inside else None
        if match:
            declarations.append(match.groups())
    if not declarations:
        raise Missing(f"no ports of {unit} in {path}")
    return declarations


def netlist_ports(path, unit):
    ports = {}
    for direction, high, low, name in port_declarations(path, unit):
        if high is None:
            ports[name] = direction
        else:
            first, last = sorted((int(high), int(low)))
            for bit in range(first, last + 1):
                ports[f"{name}[{bit}]"] = direction
    return ports


def port_budgets(netlist, constraints, unit):
    ports = netlist_ports(netlist, unit)
    if not constraints.exists():
        raise Missing(f"no constraints {constraints}")
    clocks = set()
    delays = {}
    for line in constraints.read_text().splitlines():
        match = CLOCK_LINE.match(line)
        if match:
            clocks.update(match.group(1).split())
            continue
        match = DELAY_LINE.match(line)
        if match:
            direction, kind, names = match.groups()
            for name in names.split():
                delays.setdefault((direction, name), set()).add(kind)
    if not clocks:
        raise Missing(f"no clock in {constraints}")
    lacking = [
        name for name, direction in ports.items()
        if name not in clocks and delays.get((direction, name)) != {"min", "max"}
    ]
    return len(ports) - len(clocks), lacking


# ----------------------------------------------------------------------------
# Port delays against the constraints of the tree
# ----------------------------------------------------------------------------
# The constraints are read again for a netlist of the unit's ports alone,
# and every port delay must equal the one that the router wrote with the
# routed netlist. A layout made under an older budget then fails the report.
FULL_DELAY_LINE = re.compile(
    r"^set_(input|output)_delay\s+(-?[0-9.]+)\s+-clock \[get_clocks \{([^}]*)\}\]"
    r"((?:\s+-(?:rise|fall|min|max))+)(?:\s+-add_delay)?\s+\[get_ports \{([^}]*)\}\]\s*$"
)


def delay_table(path):
    if not path.exists():
        raise Missing(f"no constraints {path}")
    table = {}
    for line in path.read_text().splitlines():
        if not re.match(r"^set_(input|output)_delay\b", line):
            continue
        match = FULL_DELAY_LINE.match(line)
        if not match:
            raise Missing(f"unparsed port delay in {path}: {line}")
        direction, value, clock, flags, names = match.groups()
        for name in names.split():
            table[(direction, " ".join(flags.split()), name)] = (float(value), clock)
    if not table:
        raise Missing(f"no port delays in {path}")
    return table


def expected_delays(netlist, unit, options):
    declarations = port_declarations(netlist, unit)
    lines = [f"module {unit} ({', '.join(name for _, _, _, name in declarations)});"]
    for direction, high, low, name in declarations:
        width = "" if high is None else f"[{high}:{low}] "
        lines.append(f"  {direction} {width}{name};")
    lines.append("endmodule")
    with tempfile.TemporaryDirectory() as folder:
        stub = Path(folder) / "ports.v"
        written = Path(folder) / "delays.sdc"
        stub.write_text("\n".join(lines) + "\n")
        environment = dict(
            os.environ,
            PK_LAYOUT_TOP=unit,
            PK_SYN_DIR=str(options.constraints.resolve().parent),
            PK_LIBERTY=str(options.liberty),
            PK_PORTS_NETLIST=str(stub),
            PK_CONSTRAINTS=str(options.constraints),
            PK_PORT_DELAYS=str(written),
        )
        try:
            run = subprocess.run(
                ["sta", "-no_init", "-exit", str(PORT_DELAYS_SCRIPT)],
                env=environment, capture_output=True, text=True, timeout=120,
            )
        except (OSError, subprocess.TimeoutExpired) as error:
            raise Missing(f"port delays of the constraints not read: {error}") from error
        if run.returncode != 0 or not written.exists():
            tail = (run.stdout + run.stderr).strip().splitlines()[-1:] or ["no output"]
            raise Missing(f"port delays of the constraints not read (exit {run.returncode}): {tail[0]}")
        return delay_table(written)


# Both sides are written to a tenth of a femtosecond, and the two programs
# round the same value apart in the last place.
def same_delay(first, second):
    if first is None or second is None:
        return first is second
    return first[1] == second[1] and abs(first[0] - second[0]) < 0.01


def delay_state(netlist, routed, unit, options):
    expected = expected_delays(netlist, unit, options)
    laid = delay_table(routed)
    changed = sorted(key for key in expected.keys() | laid.keys()
                     if not same_delay(expected.get(key), laid.get(key)))
    if changed:
        direction, _, name = changed[0]
        return (f"{len(changed)} port delays differ from the constraints, such as the {direction}"
                f" {name} ({laid.get(changed[0])} in the layout, {expected.get(changed[0])} now)")
    return None


# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# Only a finished proof counts as equal. The exit code, the verdict and the
# end state must all say so.
def equivalence(path):
    report = read_json(path)
    code = report.get("exit_code")
    if code is None:
        return "not finished"
    verdict = VERDICTS.get(code, f"not run (exit {code})")
    if verdict == "equal" and (report.get("verdict") != "EQUIVALENT" or report.get("end") != "pass"):
        return f"unproved ({report.get('verdict')}, {report.get('end')})"
    return verdict


# ----------------------------------------------------------------------------
# Sources of a unit
# ----------------------------------------------------------------------------
# The files of a unit are those of every module below it and the files they
# include. A name of a module anywhere in a file's text counts as an
# instance, which can only add files.
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
MODULE = re.compile(r"\bmodule\s+(\w+)")
INCLUDE = re.compile(r'`include\s+"([^"]+)"')
STRING = re.compile(r'"[^"\n]*"')
WORD = re.compile(r"\b\w+\b")


def unit_sources(root, unit):
    if not root.is_dir():
        raise Missing(f"no sources {root}")
    texts = {}
    owner = {}
    for path in sorted(root.rglob("*.v")):
        text = COMMENT.sub(" ", path.read_text())
        texts[path] = text
        for name in MODULE.findall(text):
            owner[name] = path
    if unit not in owner:
        raise Missing(f"no module {unit} in {root}")

    files = set()
    pending = [owner[unit]]
    while pending:
        path = pending.pop()
        if path in files:
            continue
        files.add(path)
        for word in set(WORD.findall(STRING.sub(" ", texts[path]))) & owner.keys():
            pending.append(owner[word])
        for name in INCLUDE.findall(texts[path]):
            found = [found for found in root.rglob(name) if found.is_file()]
            if not found:
                raise Missing(f"no include {name} under {root}")
            files.update(found)
    return {str(path.relative_to(root)): path.read_bytes() for path in files}


def digest(sources):
    sha = hashlib.sha256()
    for name in sorted(sources):
        sha.update(name.encode() + b"\0" + sources[name] + b"\0")
    return sha.hexdigest()[:12]


# The routed netlist must be proved against the RTL of the tree. The layout
# may come from an earlier text of the unit, which is noted but passes when
# that proof holds.
def source_state(build, unit):
    tree = unit_sources(TREE, unit)
    proved = unit_sources(build / unit / "equiv" / "rtl", unit)
    laid = unit_sources(build / unit / "rtl", unit)
    changed = sorted(set(tree) ^ set(proved) | {name for name in tree.keys() & proved.keys()
                                                if tree[name] != proved[name]})
    fault = None
    if changed:
        fault = f"equivalence proved against RTL that differs from the tree in {', '.join(changed)}"
    note = "the same text" if digest(laid) == digest(tree) else "an earlier text"
    return f"{unit:<10} sources {digest(tree)} ({len(tree)} files), layout from {note}", fault


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
# A figure that cannot be read shows as "missing" in its cell, and the
# reason is listed with the faults.
def unit_row(build, unit, options):
    base = build / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    faults = []

    def read(reader, *arguments):
        try:
            return reader(*arguments)
        except Missing as missing:
            faults.append(str(missing))
            return None

    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = read(read_json, final_path)
    route = read(read_json, route_path)
    cells = read(metric, final, "finish__design__instance__count__stdcell", final_path) \
        if final is not None else None
    drc = read(metric, route, "detailedroute__route__drc_errors", route_path) \
        if route is not None else None
    corners = read(corner_report, reports / "6_corners.rpt")
    routed, slacks = corners if corners is not None else (None, {})
    verdict = read(equivalence, build / unit / "equiv" / "report.json")
    sources = read(source_state, build, unit)
    results = base / "results" / "asap7" / unit / "base"
    budgets = read(port_budgets, results / "6_final.v", results / "6_final.sdc", unit)
    delays = read(delay_state, results / "6_final.v", results / "6_final.sdc", unit, options)

    for (corner, delay), slack in sorted(slacks.items()):
        if slack < 0.0:
            kind = "setup" if delay == "max" else "hold"
            faults.append(f"{corner} {kind} slack {slack:.1f} ps")
    if drc not in (None, 0):
        faults.append(f"{drc} router violations")
    if routed not in (None, "all"):
        faults.append("nets left unrouted")
    if budgets is not None and budgets[1]:
        faults.append(f"{len(budgets[1])} ports without a minimum and a maximum delay,"
                      f" such as {budgets[1][0]}")
    if delays is not None:
        faults.append(delays)
    if verdict not in (None, "equal"):
        faults.append(f"routed netlist equivalence: {verdict}")
    if sources is not None and sources[1]:
        faults.append(sources[1])

    def cell(value, form="{}"):
        return "missing" if value is None else form.format(value)

    row = [unit, cell(cells, "{:,}")]
    row += [cell(slacks.get((corner, delay)), "{:.1f}") for corner in CORNERS for delay in ("max", "min")]
    timed = None if budgets is None else f"{budgets[0] - len(budgets[1]):,} of {budgets[0]:,}"
    row += [cell(drc), cell(routed), cell(timed), cell(verdict)]
    note = f"{unit:<10} sources missing" if sources is None else sources[0]
    return row, note, faults


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
HEADS = [
    ("Unit", ""),
    ("Cells", ""),
    ("WC setup", "(ps)"),
    ("WC hold", "(ps)"),
    ("BC setup", "(ps)"),
    ("BC hold", "(ps)"),
    ("DRC", ""),
    ("Routed", "nets"),
    ("Ports with", "min and max"),
    ("Routed netlist", "equivalence"),
]


def rst_table(rows):
    widths = [max(len(head), len(second)) for head, second in HEADS]
    for row in rows:
        widths = [max(width, len(cell)) for width, cell in zip(widths, row)]
    rule = "  ".join("=" * width for width in widths)

    def line(cells):
        return "  ".join(cell.ljust(width) for cell, width in zip(cells, widths)).rstrip()

    lines = [rule, line([head for head, _ in HEADS]), line([second for _, second in HEADS]), rule]
    lines += [line(row) for row in rows]
    lines.append(rule)
    return "\n".join(lines)


# The layout table of a document is the simple table whose first heading is
# "Unit" and whose second row of headings ends in "equivalence".
def replace_table(path, table):
    lines = path.read_text().splitlines()
    for start in range(len(lines) - 3):
        rule = lines[start]
        if (
            rule.startswith("=")
            and set(rule) <= {"=", " "}
            and lines[start + 1].startswith("Unit ")
            and lines[start + 2].rstrip().endswith("equivalence")
        ):
            end = start + 3
            rules = 1
            while end < len(lines) and rules < 3:
                if lines[end] == rule:
                    rules += 1
                end += 1
            if rules == 3:
                lines[start:end] = table.splitlines()
                path.write_text("\n".join(lines) + "\n")
                return True
    return False


def main():
    parser = argparse.ArgumentParser(description="Layout table of every unit")
    parser.add_argument("--update", type=Path, metavar="FILE.rst")
    parser.add_argument("--constraints", type=Path, required=True)
    parser.add_argument("--liberty", type=Path, required=True)
    parser.add_argument("build", type=Path)
    parser.add_argument("units", nargs="+")
    options = parser.parse_args()

    rows = []
    notes = []
    problems = []
    for unit in options.units:
        row, note, faults = unit_row(options.build, unit, options)
        rows.append(row)
        notes.append(note)
        problems += [f"{unit}: {fault}" for fault in faults]

    table = rst_table(rows)
    print(table)
    print()
    print("\n".join(notes))
    if options.update is not None and not replace_table(options.update, table):
        problems.append(f"no layout table in {options.update}")
    for problem in problems:
        print(problem, file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

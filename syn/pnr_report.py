#!/usr/bin/env python3
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def section(lines, start, path):
    """Lines after the first line matching start, up to the next blank line."""
    for index, line in enumerate(lines):
        if re.search(start, line):
            body = []
            for line in lines[index + 1:]:
                if not line.strip():
                    break
                body.append(line)
            if body:
                return body
            break
    raise ReportError(f"no section '{start}' in {path}")


def number(text, path):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"cannot parse '{text}' in {path}") from None


# CELLS, AREA AND MACROS
def cell_usage(logs):
    path = logs / "6_report.log"
    lines = read(path)
    counts = {}
    for line in section(lines, r"^Cell type report:", path):
        match = re.match(r"^\s+([A-Za-z][A-Za-z /-]*?)\s+(\d+)\s+([\d.]+)\s*$", line)
        if not match:
            raise ReportError(f"cannot parse cell usage line '{line}' in {path}")
        counts[match.group(1)] = (int(match.group(2)), number(match.group(3), path))
    if "Total" not in counts:
        raise ReportError(f"no total in the cell usage of {path}")
    areas = [line for line in lines if line.startswith("Design area")]
    if not areas:
        raise ReportError(f"no design area in {path}")
    match = re.match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", areas[-1])
    if not match:
        raise ReportError(f"cannot parse '{areas[-1]}' in {path}")
    macros = counts.get("Macro", (0, 0.0))[0]
    return counts["Total"][0], float(match.group(1)), float(match.group(2)), macros


# SLACK PER CORNER
def corners(reports):
    path = reports / "6_corners.rpt"
    lines = read(path)
    if not lines or lines[0].split() != ["corner", "setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
        raise ReportError(f"no corner table in {path}")
    rows = []
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 5:
            raise ReportError(f"cannot parse corner line '{line}' in {path}")
        rows.append([fields[0]] + [number(field, path) for field in fields[1:]])
    if not rows:
        raise ReportError(f"no corner in {path}")
    return rows


# ROUTING
def drc_count(reports):
    path = reports / "5_route_drc.rpt"
    lines = read(path)
    count = 0
    for line in lines:
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"cannot parse DRC line '{line}' in {path}")
    return count


def routed(logs, results):
    path = logs / "5_2_route.log"
    lines = read(path)
    done = any("Complete detail routing" in line for line in lines)
    if not done:
        raise ReportError(f"no end of detailed routing in {path}")
    return (results / "6_final.odb").is_file()


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_report.py REPORTS LOGS RESULTS")
        return 1
    reports, logs, results = (Path(argument) for argument in sys.argv[1:])
    try:
        cells, area, utilization, macros = cell_usage(logs)
        rows = corners(reports)
        drc = drc_count(reports)
        finished = routed(logs, results)
    except ReportError as error:
        print(f"pnr report: FAIL, {error}")
        return 1

    print(f"pnr report {results}")
    print(f"  cells {cells}, of which {macros} macros, design area {area:.0f} um2 "
          f"at {utilization:.0f}% utilization")
    print(f"  {'corner':8} {'setup WS':>10} {'setup TNS':>11} {'hold WS':>10} {'hold TNS':>10}  (ps)")
    for name, setup_ws, setup_tns, hold_ws, hold_tns in rows:
        print(f"  {name:8} {setup_ws:10.1f} {setup_tns:11.1f} {hold_ws:10.1f} {hold_tns:10.1f}")
    print(f"  DRC violations after detailed routing: {drc}")
    print(f"  routing {'finished' if finished else 'not finished'}")
    return 0 if finished else 1


if __name__ == "__main__":
    sys.exit(main())

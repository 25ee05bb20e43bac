#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

BLOCKS = ["data", "mshr", "wb", "xbar", "xbar_req", "xbar_rsp", "mem", "port", "part", "tagpipe", "glue",
          "slice"]
VARIANTS = ["slc2", "slc8"]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def section(lines, start, path):
    """Indented lines after the first line matching start."""
    for index, line in enumerate(lines):
        if re.search(start, line):
            body = []
            for line in lines[index + 1:]:
                if not line.startswith(" ") or not line.strip():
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
    # Fill and tap cells are not counted as cells of the design.
    cells = counts["Total"][0] - counts.get("Fill cell", (0, 0.0))[0] - counts.get("Tap cell", (0, 0.0))[0]
    return cells, macros, float(match.group(1))


# SLACK PER CORNER
def corners(reports):
    path = reports / "6_corners.rpt"
    lines = read(path)
    if not lines or lines[0].split() != ["corner", "setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
        raise ReportError(f"no corner table in {path}")
    rows = {}
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 5:
            raise ReportError(f"cannot parse corner line '{line}' in {path}")
        rows[fields[0]] = [number(field, path) for field in fields[1:]]
    for corner in ("WC", "BC"):
        if corner not in rows:
            raise ReportError(f"no corner {corner} in {path}")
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


def unrouted(logs, reports):
    path = logs / "5_2_route.log"
    if not any("Complete detail routing" in line for line in read(path)):
        raise ReportError(f"no end of detailed routing in {path}")
    path = reports / "6_routed.rpt"
    lines = read(path)
    match = re.match(r"^nets (\d+) unrouted (\d+)$", lines[0]) if lines else None
    if not match:
        raise ReportError(f"no net count in {path}")
    for line in lines[1:]:
        if not line.startswith("  "):
            raise ReportError(f"cannot parse net line '{line}' in {path}")
    return int(match.group(2))


# POWER GRID
def unpowered(reports):
    """Supplies that the floorplan's power grid check found not connected."""
    path = reports / "2_4_pdn_check.rpt"
    found = {}
    for line in read(path):
        fields = line.split()
        if len(fields) == 4 and fields[0] == "macros" and fields[2] == "placed":
            continue
        if len(fields) == 4 and fields[0] == "supply" and fields[2] == "connected":
            found[fields[1]] = fields[3] == "1"
        else:
            raise ReportError(f"cannot parse power grid line '{line}' in {path}")
    if set(found) != {"VDD", "VSS"}:
        raise ReportError(f"no result for both supplies in {path}")
    return [net for net, connected in found.items() if not connected]


# BOUNDARY CHECK
def boundary(reports):
    """Output bits reached from an input, worst setup slack and the listed paths."""
    path = reports / "boundary.rpt"
    lines = read(path)
    outputs = None
    worst = ""
    paths = []
    ended = False
    for line in lines:
        fields = line.split()
        if ended:
            raise ReportError(f"line after the end of {path}: '{line}'")
        if fields == ["end"]:
            ended = True
        elif len(fields) == 2 and fields[0] == "outputs" and fields[1].isdigit():
            outputs = int(fields[1])
        elif len(fields) == 2 and fields[0] == "wns":
            worst = None if fields[1] == "none" else number(fields[1], path)
        elif len(fields) == 5 and fields[0] in ("inout", "setup") and fields[3].isdigit():
            slack = None if fields[4] == "none" else number(fields[4], path)
            if fields[0] == "setup" and slack is None:
                raise ReportError(f"failing path without slack '{line}' in {path}")
            paths.append((fields[0], fields[1], fields[2], int(fields[3]), slack))
        else:
            raise ReportError(f"cannot parse boundary line '{line}' in {path}")
    if not ended or outputs is None or worst == "":
        raise ReportError(f"incomplete boundary report {path}")
    listed = sum(bits for kind, _, _, bits, _ in paths if kind == "inout")
    if (outputs == 0) != (listed == 0):
        raise ReportError(f"output count and listed paths disagree in {path}")
    return {"outputs": outputs, "wns": worst, "paths": paths}


# A block with no timed path at all has lost its constraints, so it fails.
def boundary_passed(check):
    return check["outputs"] == 0 and check["wns"] is not None and check["wns"] >= 0


def layout_row(build, nickname):
    logs, reports = base_dirs(build, nickname)
    cells, macros, area = cell_usage(logs)
    slack = corners(reports)
    drc = drc_count(reports)
    left = unrouted(logs, reports)
    supplies = unpowered(reports)
    return {
        "cells": cells,
        "macros": macros,
        "area": area,
        "slack": slack,
        "drc": drc,
        "unrouted": left,
        "unpowered": supplies,
    }


def layout_passed(row):
    slack = row["slack"]
    return (row["unrouted"] == 0 and row["drc"] == 0 and not row["unpowered"]
            and all(slack[corner][0] >= 0 and slack[corner][2] >= 0 for corner in ("WC", "BC")))


def base_dirs(build, nickname):
    base = Path("asap7") / nickname / "base"
    return build / nickname / "logs" / base, build / nickname / "reports" / base


def cell(value, width, form):
    return f"{'-':>{width}}" if value is None else f"{value:>{width}{form}}"


def main():
    parser = argparse.ArgumentParser(description="Table of the checked and laid-out blocks")
    parser.add_argument("build", type=Path, help="build/pnr")
    parser.add_argument("nicknames", nargs="*", help="blocks as BLOCK_VARIANT, every built one if none")
    parser.add_argument("--check", action="store_true", help="also fail when a block does not pass")
    parser.add_argument("--boundary", action="store_true",
                        help="boundary check only: list its paths and fail on a block that does not pass it")
    arguments = parser.parse_args()

    nicknames = arguments.nicknames
    if not nicknames:
        nicknames = [f"{block}_{variant}" for variant in VARIANTS for block in BLOCKS
                     if (arguments.build / f"{block}_{variant}").is_dir()]
    if not nicknames:
        print(f"pnr report: FAIL, no block under {arguments.build}")
        return 1

    # The assembled slice is not a block of its own boundary, so it has no
    # check, and a block that was only checked has no layout.
    checks = {}
    rows = {}
    failed = []
    for nickname in nicknames:
        logs, reports = base_dirs(arguments.build, nickname)
        if not nickname.startswith("slice_"):
            try:
                checks[nickname] = boundary(reports)
            except ReportError as error:
                failed.append(f"{nickname}: {error}")
        if arguments.boundary:
            continue
        try:
            rows[nickname] = layout_row(arguments.build, nickname)
        except ReportError as error:
            failed.append(f"{nickname}: {error}")

    header = f"{'block':8} {'variant':7} {'in-out':>6} {'setup':>8} {'check':>5}"
    if not arguments.boundary:
        header += (f" {'cells':>7} {'macros':>6} {'area um2':>10} {'WC setup':>9} {'WC hold':>8}"
                   f" {'BC setup':>9} {'BC hold':>8} {'DRC':>5} {'routed':>6} {'powered':>7}")
    print(header)
    for nickname in nicknames:
        block, variant = nickname.rsplit("_", 1)
        line = f"{block:8} {variant:7}"
        check = checks.get(nickname)
        if check is None:
            verdict = "-" if nickname.startswith("slice_") else "fail"
            line += f" {'-':>6} {'-':>8} {verdict:>5}"
        else:
            verdict = "pass" if boundary_passed(check) else "fail"
            line += f" {check['outputs']:6d} {cell(check['wns'], 8, '.1f')} {verdict:>5}"
        row = rows.get(nickname)
        if row is not None:
            slack = row["slack"]
            line += (f" {row['cells']:7d} {row['macros']:6d} {row['area']:10.0f}"
                     f" {slack['WC'][0]:9.1f} {slack['WC'][2]:8.1f} {slack['BC'][0]:9.1f} {slack['BC'][2]:8.1f}"
                     f" {row['drc']:5d} {'yes' if row['unrouted'] == 0 else 'no':>6}"
                     f" {'yes' if not row['unpowered'] else 'no':>7}")
        elif not arguments.boundary:
            line += f" {'not laid out':>7}"
        print(line)
    print("in-out counts the output bits that an input reaches within the cycle, setup is the worst slack")
    print("of the synthesized block against the port budgets at WC, and the layout columns give the worst")
    print("setup and hold slack at each corner after routing, all in ps, and powered says whether the")
    print("power grid check found both supplies connected")

    # FAILING BOUNDARY PATHS
    listed = [(nickname, path) for nickname, check in checks.items() for path in check["paths"]]
    if listed and (arguments.boundary or arguments.check):
        print()
        print(f"{'block':14} {'kind':5} {'bits':>5} {'slack':>8}  start -> end")
        for nickname, (kind, start, end, bits, slack) in listed:
            print(f"{nickname:14} {kind:5} {bits:5d} {cell(slack, 8, '.1f')}  {start} -> {end}")

    for message in failed:
        print(f"pnr report: FAIL, {message}")
    if arguments.check or arguments.boundary:
        for nickname, check in checks.items():
            if not boundary_passed(check):
                print(f"pnr report: FAIL, {nickname} has an input that reaches an output or negative setup slack"
                      " before placement")
                failed.append(nickname)
    if arguments.check and not arguments.boundary:
        for nickname, row in rows.items():
            if not layout_passed(row):
                print(f"pnr report: FAIL, {nickname} has unrouted nets, DRC violations, an unconnected supply"
                      " or negative slack")
                failed.append(nickname)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

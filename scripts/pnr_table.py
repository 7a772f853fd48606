#!/usr/bin/env python3
# Unit layout results table

import json
import re
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ("tlr_rx", "tlr_rbuf", "tlr_tx", "tlr_csr", "tlr_lrsm", "tlr_rrsm", "tlr_init")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CONSTRAINTS = ("unit.sdc", "unit_budget.tcl")
CORNER_LINE = re.compile(
    r"^corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$"
)
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
CONSTRAINT_LINE = re.compile(r"^constraints (\S+) ([0-9a-f]{8})$")
STEP_LINE = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
STEP_LOG = re.compile(r"^[1-6]_\d?_?[a-z_]+\.log$")


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def committed_crc(name):
    return f"{zlib.crc32((ROOT / 'syn' / name).read_bytes()):08x}"


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    corners = {}
    unrouted = None
    constraints = {}
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.match(line)
        routed = UNROUTED_LINE.match(line)
        constraint = CONSTRAINT_LINE.match(line)
        if corner:
            corners[corner.group(1)] = [float(value) for value in corner.groups()[1:]]
        elif routed:
            unrouted = int(routed.group(1))
        elif constraint:
            constraints[constraint.group(1)] = constraint.group(2)
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    for name in CORNERS:
        if name not in corners:
            raise ReportError(f"no {name} corner in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted count in {path}")

    # Compare the constraints the unit was timed against with the committed ones
    budget = "per port"
    for name in CONSTRAINTS:
        if name not in constraints:
            budget = "not recorded"
        elif constraints[name] != committed_crc(name) and budget == "per port":
            budget = "other constraints"
    return corners, unrouted, budget


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_steps(log_dir, step_log=STEP_LOG):
    logs = sorted(p for p in log_dir.glob("*.log") if step_log.match(p.name))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    elapsed = 0.0
    peak_kb = 0
    for log in logs:
        found = STEP_LINE.findall(log.read_text(errors="replace"))
        if not found:
            raise ReportError(f"no elapsed time in {log}")
        for time_text, memory in found:
            elapsed += seconds(time_text)
            peak_kb = max(peak_kb, int(memory))
    return elapsed, peak_kb


def unit_rows(build, unit):
    base = Path(build) / unit
    log_dir = base / "logs" / "asap7" / unit / "base"
    report_dir = base / "reports" / "asap7" / unit / "base"

    # Read the flow's own figures
    finish_path = log_dir / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = log_dir / "5_2_route.json"
    route = read_metrics(route_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    area = metric(finish, "finish__design__instance__area", finish_path)
    utilization = metric(finish, "finish__design__instance__utilization", finish_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)

    # Read the timing of each corner after routing
    corners, unrouted, budget = read_corners(report_dir / "7_corners.txt")
    elapsed, peak_kb = read_steps(log_dir)

    # Name every missed target
    misses = []
    for name in CORNERS:
        setup_ws, _, hold_ws, _ = corners[name]
        if setup_ws < 0:
            misses.append(f"{name} setup missed")
        if hold_ws < 0:
            misses.append(f"{name} hold missed")
    if drc:
        misses.append(f"{drc:.0f} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} nets unrouted")
    if budget != "per port":
        misses.append("not timed on the committed budget")

    cell_text = f"{cells:,.0f}" + (f" and {macros:.0f} macros" if macros else "")
    row = [f"`{unit}`", cell_text, f"{area:,.0f}", f"{utilization * 100:.0f}%"]
    extra = [f"`{unit}`"]
    for name in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[name]
        row += [f"{setup_ws:+.1f}", f"{hold_ws:+.1f}"]
        extra += [f"{setup_tns:.1f}", f"{hold_tns:.1f}"]
    row += [f"{drc:.0f}", str(unrouted), ", ".join(misses) or "met", budget]
    extra += [f"{elapsed / 60:.0f}", f"{peak_kb / 1024 / 1024:.1f}"]
    return row, extra, not misses


def print_table(header, rows):
    print("| " + " | ".join(header) + " |")
    print("| " + " | ".join("---" for _ in header) + " |")
    for row in rows:
        print("| " + " | ".join(row) + " |")


def main():
    if len(sys.argv) < 2 or sys.argv[1].startswith("-"):
        print("usage: pnr_table.py BUILD_DIR [UNIT...]", file=sys.stderr)
        return 2
    build = sys.argv[1]
    units = sys.argv[2:] or list(UNITS)
    rows = []
    extras = []
    failed = False

    # Collect one row per unit
    for unit in units:
        print(f"pnr_table: reading {unit}", file=sys.stderr)
        try:
            row, extra, met = unit_rows(build, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr_table: FAIL, {unit}: {error}", file=sys.stderr)
            rows.append([f"`{unit}`"] + [""] * 9 + ["not finished", ""])
            extras.append([f"`{unit}`"] + [""] * 6)
            failed = True
            continue
        if not met:
            print(f"pnr_table: FAIL, {unit}: {row[10]}", file=sys.stderr)
        if row[11] != "per port":
            reason = {"not recorded": "by a corner script that does not record its constraints",
                      "other constraints": "against other constraints than the committed ones"}
            print(f"pnr_table: {unit} was timed {reason[row[11]]}, run make pnr to time it "
                  "again", file=sys.stderr)
        rows.append(row)
        extras.append(extra)
        failed = failed or not met

    # Print the results in the README's form, then the totals and run costs
    print_table(["Design", "Cells", "Area (um2)", "Util.", "WC setup (ps)", "WC hold (ps)",
                 "BC setup (ps)", "BC hold (ps)", "DRC", "Unrouted", "Result", "Budget"], rows)
    print()
    print_table(["Design", "WC setup TNS (ps)", "WC hold TNS (ps)", "BC setup TNS (ps)",
                 "BC hold TNS (ps)", "Run (min)", "Peak (GB)"], extras)

    if failed:
        print("pnr_table: FAIL, a unit is missing, unfinished or misses a layout target",
              file=sys.stderr)
        return 1
    verb = "meets" if len(units) == 1 else "meet"
    print(f"pnr_table: PASS, {', '.join(units)} {verb} every layout target", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())

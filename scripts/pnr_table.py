#!/usr/bin/env python3
# Layout results table

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(
    r"^corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$"
)
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
CROSS_LINE = re.compile(r"^cross (\w+) (setup|hold) (\S+) (\S+) (\S+)$")
CHECKS = ("setup", "hold")
TOP = "tlr_top"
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


def read_corners(path, top):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    corners = {}
    cross = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.match(line)
        routed = UNROUTED_LINE.match(line)
        between = CROSS_LINE.match(line)
        if corner:
            name = corner.group(1)
            corners[name] = [float(value) for value in corner.groups()[1:]]
        elif routed:
            unrouted = int(routed.group(1))
        elif between and top:
            name, check, slack, start, end = between.groups()
            cross[(name, check)] = (float(slack), start, end)
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    for name in CORNERS:
        if name not in corners:
            raise ReportError(f"no {name} corner in {path}")
        for check in CHECKS:
            if top and (name, check) not in cross:
                raise ReportError(f"no {name} cross-unit {check} path in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted count in {path}")
    return corners, unrouted, cross


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_steps(log_dir):
    logs = sorted(p for p in log_dir.glob("*.log") if STEP_LOG.match(p.name))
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


def unit_row(build, unit):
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
    corners, unrouted, cross = read_corners(report_dir / "7_corners.txt", unit == TOP)
    elapsed, peak_kb = read_steps(log_dir)

    met = drc == 0 and unrouted == 0
    for name in CORNERS:
        setup_ws, _, hold_ws, _ = corners[name]
        met = met and setup_ws >= 0 and hold_ws >= 0

    row = [unit, f"{cells:,.0f}" + (f" + {macros:.0f} macros" if macros else ""),
           f"{area:,.0f}", f"{utilization * 100:.0f}%"]
    for name in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[name]
        row += [f"{setup_ws:+.0f}", f"{hold_ws:+.0f}", f"{setup_tns:.0f} / {hold_tns:.0f}"]
    row += [f"{drc:.0f}", str(unrouted), f"{elapsed / 60:.0f}",
            f"{peak_kb / 1024 / 1024:.1f}", "met" if met else "FAIL"]
    return row, met, cross


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_table.py BUILD_DIR DESIGN...")
        return 2
    build, units = sys.argv[1], sys.argv[2:]
    header = ["Design", "Cells", "Area (um2)", "Util.",
              "WC setup (ps)", "WC hold (ps)", "WC TNS setup / hold (ps)",
              "BC setup (ps)", "BC hold (ps)", "BC TNS setup / hold (ps)",
              "DRC", "Unrouted", "Run (min)", "Peak (GB)", "Result"]
    rows = []
    crossings = {}
    failed = False

    # Collect one row per design
    for unit in units:
        print(f"pnr_table: reading {unit}", file=sys.stderr)
        try:
            row, met, cross = unit_row(build, unit)
        except (ReportError, ValueError) as error:
            print(f"pnr_table: FAIL, {unit}: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append(row)
        crossings.update(cross)
        failed = failed or not met

    # Print a Markdown table
    print("| " + " | ".join(header) + " |")
    print("|" + "|".join(" --- " for _ in header) + "|")
    for row in rows:
        print("| " + " | ".join(row) + " |")

    # Print the worst path between two units of the top
    if crossings:
        print()
        print(f"| {TOP} corner | Check | Worst cross-unit slack (ps) | Startpoint | Endpoint |")
        print("| --- | --- | --- | --- | --- |")
        for name in CORNERS:
            for check in CHECKS:
                slack, start, end = crossings[(name, check)]
                print(f"| {name} | {check} | {slack:+.1f} | `{start}` | `{end}` |")
    if failed:
        print("pnr_table: FAIL, a design is missing or misses its layout targets", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Flat tlr_top report from global routes

import json
import re
import sys
import zlib
from pathlib import Path

from pnr_table import (
    CONSTRAINT_LINE,
    CORNER_LINE,
    UNROUTED_LINE,
    ReportError,
    metric,
    print_table,
    read_metrics,
    read_steps,
)

ROOT = Path(__file__).resolve().parent.parent
TOP = "tlr_top"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "register_setup")
SETUP_CHECKS = ("setup", "register_setup")
CHECK_NAMES = {"setup": "setup", "hold": "hold", "register_setup": "setup from a register"}
ALLOWANCE = 60.0
SHOWN_SETUP_PATHS = 10
SHOWN_CROSSINGS = 10
CELLS_LINE = re.compile(r"^cells (\S+) (\d+)$")
PINS_LINE = re.compile(r"^crossing_pins (\d+)$")
PATH_LINE = re.compile(r"^path (\w+) (\w+) (\d+) (\S+) (\S+) (\S+)$")
CROSSING_LINE = re.compile(r"^crossing (\w+) (\w+) (\d+) (\S+) (\S+) (\S+)$")
NET_LINE = re.compile(r"^net (\S+) (\S+) (\S+) (\S+)$")
GRT_STEP_LOG = re.compile(r"^[1-5]_\d?_?[a-z_]+\.log$")


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text().splitlines()


def read_corners(path):
    corners = {}
    constraints = {}
    for line in read_lines(path):
        corner = CORNER_LINE.match(line)
        constraint = CONSTRAINT_LINE.match(line)
        if corner:
            corners[corner.group(1)] = [float(value) for value in corner.groups()[1:]]
        elif constraint:
            constraints[constraint.group(1)] = constraint.group(2)
        elif not UNROUTED_LINE.match(line):
            raise ReportError(f"unparsed line in {path}: {line!r}")
    for name in CORNERS:
        if name not in corners:
            raise ReportError(f"no {name} corner in {path}")

    # Accept only timing against the committed constraints
    committed = f"{zlib.crc32((ROOT / 'syn' / 'constraint.sdc').read_bytes()):08x}"
    if constraints.get("constraint.sdc") != committed:
        raise ReportError(f"{path} was not timed against the committed constraint.sdc")
    return corners


def read_crossings(path):
    cells = {}
    pins = None
    nets = {}
    paths = {}
    for line in read_lines(path):
        cell = CELLS_LINE.match(line)
        pin_count = PINS_LINE.match(line)
        net = NET_LINE.match(line)
        path_line = PATH_LINE.match(line)
        crossing = CROSSING_LINE.match(line)
        if cell:
            cells[cell.group(1)] = int(cell.group(2))
        elif pin_count:
            pins = int(pin_count.group(1))
        elif net:
            out_pin, in_pin, delay, slack = net.groups()
            nets[(out_pin, in_pin)] = None if delay == "none" else (float(delay), float(slack))
        elif path_line:
            corner, check, rank, slack, start, end = path_line.groups()
            paths.setdefault((corner, check), []).append(
                {"slack": float(slack), "start": start, "end": end, "crossings": []})
            if int(rank) != len(paths[(corner, check)]):
                raise ReportError(f"path out of order in {path}: {line!r}")
        elif crossing:
            corner, check, rank, out_pin, in_pin, delay = crossing.groups()
            ranked = paths.get((corner, check), [])
            if int(rank) != len(ranked):
                raise ReportError(f"crossing without its path in {path}: {line!r}")
            ranked[-1]["crossings"].append((out_pin, in_pin, float(delay)))
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    if pins is None or not cells:
        raise ReportError(f"no cell or pin count in {path}")
    if len(nets) != pins:
        raise ReportError(f"{len(nets)} crossings measured of {pins} in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if not paths.get((corner, check)):
                raise ReportError(f"no {corner} {check} path between units in {path}")
    return cells, nets, paths


def rtl_unit_nets(path):
    """Count the bits of the RTL top that a unit output drives into another unit."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    module = json.loads(path.read_text())["modules"][TOP]
    drivers = {}
    loads = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            direction = cell["port_directions"][port]
            for bit in bits:
                if direction == "output":
                    drivers[bit] = name
                else:
                    loads.setdefault(bit, set()).add(name)
    return sum(1 for bit, driver in drivers.items() if loads.get(bit, set()) - {driver})


def unit_of(pin):
    return pin.split("/", 1)[0]


def crossing_text(crossing, check):
    out_pin, in_pin, delay = crossing
    mark = " (over)" if check in SETUP_CHECKS and delay > ALLOWANCE else ""
    return f"{unit_of(out_pin)} to {unit_of(in_pin)} {delay:.1f}{mark}"


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_top_report.py BUILD_DIR", file=sys.stderr)
        return 2
    base = Path(sys.argv[1]) / TOP
    log_dir = base / "logs" / "asap7" / TOP / "base"
    report_dir = base / "reports" / "asap7" / TOP / "base"

    # Read the flow's figures, the corner timing and the crossings
    try:
        grt_path = log_dir / "5_1_grt.json"
        grt = read_metrics(grt_path)
        cells = metric(grt, "globalroute__design__instance__count__stdcell", grt_path)
        macros = metric(grt, "globalroute__design__instance__count__macros", grt_path)
        area = metric(grt, "globalroute__design__instance__area", grt_path)
        utilization = metric(grt, "globalroute__design__instance__utilization", grt_path)
        elapsed, peak_kb = read_steps(log_dir, GRT_STEP_LOG)
        corners = read_corners(report_dir / "7_corners_grt.txt")
        unit_cells, nets, paths = read_crossings(report_dir / "7_crossings_grt.txt")
        rtl_nets = rtl_unit_nets(Path(sys.argv[1]) / f"{TOP}.units.json")
    except (ReportError, OSError, ValueError, KeyError) as error:
        print(f"pnr_top_report: FAIL, {error}", file=sys.stderr)
        return 1

    # Print the timing from global routes
    print(f"{TOP}, flat, timed from global routes (not a routed layout): "
          f"{cells:,.0f} cells and {macros:.0f} macros, {area:,.0f} um2, "
          f"{utilization * 100:.0f}% utilization, "
          f"{elapsed / 60:.0f} min and {peak_kb / 1024 / 1024:.1f} GB to global routing")
    print()
    rows = []
    misses = []
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        rows.append([corner, f"{setup_ws:+.1f}", f"{setup_tns:.1f}", f"{hold_ws:+.1f}",
                     f"{hold_tns:.1f}"])
        misses += [f"{corner} {check}" for check, slack in (("setup", setup_ws),
                                                             ("hold", hold_ws)) if slack < 0]
    print_table(["Corner", "Setup WS (ps)", "Setup TNS (ps)", "Hold WS (ps)",
                 "Hold TNS (ps)"], rows)
    print()

    # Print the split of cells by unit
    flow_cells = unit_cells.get("flow", 0)
    units = sorted(name for name in unit_cells if name != "flow")
    print("Cells by unit instance: " + ", ".join(f"{name} {unit_cells[name]:,}" for name in units)
          + f", added by the flow or at the top {flow_cells:,}.")
    print(f"{len(nets):,} unit input pins are driven from another unit, on "
          f"{len({out_pin for out_pin, _ in nets}):,} nets of the layout. The RTL top has "
          f"{rtl_nets:,} bits that a unit output drives into another unit.")
    print()

    # Print the worst paths between units with their crossings
    rows = []
    for corner in CORNERS:
        for check in CHECKS:
            shown = SHOWN_SETUP_PATHS if corner == "WC" and check in SETUP_CHECKS else 1
            for rank, path in enumerate(paths[(corner, check)][:shown], 1):
                rows.append([f"{corner} {CHECK_NAMES[check]}", str(rank), f"{path['slack']:+.1f}",
                             f"`{path['start']}`", f"`{path['end']}`",
                             ", ".join(crossing_text(c, check) for c in path["crossings"])])
    print(f"Worst paths between units, with the delay of each crossing in ps "
          f"(wire and flow buffers, against {ALLOWANCE:.0f} ps):")
    print()
    print_table(["Corner and check", "Rank", "Slack (ps)", "Startpoint", "Endpoint",
                 "Crossings"], rows)
    print()

    # Sum up the crossings on every path read. A long crossing on a hold path
    # only adds hold slack, so only setup paths count against the allowance.
    for corner in CORNERS:
        for check in CHECKS:
            delays = {}
            for path in paths[(corner, check)]:
                for out_pin, in_pin, delay in path["crossings"]:
                    delays[(out_pin, in_pin)] = max(delay, delays.get((out_pin, in_pin), delay))
            text = f"{corner} {CHECK_NAMES[check]}: {len(paths[(corner, check)])} paths read"
            if delays:
                worst = max(delays, key=delays.get)
                text += (f", {len(delays)} crossings, largest {delays[worst]:.1f} ps "
                         f"from `{worst[0]}` to `{worst[1]}`")
                if check in SETUP_CHECKS:
                    over = [key for key, delay in delays.items() if delay > ALLOWANCE]
                    text += (f", {len(over)} over {ALLOWANCE:.0f} ps on "
                             f"{len({out_pin for out_pin, _ in over})} nets")
            print(text)

    # Count every crossing over the allowance from the latest arrivals, by the
    # pair of units it joins, with the worst setup slack through those
    timed = {key: value for key, value in nets.items() if value is not None}
    over = {key: value for key, value in timed.items() if value[0] > ALLOWANCE}
    print()
    print(f"Every crossing, from the latest arrivals at its two ends: {len(timed):,} measured "
          f"on {len({out_pin for out_pin, _ in timed}):,} nets, "
          f"{len(nets) - len(timed)} on no timed path, {len(over):,} over "
          f"{ALLOWANCE:.0f} ps on {len({out_pin for out_pin, _ in over}):,} nets.")
    if over:
        print(f"The worst setup slack through a crossing over {ALLOWANCE:.0f} ps is "
              f"{min(slack for _, slack in over.values()):+.1f} ps.")
    print()
    pairs = {}
    for (out_pin, in_pin), value in timed.items():
        pairs.setdefault((unit_of(out_pin), unit_of(in_pin)), []).append((out_pin, *value))
    rows = []
    for (source, sink), measured in sorted(pairs.items()):
        long = [(out_pin, delay, slack) for out_pin, delay, slack in measured
                if delay > ALLOWANCE]
        rows.append([source, sink, f"{len(measured):,}", f"{len(long):,}",
                     f"{len({out_pin for out_pin, _, _ in long}):,}",
                     f"{max(delay for _, delay, _ in measured):.1f}",
                     f"{min(slack for _, _, slack in long):+.1f}" if long else ""])
    print_table(["From", "To", "Crossings", f"Over {ALLOWANCE:.0f} ps", "Nets over",
                 "Largest (ps)", "Worst slack over (ps)"], rows)
    print()
    print(f"The {min(len(over), SHOWN_CROSSINGS)} longest crossings over {ALLOWANCE:.0f} ps:")
    for (out_pin, in_pin), (delay, slack) in sorted(over.items(), key=lambda item: -item[1][0])[
            :SHOWN_CROSSINGS]:
        print(f"  {delay:.1f} ps from `{out_pin}` to `{in_pin}`, setup slack {slack:+.1f} ps")
    for (out_pin, in_pin), value in sorted(nets.items()):
        if value is None:
            print(f"Not timed: `{out_pin}` to `{in_pin}`")

    if misses:
        print(f"pnr_top_report: FAIL, negative slack from global routes at {', '.join(misses)}",
              file=sys.stderr)
        return 1
    if over:
        print(f"pnr_top_report: {len(over)} crossings exceed the wire allowance, "
              "a finding for the port budget", file=sys.stderr)
    print("pnr_top_report: PASS, no negative slack from global routes", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())

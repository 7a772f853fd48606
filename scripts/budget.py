#!/usr/bin/env python3
# Unit port budgets of tlr_top

import argparse
import os
import re
import shlex
import sys
from collections import defaultdict

PERIOD = 1875.0
TOP_SHARE = 0.30
TOP_INPUT = TOP_SHARE * PERIOD
TOP_OUTPUT = PERIOD - TOP_SHARE * PERIOD
WIRE = 60.0
MARGIN = 50.0
ROUNDING = 0.1
BIT = re.compile(r"\[\d+\]$")
ROW = re.compile(r"set unit_budget\((\w+),(input|output),(\w+)\) (\d+\.\d)(  ;# no path)?$")


class GraphError(Exception):
    pass


def bus(name):
    return BIT.sub("", name)


def read_graph(path):
    units = {}
    pins = []
    top_ports = {}
    reg_out = {}
    in_reg = {}
    in_out = {}
    with open(path) as graph:
        for number, line in enumerate(graph, 1):
            fields = line.split()
            kind = fields[0] if fields else ""
            if kind == "unit" and len(fields) == 3:
                units[fields[1]] = fields[2].split("$")[0]
            elif kind == "pin" and len(fields) == 5:
                pins.append(fields[1:])
            elif kind == "top" and len(fields) == 3:
                top_ports[bus(fields[2])] = fields[1]
            elif kind == "reg_out" and len(fields) == 4:
                reg_out[(fields[1], fields[2])] = float(fields[3])
            elif kind == "in_reg" and len(fields) == 4:
                in_reg[(fields[1], fields[2])] = float(fields[3])
            elif kind == "in_out" and len(fields) == 5:
                in_out[(fields[1], fields[2], fields[3])] = float(fields[4])
            else:
                raise GraphError(f"{path}:{number}: unparsed line {line.rstrip()!r}")
    if not units:
        raise GraphError(f"{path}: no units")
    return units, pins, top_ports, reg_out, in_reg, in_out


def read_table(path):
    rows = {}
    with open(path) as table:
        for number, line in enumerate(table, 1):
            text = line.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = ROW.match(text)
            if not match:
                raise GraphError(f"{path}:{number}: unparsed line {text!r}")
            module, direction, port, delay, no_path = match.groups()
            rows[(module, direction, port)] = (float(delay), no_path is not None)
    return rows


class Net:
    def __init__(self, name):
        self.name = name
        self.driver = None
        self.loads = []
        self.top_input = False
        self.top_output = False
        self.fixed = None

    def wire(self, allowance):
        return 0.0 if self.top_input else allowance


def build_nets(pins, top_ports):
    nets = {}
    port_net = {}

    # Map every unit port bus to one top-level net bus
    for instance, direction, port, net_bit in pins:
        key = (instance, bus(port))
        net_name = bus(net_bit) if net_bit != "-" else f"{instance}/{bus(port)}"
        if port_net.setdefault(key, (direction, net_name)) != (direction, net_name):
            raise GraphError(f"{instance}/{bus(port)} spans more than one net")
    for (instance, port), (direction, net_name) in port_net.items():
        net = nets.setdefault(net_name, Net(net_name))
        if direction == "output":
            if net.driver is not None:
                raise GraphError(f"net {net_name} has two drivers")
            net.driver = (instance, port)
        elif direction == "input":
            net.loads.append((instance, port))
        else:
            raise GraphError(f"{instance}/{port} has direction {direction}")

    # Mark the nets on the top's own ports
    for name, direction in top_ports.items():
        if name not in nets:
            continue
        if direction == "input":
            nets[name].top_input = True
        else:
            nets[name].top_output = True
    for net in nets.values():
        if net.driver is None and not net.top_input:
            raise GraphError(f"net {net.name} has no driver")
    return nets, port_net


class Budget:
    def __init__(self, nets, port_net, reg_out, in_reg, in_out, allowance, margin):
        self.nets = nets
        self.allowance = allowance
        self.margin = margin
        self.net_of = {key: net for key, (_, net) in port_net.items()}
        self.starts = defaultdict(list)
        self.ends = defaultdict(list)
        self.forward = defaultdict(list)
        self.backward = defaultdict(list)

        # Place every segment at its synthesized delay plus the margin
        for (instance, port), delay in reg_out.items():
            self.starts[self.net_of[(instance, port)]].append((instance, delay + margin))
        for (instance, port), delay in in_reg.items():
            self.ends[self.net_of[(instance, port)]].append((instance, delay + margin))
        for (instance, source, target), delay in in_out.items():
            source_net = self.net_of[(instance, source)]
            target_net = self.net_of[(instance, target)]
            self.forward[source_net].append((target_net, instance, delay + margin))
            self.backward[target_net].append((source_net, instance, delay + margin))
        self.order = self.topological_order()

    def topological_order(self):
        order = []
        state = {}

        def visit(name, trail):
            if state.get(name) == "done":
                return
            if state.get(name) == "open":
                raise GraphError("combinational loop through " + " -> ".join(trail + [name]))
            state[name] = "open"
            for source, _, _ in self.backward[name]:
                visit(source, trail + [name])
            state[name] = "done"
            order.append(name)

        for name in sorted(self.nets):
            visit(name, [])
        return order

    def wire(self, name):
        return self.nets[name].wire(self.allowance)

    # Find the earliest and latest budget point of every net
    def window(self):
        early = {}
        late = {}
        free_early = {}
        free_late = {}
        for name in self.order:
            times = [delay for _, delay in self.starts[name]]
            times += [early[source] + self.wire(source) + delay
                      for source, _, delay in self.backward[name]]
            free_early[name] = max(times, default=0.0)
            fixed = self.nets[name].fixed
            early[name] = free_early[name] if fixed is None else fixed
        for name in reversed(self.order):
            times = [PERIOD - self.wire(name) - delay for _, delay in self.ends[name]]
            times += [late[target] - delay - self.wire(name)
                      for target, _, delay in self.forward[name]]
            if self.nets[name].top_output:
                times.append(TOP_OUTPUT)
            free_late[name] = min(times, default=PERIOD - self.wire(name))
            fixed = self.nets[name].fixed
            late[name] = free_late[name] if fixed is None else fixed
        return early, late, free_early, free_late

    # Trace the worst path through a net as segment delays between nets
    def worst_path(self, name, early, late):
        path = [name]
        start = 0.0
        current = name
        while True:
            choices = [(delay, None, delay) for _, delay in self.starts[current]]
            choices += [(early[source] + self.wire(source) + delay, source, delay)
                        for source, _, delay in self.backward[current]]
            if not choices:
                break
            _, source, delay = max(choices, key=lambda choice: choice[0])
            path.insert(0, delay)
            if source is None:
                break
            if self.nets[source].fixed is not None:
                start = self.nets[source].fixed + self.wire(source)
                break
            path.insert(0, source)
            current = source

        end = PERIOD - self.wire(name)
        current = name
        while True:
            choices = [(PERIOD - self.wire(current) - delay, None, delay)
                       for _, delay in self.ends[current]]
            choices += [(late[target] - delay - self.wire(current), target, delay)
                        for target, _, delay in self.forward[current]]
            bound = min((choice[0] for choice in choices), default=None)
            if self.nets[current].top_output and (bound is None or TOP_OUTPUT <= bound):
                end = TOP_OUTPUT
                break
            if bound is None:
                end = PERIOD - self.wire(current)
                break
            _, target, delay = min(choices, key=lambda choice: choice[0])
            path.append(delay)
            if target is None:
                end = PERIOD
                break
            if self.nets[target].fixed is not None:
                end = self.nets[target].fixed
                break
            path.append(target)
            current = target
        return start, path, end

    # Share the slack left after the margins among the segments by delay
    def assign(self, start, path, end):
        segments = [item for item in path if not isinstance(item, str)]
        wires = sum(self.wire(item) for item in path[:-1] if isinstance(item, str))
        total = sum(segments) - self.margin * len(segments)
        slack = end - start - sum(segments) - wires
        time = start
        for item in path:
            if isinstance(item, str):
                net = self.nets[item]
                if net.fixed is None:
                    net.fixed = round(time, 1)
                time = net.fixed + self.wire(item)
            else:
                share = (item - self.margin) / total if total > 0 else 1.0 / len(segments)
                time += item + slack * share

    def solve(self):
        while True:
            early, late, _, _ = self.window()
            open_nets = [name for name in self.order if self.nets[name].fixed is None]
            if not open_nets:
                return
            name = min(open_nets, key=lambda net: (late[net] - early[net], net))
            self.assign(*self.worst_path(name, early, late))


# Fix every net's point from the committed rows on it, but for the renewed ones
def keep_points(rows, renew, units, nets, port_net, allowance):
    instance_of = {module: instance for instance, module in units.items()}
    for key in renew:
        module, direction, port = key
        if key not in rows or port_net.get((instance_of.get(module), port), ("",))[0] != direction:
            raise GraphError(f"--renew {','.join(key)} names no committed row of a present port")
    points = defaultdict(list)
    for key, (delay, no_path) in sorted(rows.items()):
        module, direction, port = key
        found = port_net.get((instance_of.get(module), port))
        if no_path or key in renew or found is None or found[0] != direction:
            continue
        net = nets[found[1]]
        point = PERIOD - delay if direction == "output" else delay - net.wire(allowance)
        points[net.name].append((point, ",".join(key)))
    for name, kept in sorted(points.items()):
        net = nets[name]
        if net.fixed is not None:
            kept.append((net.fixed, "top input"))
        if max(kept)[0] - min(kept)[0] > ROUNDING / 2:
            rows_text = ", ".join(f"{text} at {point:.1f} ps" for point, text in kept)
            raise GraphError(f"the committed rows of net {name} disagree: {rows_text}")
        net.fixed = round(kept[0][0], 1)
    return set(points)


def main():
    parser = argparse.ArgumentParser(description="Derive unit port budgets from tlr_top's timing graph")
    parser.add_argument("graph")
    parser.add_argument("table")
    parser.add_argument("--wire", type=float, default=WIRE)
    parser.add_argument("--margin", type=float, default=MARGIN)
    parser.add_argument("--keep", action="store_true",
                        help="keep the point of every net that has a row in the table")
    parser.add_argument("--renew", action="append", default=[], metavar="UNIT,DIRECTION,PORT",
                        help="derive this row again although the table has it")
    args = parser.parse_args()
    renew = {tuple(key.split(",")) for key in args.renew}
    if renew and not args.keep:
        parser.error("--renew needs --keep")

    try:
        units, pins, top_ports, reg_out, in_reg, in_out = read_graph(args.graph)
        nets, port_net = build_nets(pins, top_ports)
        budget = Budget(nets, port_net, reg_out, in_reg, in_out, args.wire, args.margin)

        # Pin the top's inputs to its 30% budget, and hold its outputs to it
        for net in nets.values():
            if net.top_input:
                net.fixed = TOP_INPUT

        committed = read_table(args.table) if args.keep else {}
        kept = set()
        if args.keep:
            kept = keep_points(committed, renew, units, nets, port_net, args.wire)
            print(f"budget: kept the points of {len(kept)} nets from {args.table}")
    except (GraphError, KeyError, ValueError, OSError) as error:
        print(f"budget: FAIL, {error}")
        return 1

    # Report every net whose flat slack cannot cover its wire allowances and margins
    early, late, free_early, free_late = budget.window()
    short = []
    flat = []
    print(f"budget: {len(units)} units, {len(nets)} nets, wire allowance {args.wire:g} ps, "
          f"segment margin {args.margin:g} ps")
    for name in budget.order:
        net = nets[name]
        if net.fixed is None:
            slack = late[name] - early[name]
        else:
            slack = min(free_late[name] - net.fixed, net.fixed - free_early[name])
        flat.append((slack, name))
        if slack < 0:
            short.append((slack, name))
    flat.sort()
    print("budget: tightest nets (flat slack after wire allowances and margins, ps)")
    for slack, name in flat[:8]:
        print(f"budget:   {slack:+8.1f}  {name}")
    budget.solve()

    # Check every segment against its synthesized delay
    margins = []
    for (instance, port), delay in reg_out.items():
        net = nets[budget.net_of[(instance, port)]]
        margins.append((net.fixed - delay, f"{units[instance]} register to {port}"))
    for (instance, port), delay in in_reg.items():
        net = nets[budget.net_of[(instance, port)]]
        allowed = PERIOD - net.fixed - net.wire(args.wire)
        margins.append((allowed - delay, f"{units[instance]} {port} to register"))
    for (instance, source, target), delay in in_out.items():
        source_net = nets[budget.net_of[(instance, source)]]
        target_net = nets[budget.net_of[(instance, target)]]
        allowed = target_net.fixed - source_net.fixed - source_net.wire(args.wire)
        margins.append((allowed - delay, f"{units[instance]} {source} to {target}"))
    margins.sort()
    print("budget: tightest unit segments (budget less synthesized delay, ps)")
    for margin, text in margins[:8]:
        print(f"budget:   {margin:+8.1f}  {text}")

    # Allow for the table's rounding of both ends of a segment to 0.1 ps
    thin = [(margin, text) for margin, text in margins if margin < args.margin - ROUNDING]

    rows = write_table(args, units, nets, port_net, reg_out, in_reg, in_out)
    print(f"budget: wrote {args.table}")

    # List the rows that differ from the kept table
    if args.keep:
        for key in sorted(set(rows) | set(committed)):
            old_text, new_text = (row_text(table.get(key)) for table in (committed, rows))
            if old_text != new_text:
                print(f"budget: row {','.join(key)} changed from {old_text} to {new_text}")

    for slack, name in sorted(short):
        cure = "at its kept point" if name in kept else "which needs an RTL change"
        print(f"budget: FAIL, net {name} has {slack:+.1f} ps of flat slack after its "
              f"{args.wire:g} ps wire allowances and {args.margin:g} ps segment margins, {cure}")
    for margin, text in thin:
        print(f"budget: FAIL, segment {text} has {margin:+.1f} ps over its synthesized delay, "
              f"less than the {args.margin:g} ps margin")
    if short or thin:
        return 1
    print("budget: every unit-to-unit net covers its wire allowances and segment margins")
    return 0


def row_text(row):
    if row is None:
        return "none"
    delay, no_path = row
    return f"{delay:.1f} (no path)" if no_path else f"{delay:.1f}"


def write_table(args, units, nets, port_net, reg_out, in_reg, in_out):
    has_path = set()
    for (instance, port) in list(reg_out) + list(in_reg):
        has_path.add((instance, port))
    for (instance, source, target) in in_out:
        has_path.add((instance, source))
        has_path.add((instance, target))
    default = TOP_SHARE * PERIOD
    options = []
    if args.keep:
        options.append("--keep")
    for key in args.renew:
        options += ["--renew", key]
    if args.wire != WIRE:
        options += ["--wire", f"{args.wire:g}"]
    if args.margin != MARGIN:
        options += ["--margin", f"{args.margin:g}"]
    command = "make budget"
    if options:
        command += " BUDGET_OPTIONS=" + shlex.quote(" ".join(options))

    rows = {}
    lines = [
        "# Generated by scripts/budget.py (make budget) from the synthesized timing",
        "# of tlr_top with its units kept. Do not edit.",
        f"# Written by {command}",
        f"# Wire allowance {args.wire:g} ps per unit-to-unit net, margin {args.margin:g} ps",
        f"# per unit segment, {default:g} ps on a port with no path in its unit.",
    ]
    for instance in sorted(units, key=lambda name: units[name]):
        module = units[instance]
        lines += ["", f"# {module}"]
        ports = sorted((direction, port, net_name)
                       for (unit, port), (direction, net_name) in port_net.items()
                       if unit == instance)
        for direction, port, net_name in ports:
            net = nets[net_name]
            if (instance, port) not in has_path:
                delay = default
                note = "  ;# no path"
            elif direction == "output":
                delay = PERIOD - net.fixed
                note = ""
            else:
                delay = net.fixed + net.wire(args.wire)
                note = ""
            lines.append(f"set unit_budget({module},{direction},{port}) {delay:.1f}{note}")
            rows[(module, direction, port)] = (delay, bool(note))

    # Replace the table in one step, because a layout may be reading it
    partial = args.table + ".partial"
    with open(partial, "w") as table:
        table.write("\n".join(lines) + "\n")
    os.replace(partial, args.table)
    return rows


if __name__ == "__main__":
    sys.exit(main())

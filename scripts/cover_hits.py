#!/usr/bin/env python3
"""Cover point hits of the test plan's table"""

import collections
import pathlib
import re
import sys

from coverage_report import TableError, indent_of, read_points, read_table_rows

BENCH = "replay buffer bench"
SHOWN = 3


def test_name(path):
    return re.sub(r"_\d+$", "", path.stem)


def collect(build_dir):
    """Hits per (checker, label) and the tests that hit each"""
    hits = collections.defaultdict(int)
    tests = collections.defaultdict(set)
    sources = [(path, test_name(path)) for path in sorted((build_dir / "tb/coverage").glob("*.dat"))]
    sources += [(path, BENCH) for path in sorted((build_dir / "unit_rbuf/coverage").glob("*.dat"))]
    if not sources:
        sys.exit(f"cover_hits: no coverage files under {build_dir}")
    for path, name in sources:
        points, _ = read_points(path)
        for (kind, file_name, _, label, _), count in points.items():
            if kind != "v_user" or count == 0:
                continue
            key = (pathlib.Path(file_name).stem, label)
            hits[key] += count
            tests[key].add(name)
    return hits, tests


def hit_by(names):
    ordered = sorted(name for name in names if name != BENCH)
    items = [f"``{name}``" for name in ordered] + ([BENCH] if BENCH in names else [])
    if not items:
        return "-"
    if len(items) <= SHOWN:
        return ", ".join(items)
    return f"{', '.join(items[:SHOWN])} and {len(items) - SHOWN} more"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: cover_hits.py BUILD_DIR PLAN_FILE")
    build_dir = pathlib.Path(sys.argv[1])
    plan = pathlib.Path(sys.argv[2])
    hits, tests = collect(build_dir)
    lines = plan.read_text().split("\n")
    try:
        rows = read_table_rows(plan)
    except TableError as error:
        sys.exit(f"cover_hits: cover table of {plan}: {error}")
    header = [cell[1] for cell in rows[0]]
    hits_column = header.index("Hits")
    by_column = header.index("Hit by")

    # Rewrite the two cells of every row, last row first to keep the line numbers
    updated = 0
    for row in reversed(rows[1:]):
        names = [re.fullmatch(r"``(\w+)``", cell[1]) for cell in row[:2]]
        if len(row) != len(header) or not all(names):
            sys.exit(f"cover_hits: row on line {row[0][0]} of {plan} is not a cover point")
        key = (names[1][1], names[0][1])
        for column, value in ((by_column, hit_by(tests[key])),
                              (hits_column, f"{hits[key]:,}" if hits[key] else "-")):
            first, _, last = row[column]
            indent = " " * indent_of(lines[first - 1])
            lines[first - 1:last] = [f"{indent}- {value}"]
        updated += 1
    plan.write_text("\n".join(lines))
    print(f"cover_hits: {updated} rows of {plan} rewritten from {build_dir}")


if __name__ == "__main__":
    main()

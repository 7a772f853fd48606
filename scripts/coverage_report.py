#!/usr/bin/env python3
"""Line, branch and cover point summary of a merged Verilator coverage file"""

import collections
import pathlib
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    points = collections.defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(open(path), 1):
        text = text.rstrip("\n")
        if not text.startswith("C "):
            continue
        match = pattern.match(text)
        if not match:
            sys.exit(f"coverage_report: unparsed line {number} of {path}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        kind = fields.get("page", "").split("/")[0]
        key = (kind, fields["f"], int(fields["l"]), fields.get("o", ""), fields.get("n", ""))
        points[key] += int(match.group(2))
        spans[key] = fields.get("S", "")
    return points, spans


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    exclusions = {}
    problems = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4 or len(parts[3]) < 20:
            problems.append(f"exclusion on line {number} has no reason: {text}")
            continue
        file_name, line, arm, reason = parts
        exclusions[(file_name, int(line), arm)] = reason
    return exclusions, problems


def declared_covers(folder):
    names = set()
    for path in sorted(pathlib.Path(folder).glob("*.sv")):
        for text in open(path):
            match = re.match(r"\s*(c_\w+)\s*:\s*$", text)
            if match:
                names.add((path.name, match.group(1)))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: coverage_report.py MERGED_DAT EXCLUSIONS CHECKER_FOLDER")
    points, spans = read_points(sys.argv[1])
    exclusions, problems = read_exclusions(sys.argv[2])
    failures = list(problems)

    # Sum line and branch points of rtl/ per unit, instances merged
    units = collections.defaultdict(lambda: {"lines": {}, "arms": [0, 0]})
    used = set()
    for key, count in sorted(points.items()):
        kind, file_name, line, arm, _ = key
        if kind not in ("v_line", "v_branch") or not file_name.startswith("rtl/"):
            continue
        unit = units[file_name]
        exclusion = (file_name, line, arm)
        if exclusion in exclusions:
            used.add(exclusion)
            if count:
                failures.append(f"excluded point {file_name}:{line} {arm} was hit {count} times")
            continue
        for source_line in span_lines(spans[key]):
            unit["lines"][source_line] = unit["lines"].get(source_line, False) or count > 0
        if arm in ARMS:
            unit["arms"][0] += 1
            unit["arms"][1] += count > 0
    for exclusion in sorted(set(exclusions) - used):
        failures.append("exclusion matches no coverage point: {}:{} {}".format(*exclusion))

    # Print the unit table
    rtl_files = sorted(str(path) for path in pathlib.Path("rtl").glob("*.v"))
    print("Line and branch coverage of rtl/, both instances and both benches merged")
    print()
    print(f"{'unit':24s} {'lines':>9s} {'%':>6s} {'branches':>9s} {'%':>6s}")
    total = [0, 0, 0, 0]
    misses = []
    for file_name in rtl_files:
        unit = units.get(file_name)
        if not unit or not unit["lines"]:
            print(f"{file_name:24s} {'no points (no procedural code)':>33s}")
            continue
        lines = unit["lines"]
        line_hit = sum(lines.values())
        arms, arm_hit = unit["arms"]
        total = [total[0] + line_hit, total[1] + len(lines), total[2] + arm_hit, total[3] + arms]
        line_percent = percent(line_hit, len(lines))
        print(f"{file_name:24s} {line_hit:4d}/{len(lines):<4d} {line_percent:6.1f} "
              f"{arm_hit:4d}/{arms:<4d} {percent(arm_hit, arms):6.1f}")
        misses += [f"{file_name}:{line}" for line, hit in sorted(lines.items()) if not hit]
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':24s} {total[0]:4d}/{total[1]:<4d} {line_total:6.1f} "
          f"{total[2]:4d}/{total[3]:<4d} {branch_total:6.1f}")
    print()
    for key, count in sorted(points.items()):
        kind, file_name, line, arm, _ = key
        if (kind in ("v_line", "v_branch") and file_name.startswith("rtl/") and arm in ARMS
                and not count and (file_name, line, arm) not in exclusions):
            print(f"branch not taken: {file_name}:{line} {arm}")
    for miss in misses:
        print(f"line not run: {miss}")
    print(f"{len(exclusions)} exclusions, listed in the exclusions file with their reasons")
    if line_total < LINE_TARGET:
        failures.append(f"line coverage {line_total:.1f}% below {LINE_TARGET}%")
    if branch_total < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_total:.1f}% below {BRANCH_TARGET}%")

    # Print the cover points, instances merged
    covers = collections.defaultdict(int)
    for (kind, file_name, line, label, _), count in points.items():
        if kind == "v_user":
            covers[(pathlib.Path(file_name).name, label)] += count
    print()
    print(f"{'cover point':34s} {'checker':22s} {'hits':>9s}")
    for (checker, label), count in sorted(covers.items()):
        print(f"{label:34s} {checker:22s} {count:9d}")
        if count == 0:
            failures.append(f"cover point {label} in {checker} not hit")
    for checker, label in sorted(declared_covers(sys.argv[3]) - set(covers)):
        failures.append(f"cover point {label} in {checker} left no record")
    print(f"{len(covers)} cover points")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage report: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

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


def strip_comments(text):
    """Blank out // and /* */ comments, keeping line breaks"""
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text,
                  flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def declared_covers(folder):
    """Labelled cover statements of every checker, as (checker, label), and problems"""
    names = set()
    problems = []
    for path in sorted(pathlib.Path(folder).glob("*.sv")):
        text = strip_comments(path.read_text())
        for match in re.finditer(r"\b(\w+)\s*:\s*cover\s+(?:property|sequence)\b", text):
            names.add((path.stem, match.group(1)))
        for match in re.finditer(r"\bcover\s+(?:property|sequence)\b", text):
            before = text[:match.start()].rstrip()
            if not re.search(r"\b\w+\s*:$", before):
                line = text.count("\n", 0, match.start()) + 1
                problems.append(f"{path}:{line}: cover statement without a label")
    return names, problems


COVER_ANCHOR = "Cover points are SVA ``cover property`` statements"
COVER_CELLS = {
    "Cover point": (r"``(\w+)``", "one ``name``"),
    "Checker": (r"``(\w+)``", "one ``name``"),
    "Hits": (r"(\d{1,3}(?:,\d{3})*|-)", "a count or -"),
}
UNDERLINE = re.compile(r"([=\-~^\"'`#*+])\1{2,}")


class TableError(Exception):
    """A cover table that cannot be read, with the line it stopped at"""


def indent_of(text):
    return len(text) - len(text.lstrip(" "))


def read_table_rows(path):
    """Rows of the test plan's cover table, as lists of [first line, text, last line] cells"""
    lines = pathlib.Path(path).read_text().expandtabs(8).split("\n") + [""]
    anchors = [number for number, text in enumerate(lines) if COVER_ANCHOR in text]
    if len(anchors) != 1:
        raise TableError(f"found {len(anchors)} lines with {COVER_ANCHOR!r}, not one")

    # Find the list-table of the anchor's section
    start = anchors[0]
    while not re.match(r" *\.\. list-table::", lines[start]):
        start += 1
        if start == len(lines) or UNDERLINE.fullmatch(lines[start].strip()):
            raise TableError(f"line {anchors[0] + 1}: no list-table follows in the same section")
    directive = indent_of(lines[start])

    # Read the options up to the blank line
    number = start + 1
    while lines[number].strip() and indent_of(lines[number]) > directive:
        if not re.fullmatch(r" *:[\w-]+:( .*)?", lines[number]):
            raise TableError(f"line {number + 1}: not an option: {lines[number].strip()!r}")
        number += 1
    if lines[number].strip() or ":header-rows: 1" not in map(str.strip, lines[start + 1:number]):
        raise TableError(f"line {start + 1}: expected :header-rows: 1 and a blank line after "
                         f"the options")

    # Split the two-level bullet list into rows of cells
    rows = []
    bullet = None
    for number in range(number, len(lines)):
        text = lines[number].rstrip()
        if not text:
            continue
        column = indent_of(text)
        if column <= directive:
            break
        bullet = bullet or column
        if column == bullet and re.match(r"\* -( |$)", text[column:]):
            rows.append([[number + 1, text[column + 3:].strip(), number + 1]])
        elif column == bullet + 2 and re.match(r"-( |$)", text[column:]) and rows:
            rows[-1].append([number + 1, text[column + 1:].strip(), number + 1])
        elif column >= bullet + 4 and rows:
            rows[-1][-1][1] = f"{rows[-1][-1][1]} {text.strip()}".strip()
            rows[-1][-1][2] = number + 1
        else:
            raise TableError(f"line {number + 1}: not a row, cell or cell continuation: "
                             f"{text.strip()!r}")
    if not rows:
        raise TableError(f"line {start + 1}: the list-table has no rows")
    return rows


def read_cover_table(path):
    """Cover points of the test plan's table, as {(checker, label): (line, recorded hits)}"""
    rows = read_table_rows(path)

    # Check the cells of every row against the header
    header = [cell[1] for cell in rows[0]]
    missing = [name for name in COVER_CELLS if name not in header]
    if missing:
        raise TableError(f"line {rows[0][0][0]}: header row lacks column(s) {', '.join(missing)}")
    table = {}
    for row in rows[1:]:
        if len(row) != len(header):
            raise TableError(f"line {row[0][0]}: row has {len(row)} cells, the header "
                             f"{len(header)}")
        values = []
        for name, (pattern, form) in COVER_CELLS.items():
            line, text, _ = row[header.index(name)]
            match = re.fullmatch(pattern, text)
            if not match:
                raise TableError(f"line {line}: {name.lower()} cell is not {form}: {text!r}")
            values.append(match[1])
        point, checker, hits = values
        if (checker, point) in table:
            raise TableError(f"line {row[0][0]}: {point} of {checker} listed twice (first on "
                             f"line {table[(checker, point)][0]})")
        table[(checker, point)] = (row[0][0], hits)
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: coverage_report.py MERGED_DAT EXCLUSIONS CHECKER_FOLDER TEST_PLAN_RST")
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

    # Take the cover points from the test plan's table and match them with the checkers
    plan_file = sys.argv[4]
    declared, cover_problems = declared_covers(sys.argv[3])
    failures += cover_problems
    try:
        plan = read_cover_table(plan_file)
    except TableError as error:
        plan = None
        failures.append(f"cover table of {plan_file}: {error}")
    if plan is not None:
        checkers_of = collections.defaultdict(list)
        for checker, label in declared:
            checkers_of[label].append(checker)
        for checker, label in sorted(set(plan) - declared):
            elsewhere = sorted(checkers_of[label])
            where = (f"declared in {', '.join(elsewhere)}, not in {checker}" if elsewhere else
                     "declared in no checker")
            failures.append(f"cover point {label} of {checker} in the cover table (line "
                            f"{plan[(checker, label)][0]} of {plan_file}) is {where}")
        for checker, label in sorted(declared - set(plan)):
            failures.append(f"cover point {label} declared in {checker} is not in the cover table "
                            f"of {plan_file}")
        print()
        print(f"cover table of {plan_file}: {len(plan)} points, {len(declared)} declared in "
              f"{sys.argv[3]}, {len(set(plan) & declared)} in both")

    # Print the cover points of the table, instances merged, with the table's recorded hits
    covers = collections.defaultdict(int)
    for (kind, file_name, line, label, _), count in points.items():
        if kind == "v_user":
            covers[(pathlib.Path(file_name).stem, label)] += count
    listed = sorted(plan) if plan is not None else sorted(declared)
    print()
    print(f"{'cover point':34s} {'checker':22s} {'hits':>9s} {'plan':>9s}")
    for checker, label in listed:
        recorded = plan[(checker, label)][1] if plan is not None else "?"
        if (checker, label) not in covers:
            print(f"{label:34s} {checker:22s} {'no record':>9s} {recorded:>9s}")
            if (checker, label) in declared:
                failures.append(f"cover point {label} in {checker} left no record")
            continue
        count = covers[(checker, label)]
        print(f"{label:34s} {checker:22s} {count:9d} {recorded:>9s}")
        if count == 0:
            failures.append(f"cover point {label} in {checker} not hit")
    for checker, label in sorted(set(covers) - set(listed) - declared):
        failures.append(f"cover point {label} in {checker} was recorded but is not in the cover "
                        f"table")
    hit = sum(1 for key in listed if covers.get(key, 0) > 0)
    source = "the test plan's cover table" if plan is not None else "the checkers"
    print(f"{hit} of {len(listed)} cover points of {source} hit")

    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage report: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

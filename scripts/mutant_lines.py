#!/usr/bin/env python3
# Mutant line resolution
#
# Usage: mutant_lines.py [ID ...]
#        mutant_lines.py --anchor FILE LINE
import sys
from pathlib import Path

root = Path(__file__).resolve().parent.parent
table = root / "dv" / "mutants" / "mutants.tsv"


def fail(message):
    print(f"mutant_lines: FAIL, {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(file):
    path = root / file
    if not path.is_file():
        fail(f"{file} does not exist")
    return path.read_text().split("\n")


# Find a row's line. Old text on more than one line needs the row's anchor,
# because the nearest match to the drawn number moves with unrelated edits.
def resolve(row_id, file, old, anchor):
    lines = read_lines(file)
    matches = [n for n, text in enumerate(lines, 1) if text.lstrip() == old]
    if not matches:
        return "gone", None
    if not anchor:
        if len(matches) > 1:
            return None, f"{row_id} matches lines {', '.join(map(str, matches))} of {file} and gives no anchor"
        return matches[0], None

    # Take the first match below the anchor's one line
    hits = [n for n, text in enumerate(lines, 1) if anchor in text]
    if len(hits) != 1:
        return None, f"{row_id} anchor '{anchor}' is on {len(hits)} lines of {file}, not one"
    below = [n for n in matches if n > hits[0]]
    if not below:
        return None, f"{row_id} has no match below its anchor on line {hits[0]} of {file}"
    return below[0], None


def anchor_for(file, line):
    lines = read_lines(file)
    old = lines[line - 1].lstrip()
    if sum(text.lstrip() == old for text in lines) == 1:
        return ""

    # Walk up to the nearest line whose text is on no other line
    for number in range(line - 1, 0, -1):
        text = lines[number - 1].strip()
        if lines[number - 1].lstrip() == old:
            break
        if text and sum(text in other for other in lines) == 1:
            return text
    fail(f"no anchor separates {file}:{line} from the lines above it with the same text")


def main(args):
    if args[:1] == ["--anchor"]:
        if len(args) != 3:
            fail("--anchor takes FILE LINE")
        print(anchor_for(args[1], int(args[2])))
        return

    # Resolve every row, so that a clash is found whichever rows are selected
    if not table.is_file():
        fail(f"no table at {table}")
    rows = []
    for text in table.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) not in (7, 8):
            fail(f"row '{fields[0]}' has {len(fields)} fields, not 7 or 8")
        rows.append(fields)
    ids = [fields[0] for fields in rows]
    errors = [f"{row_id} is the id of {ids.count(row_id)} rows" for row_id in sorted(set(ids)) if ids.count(row_id) > 1]
    resolved = {}
    owner = {}
    for fields in rows:
        row_id, file, old = fields[0], fields[1], fields[4]
        anchor = fields[7] if len(fields) == 8 else ""
        line, error = resolve(row_id, file, old, anchor)
        if error:
            errors.append(error)
            continue
        resolved[row_id] = (file, line)
        if line != "gone":
            if (file, line) in owner:
                errors.append(f"{owner[(file, line)]} and {row_id} both resolve to {file}:{line}")
            owner.setdefault((file, line), row_id)

    for error in errors:
        print(f"mutant_lines: FAIL, {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    for row_id in args:
        if row_id not in resolved:
            fail(f"no row {row_id}")
    for row_id, (file, line) in resolved.items():
        if not args or row_id in args:
            print(f"{row_id}\t{file}\t{line}")


main(sys.argv[1:])

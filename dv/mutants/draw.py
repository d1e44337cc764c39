#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.csv, adding rows and never replacing them."""

import argparse
import csv
import hashlib
import io
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/table.csv")
HEADER_NOTE = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh applies to a copy",
    "# of the tree under build/mutants/<id>/, never to rtl/. The named test must fail on it.",
    "# active: 1 runs in CI, 0 waits for the unit's own tests, waived needs a reason in note, and",
    "# equivalent is proved again in every run from dv/mutants/equivalence/mutant_<id>.sby or .eqy.",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "active", "note"]
UNITS = ["ptc", "host", "cal", "bg", "strm", "hdr", "pay", "csum", "stage", "mac", "stat", "rx", "replay"]

CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|==|!=|&&|\|\||\bunique\b|\bpriority\b")
STATEMENT_WORDS = ("if", "else", "end", "case", "unique", "priority", "default", "return", "begin")
DECIMAL = re.compile(r"(\d+)'d(\d+)\b")
PLUS_MINUS = re.compile(r"(?<=[\w)\]]) ([+-]) (?=[\w(])")
COMPARE = re.compile(r"(?<![<>=!])(<|<=|>|>=)(?![<>=])")
IF_CONDITION = re.compile(r"\bif\s*\((.*)\)\s*(begin)?\s*$")
CAST_WIDTH = re.compile(r"\([^()]*\)'")
CASE_LABEL = re.compile(r"^\s*[\w']+\s*:(?!:)\s*")


def masked(text):
    """The text with cast widths such as (W + 1)' blanked, so no operator inside one is drawn."""
    return CAST_WIDTH.sub(lambda match: "#" * len(match.group(0)), text)


def assignment_end(code):
    """Where the right-hand side starts, after the first = or <= outside brackets, or 0."""
    label = CASE_LABEL.match(code)
    if label:
        rest = assignment_end(code[label.end():])
        return label.end() + rest if rest else 0
    words = code.split()
    if not words or words[0].rstrip("(:") in STATEMENT_WORDS:
        return 0
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and code[index + 1: index + 2] != "=":
            if code[index - 1] not in "=!>":
                return index + 1
    return 0


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def operators_for(text, in_reset, assign_end):
    """Every fault the fixed operator list gives for one line, in a fixed order."""
    faults = []
    head, body = text[:assign_end], text[assign_end:]

    def swap(name, old, new):
        if old in body:
            faults.append((name, head + body.replace(old, new, 1)))

    swap("eq", "==", "!=")
    swap("ne", "!=", "==")
    swap("and", "&&", "||")
    swap("or", "||", "&&")
    match = COMPARE.search(masked(body))
    if match:
        flip = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        faults.append(("compare", head + body[: match.start()] + flip + body[match.end():]))
    match = PLUS_MINUS.search(masked(body))
    if match:
        flip = "-" if match.group(1) == "+" else "+"
        faults.append(("arith", head + body[: match.start(1)] + flip + body[match.end(1):]))
    match = IF_CONDITION.search(text)
    if match and balanced(text) and not re.search(r"!\s*rst", match.group(1)):
        condition = match.group(1)
        faults.append(("invert", text.replace(f"({condition})", f"(!({condition}))", 1)))
    match = DECIMAL.search(masked(body))
    if match:
        size, value = match.groups()
        bumped = (int(value) + 1) % (1 << int(size))
        faults.append(("constant", head + body[: match.start()] + f"{size}'d{bumped}" + body[match.end():]))
    if in_reset and assign_end:
        indent = text[: len(text) - len(text.lstrip())]
        faults.append(("reset", indent + ";"))
    return faults


def changed_lines(path, revision):
    """Numbers of the lines added or changed since a revision, or None for a file new since then."""
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def candidates(unit, revision=None):
    """(file, line number, text, is control, faults) for every line of a unit that can take a fault."""
    found = []
    for path in sorted(pathlib.Path(f"rtl/{unit}").glob("*.sv")):
        wanted = changed_lines(path, revision) if revision else None
        in_checks = False
        in_typedef = False
        reset_depth = None
        depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            text = raw.rstrip()
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            if stripped.startswith("typedef") and ";" not in stripped:
                in_typedef = True
            if in_typedef:
                in_typedef = "}" not in stripped
                continue
            opens = len(re.findall(r"\bbegin\b", code))
            closes = len(re.findall(r"\bend\b", code))
            if re.search(r"\bif\s*\(\s*!\s*rst\w*\s*\)", code):
                reset_depth = depth
            elif reset_depth is not None and depth - closes <= reset_depth:
                reset_depth = None
            in_reset = reset_depth is not None and not re.search(r"\bif\b", code)
            depth += opens - closes
            if not stripped or stripped.startswith(("localparam", "parameter", "input", "output",
                                                    "logic", "typedef", "import", "module", "`",
                                                    "for ", "for(")):
                continue
            if revision and wanted is not None and number not in wanted:
                continue
            faults = operators_for(code.rstrip(), in_reset, assignment_end(code))
            if faults:
                control = bool(CONTROL.search(code)) or in_reset
                found.append((str(path), number, code.rstrip(), control, faults))
    return found


def shuffled(items, seed):
    """Order the items with shuf on a random source expanded from the seed, so every draw repeats.

    A source of one repeated word gives shuf nearly the same choice at every step, which leaves
    the lines in long runs of one file, so the source is a hash chain of the seed instead.
    """
    text = "".join(f"{index}\n" for index in range(len(items)))
    source = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(65536))
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={random_source.name}"],
            input=text, capture_output=True, text=True, check=True,
        )
    return [items[int(index)] for index in result.stdout.split()]


def pick(faults, path, number, seed):
    digest = hashlib.sha256(f"{seed}:{path}:{number}".encode()).digest()
    return faults[int.from_bytes(digest[:4], "big") % len(faults)]


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(lines))))


def write_table(rows):
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    TABLE.write_text("\n".join(HEADER_NOTE) + "\n" + buffer.getvalue())


def main():
    parser = argparse.ArgumentParser(description="add mutant rows to the table")
    parser.add_argument("--count", type=int, default=30, help="rows to add, half in control logic")
    parser.add_argument("--seed", default="1", help="word from which shuf's random source is expanded")
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("--control", action="store_true", help="draw every row from control logic")
    parser.add_argument("--test", nargs="+", default=[], metavar="UNIT=TEST",
                        help="test named for a unit's rows, where it differs from the unit")
    parser.add_argument("--active", default="0", help="active value of the added rows")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.test)

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1

    pool = []
    for unit in args.units:
        if not pathlib.Path(f"rtl/{unit}").is_dir():
            print(f"rtl/{unit} does not exist, none drawn there")
            continue
        pool += [(unit,) + item for item in candidates(unit, args.changed_since)]
    pool = [item for item in shuffled(pool, args.seed) if (item[1], item[3]) not in taken]

    # a group too short for its half is filled from the other, in the same shuffled order
    control_pool = [item for item in pool if item[4]]
    data_pool = [item for item in pool if not item[4]]
    control_share = args.count if args.control else (args.count + 1) // 2
    control_share = max(control_share, args.count - len(data_pool))
    control = control_pool[:control_share]
    data = data_pool[: args.count - len(control)]
    if len(control) + len(data) < args.count:
        sys.exit(f"only {len(control)} control and {len(data)} data lines to draw from")

    for unit, path, number, old, _, faults in sorted(control + data, key=lambda item: (item[1], item[2])):
        _, new = pick(faults, path, number, args.seed)
        test = tests.get(unit, unit if pathlib.Path(f"dv/unit/{unit}/sim.f").exists() else "")
        rows.append({
            "id": str(next_id), "unit": unit, "file": path, "line": str(number),
            "old": old, "new": new, "test": test, "active": args.active, "note": "",
        })
        next_id += 1
    write_table(rows)
    print(f"{len(control)} control and {len(data)} data rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

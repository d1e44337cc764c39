#!/usr/bin/env python3
"""Apply one row of the mutant table to a copy of the tree."""

import argparse
import csv
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser(description="apply one mutant row to a copy of the tree")
    parser.add_argument("table")
    parser.add_argument("id")
    parser.add_argument("copy", help="root of the copy whose file is changed")
    parser.add_argument("--rename", metavar="SUFFIX",
                        help="also write mutant.sv beside the copy, its module renamed with SUFFIX")
    args = parser.parse_args()

    lines = [line for line in open(args.table) if not line.startswith("#")]
    row = next((row for row in csv.DictReader(lines) if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"row {args.id} is not in {args.table}")
    path = pathlib.Path(args.copy) / row["file"]
    if not path.exists():
        print(f"{row['file']} does not exist")
        sys.exit(2)

    # A line that moved with edits above it is followed to the nearest line with its text, and a
    # tie between two such lines leaves the row stale.
    text = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].split("//", 1)[0].rstrip() != row["old"]:
        found = sorted((abs(index - number), index) for index, line in enumerate(text)
                       if line.split("//", 1)[0].rstrip() == row["old"])
        if not found or (len(found) > 1 and found[0][0] == found[1][0]):
            print(f"{row['file']}:{row['line']} no longer reads as in the table "
                  f"({len(found)} lines with its text)")
            sys.exit(2)
        number = found[0][1]
    text[number] = row["new"]
    path.write_text("\n".join(text))
    print(f"{row['file']}:{number + 1}")

    if args.rename:
        module = re.compile(r"^(\s*module\s+)(\w+)")
        renamed = [module.sub(lambda match: match.group(1) + match.group(2) + args.rename, line)
                   for line in text]
        (pathlib.Path(args.copy) / "mutant.sv").write_text("\n".join(renamed))
    return 0


if __name__ == "__main__":
    sys.exit(main())

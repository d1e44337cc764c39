#!/usr/bin/env bash
# dv/mutants/run.sh --active | ID..
set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/table.csv
limit=${MUTANT_TIMEOUT:-900}

if [ ! -f "$table" ]; then
  echo "$table does not exist" >&2
  exit 1
fi
if [ $# -eq 0 ]; then
  echo "usage: $0 --active | ID.." >&2
  exit 1
fi

# rows as id, unit, file, line, test, active, one a line
select_rows() {
  python3 - "$table" "$@" <<'EOF'
import csv, sys
rows = list(csv.DictReader(line for line in open(sys.argv[1]) if not line.startswith("#")))
wanted = sys.argv[2:]
for row in rows:
    if wanted == ["--active"]:
        if row["active"] not in ("1", "waived", "equivalent"):
            continue
    elif row["id"] not in wanted:
        continue
    print("\t".join([row["id"], row["unit"], row["file"], row["line"], row["test"] or "-",
                     row["active"], row["note"] or "-"]))
EOF
}

# The line must still read as the table says, or the row is stale and nothing is applied.
apply_row() {
  python3 - "$table" "$1" "$2" <<'EOF'
import csv, pathlib, sys
table, wanted, copy = sys.argv[1:]
rows = csv.DictReader(line for line in open(table) if not line.startswith("#"))
row = next(row for row in rows if row["id"] == wanted)
path = pathlib.Path(copy) / row["file"]
if not path.exists():
    sys.exit(2)
lines = path.read_text().split("\n")
number = int(row["line"]) - 1
if number >= len(lines) or lines[number].split("//", 1)[0].rstrip() != row["old"]:
    sys.exit(2)
lines[number] = row["new"]
path.write_text("\n".join(lines))
EOF
}

rows=$(select_rows "$@")
if [ -z "$rows" ]; then
  echo "mutants: no row selected in $table"
  exit 1
fi

# each test must pass on the clean tree first, or its kills mean nothing
declare -A baseline
mkdir -p build/mutants
for test in $(cut -f5 <<<"$rows" | sort -u); do
  [ "$test" = "-" ] && continue
  if make --no-print-directory mutant-test TEST="$test" TEST_TIMEOUT="$limit" \
      >"build/mutants/baseline_$test.log" 2>&1; then
    baseline[$test]=pass
  else
    baseline[$test]=fail
    echo "baseline: $test fails without any mutant, see build/mutants/baseline_$test.log"
  fi
done

killed=0
other=0
while IFS=$'\t' read -r id unit file line test active note; do
  where="mutant $id ($unit, $file:$line)"
  if [ "$active" = "waived" ] || [ "$active" = "equivalent" ]; then
    echo "$where: $active, $note"
    continue
  fi
  if [ "$test" = "-" ]; then
    echo "$where: no test named in the table"
    other=$((other + 1))
    continue
  fi
  if [ "${baseline[$test]}" != pass ]; then
    echo "$where: not run, $test fails without the mutant"
    other=$((other + 1))
    continue
  fi

  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  if ! apply_row "$id" "$copy"; then
    echo "$where: stale, the line no longer reads as in the table"
    other=$((other + 1))
    continue
  fi

  if ! make -C "$copy" --no-print-directory mutant-build TEST="$test" >"$copy/build.log" 2>&1; then
    echo "$where: build error, not a kill ($copy/build.log)"
    other=$((other + 1))
    continue
  fi

  make -C "$copy" --no-print-directory mutant-test TEST="$test" TEST_TIMEOUT="$limit" \
    >"$copy/test.log" 2>&1
  if grep -q "timed out after" "$copy/test.log"; then
    echo "$where: time-out, not a kill ($copy/test.log)"
    other=$((other + 1))
  elif grep -q "^FAIL " "$copy/test.log"; then
    echo "$where: killed by $test"
    killed=$((killed + 1))
  elif grep -q "^[1-9][0-9]* passed, 0 failed$" "$copy/test.log"; then
    echo "$where: survived $test"
    other=$((other + 1))
  else
    echo "$where: no result from $test ($copy/test.log)"
    other=$((other + 1))
  fi
done <<<"$rows"

echo "$killed killed, $other not killed"
[ "$other" -eq 0 ]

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

rows=$(select_rows "$@")
if [ -z "$rows" ]; then
  echo "mutants: no row selected in $table"
  exit 1
fi

# MUTANT_JOBS rows at once, each test with the rest of JOBS
jobs=${MUTANT_JOBS:-1}
row_jobs=$(( ${JOBS:-1} / jobs ))
[ "$row_jobs" -ge 1 ] || row_jobs=1
export root table limit row_jobs

# each test must pass on the clean tree first, or its kills mean nothing
mkdir -p build/mutants/results
rm -f build/mutants/results/*
run_baseline() {
  if make --no-print-directory mutant-test TEST="$1" TEST_TIMEOUT="$limit" JOBS="$row_jobs" \
      BUILD="build/mutants/baseline_$1" \
      >"build/mutants/baseline_$1.log" 2>&1; then
    touch "build/mutants/results/baseline_$1"
  else
    echo "baseline: $1 fails without any mutant, see build/mutants/baseline_$1.log"
  fi
}
export -f run_baseline
awk -F '\t' '$5 != "-" && $6 != "waived" && $6 != "equivalent" {print $5}' <<<"$rows" | sort -u \
  | xargs -P "$jobs" -I{} bash -c 'run_baseline "$@"' run_baseline {}

# one row: its outcome and line go to build/mutants/results/<id>
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 test=$5 active=$6 note=$7
  local where="mutant $id ($unit, $file:$line)" copy=build/mutants/$id
  local result=build/mutants/results/$id
  if [ "$active" = "waived" ]; then
    printf 'waived\t%s: waived, %s\n' "$where" "$note" > "$result"
    return
  fi
  if [ "$active" = "equivalent" ]; then
    if bash dv/mutants/equivalence/prove.sh "$id" > "build/mutants/equivalence_$id.log" 2>&1; then
      printf 'equivalent\t%s: proved equivalent again by dv/mutants/equivalence/mutant_%s\n' \
        "$where" "$id" > "$result"
    else
      printf 'other\t%s: equivalence not proved, see build/mutants/equivalence_%s.log\n' \
        "$where" "$id" > "$result"
    fi
    return
  fi
  if [ "$test" = "-" ]; then
    printf 'other\t%s: no test named in the table\n' "$where" > "$result"
    return
  fi
  if [ ! -f "build/mutants/results/baseline_$test" ]; then
    printf 'other\t%s: not run, %s fails without the mutant\n' "$where" "$test" > "$result"
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  if ! python3 dv/mutants/apply.py "$table" "$id" "$copy" > /dev/null; then
    printf 'other\t%s: stale, the line no longer reads as in the table\n' "$where" > "$result"
    return
  fi

  if ! make -C "$copy" --no-print-directory mutant-build TEST="$test" JOBS="$row_jobs" \
      >"$copy/build.log" 2>&1; then
    printf 'other\t%s: build error, not a kill (%s/build.log)\n' "$where" "$copy" > "$result"
    return
  fi

  # the testbench's own cycle watchdog fails the test and counts as a kill, the wall clock does not
  make -C "$copy" --no-print-directory mutant-test TEST="$test" TEST_TIMEOUT="$limit" \
    JOBS="$row_jobs" >"$copy/test.log" 2>&1
  if grep -q "timed out after" "$copy/test.log"; then
    printf 'other\t%s: time-out, not a kill (%s/test.log)\n' "$where" "$copy" > "$result"
  elif grep -q "^FAIL " "$copy/test.log"; then
    printf 'killed\t%s: killed by %s\n' "$where" "$test" > "$result"
  elif grep -q "^[1-9][0-9]* passed, 0 failed$" "$copy/test.log"; then
    printf 'other\t%s: survived %s\n' "$where" "$test" > "$result"
  else
    printf 'other\t%s: no result from %s (%s/test.log)\n' "$where" "$test" "$copy" > "$result"
  fi
}
export -f run_row

tr '\t' '\n' <<<"$rows" | xargs -d '\n' -n 7 -P "$jobs" bash -c 'run_row "$@"' run_row

killed=0
equivalent=0
waived=0
other=0
while IFS=$'\t' read -r id _; do
  if [ ! -f "build/mutants/results/$id" ]; then
    echo "mutant $id: no result"
    other=$((other + 1))
    continue
  fi
  IFS=$'\t' read -r outcome text < "build/mutants/results/$id"
  echo "$text"
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done <<<"$rows"

echo "$killed killed, $equivalent proved equivalent, $waived waived, $other not killed"
if [ "$waived" -gt 2 ]; then
  echo "more than two rows are waived"
  other=$((other + 1))
fi
[ "$other" -eq 0 ]

#!/usr/bin/env bash
# dv/mutants/run.sh --active | ID..
set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/table.csv
limit=${MUTANT_TIMEOUT:-900}
out=${MUTANT_OUT:-build/mutants}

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
# the clean tree's images may come from the cache of the other test runs, which stays in place
baseline_cache=${MUTANT_SIM_CACHE:-$out/baseline_cache}
export root table limit row_jobs out baseline_cache

# each test must pass on the clean tree first, or its kills mean nothing
mkdir -p "$out/results"
rm -f "$out"/results/*
run_baseline() {
  if make --no-print-directory mutant-test TEST="$1" TEST_TIMEOUT="$limit" JOBS="$row_jobs" \
      BUILD="$out/baseline_$1" SIM_CACHE="$baseline_cache" \
      >"$out/baseline_$1.log" 2>&1; then
    touch "$out/results/baseline_$1"
  else
    echo "baseline: $1 fails without any mutant, see $out/baseline_$1.log"
  fi
}
export -f run_baseline

# a log kept after its copy is gone, cut to its head and tail when large
keep_log() {
  local from=$1 to=$2 lines
  [ -f "$from" ] || return 0
  lines=$(wc -l < "$from")
  if [ "$(stat -c %s "$from")" -le 262144 ]; then
    cp "$from" "$to"
  else
    {
      head -n 400 "$from"
      echo "... $((lines - 600)) lines left out ..."
      tail -n 200 "$from"
    } | cut -c 1-2000 > "$to"
  fi
}

# one row: its outcome and line go to $out/results/<id>, its logs to $out/logs/<id>
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 test=$5 active=$6 note=$7
  local where="mutant $id ($unit)" at="at $file:$line" copy=$out/$id
  local result=$out/results/$id logs=$out/logs/$id
  local failed verdicts timeouts seeds_file seeds seed runs
  local verdict_line='^FAIL .*: (exit status 1|last line is not TEST PASSED|capture check failed), log '
  rm -rf "$copy" "$logs"
  mkdir -p "$logs"
  if [ "$active" = "waived" ]; then
    printf 'waived\t%s: waived, %s, %s\n' "$where" "$note" "$at" > "$result"
    return
  fi
  if [ "$test" = "-" ] && [ "$active" != "equivalent" ]; then
    printf 'other\t%s: not killed (no result), no test named in the table, %s\n' "$where" "$at" \
      > "$result"
    return
  fi
  if [ "$active" != "equivalent" ] && [ ! -f "$out/results/baseline_$test" ]; then
    printf 'other\t%s: not killed (no result), %s fails without the mutant, %s\n' \
      "$where" "$test" "$at" > "$result"
    return
  fi

  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # the proof writes into the copy, so rows never share its folders
  if [ "$active" = "equivalent" ]; then
    if bash "$copy/dv/mutants/equivalence/prove.sh" "$id" > "$logs/equivalence.log" 2>&1; then
      printf 'equivalent\t%s: proved equivalent again by dv/mutants/equivalence/mutant_%s, %s\n' \
        "$where" "$id" "$at" > "$result"
    else
      printf 'other\t%s: equivalence not proved, %s, log %s/equivalence.log\n' \
        "$where" "$at" "$logs" > "$result"
    fi
    keep_log "$copy/build/mutants/equivalence/$id/proof.log" "$logs/proof.log"
    rm -rf "$copy"
    return
  fi

  if ! python3 dv/mutants/apply.py "$table" "$id" "$copy" > /dev/null; then
    printf 'other\t%s: not killed (no result), the line no longer reads as in the table, %s\n' \
      "$where" "$at" > "$result"
    rm -rf "$copy"
    return
  fi

  if ! make -C "$copy" --no-print-directory mutant-build TEST="$test" JOBS="$row_jobs" \
      >"$logs/build.log" 2>&1; then
    printf 'other\t%s: not killed (build error), the mutated copy does not compile, %s, log %s/build.log\n' \
      "$where" "$at" "$logs" > "$result"
    keep_log "$logs/build.log" "$logs/build.log.kept" && mv "$logs/build.log.kept" "$logs/build.log"
    rm -rf "$copy"
    return
  fi
  # the build check writes a log per seed, which a seed left unrun would otherwise keep
  rm -f "$copy"/build/mutant/*.log

  # The seeds run one at a time from the copy's seeds file, and a row stops at its first seed
  # that fails with a verdict while no seed before it ran out of time or ended without one. A
  # test without a seeds file runs all its seeds in one call.
  seeds_file=$copy/dv/unit/$test/seeds
  seeds=()
  if [ -f "$seeds_file" ]; then
    mapfile -t seeds < <(sed -e 's/#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "$seeds_file" \
      | grep -v '^$')
  fi
  [ "${#seeds[@]}" -gt 0 ] || seeds=("")
  : > "$logs/test.log"
  runs=0
  for seed in "${seeds[@]}"; do
    [ -z "$seed" ] || printf '%s\n' "$seed" > "$seeds_file"

    # the testbench's own cycle watchdog fails the test and counts as a kill, the wall clock does not
    make -C "$copy" --no-print-directory mutant-test TEST="$test" TEST_TIMEOUT="$limit" \
      JOBS="$row_jobs" >"$logs/seed.log" 2>&1
    cat "$logs/seed.log" >> "$logs/test.log"
    runs=$((runs + 1))
    failed=$(grep -c '^FAIL ' "$logs/test.log")
    verdicts=$(grep -c -E "$verdict_line" "$logs/test.log")
    [ "$failed" -gt 0 ] && [ "$failed" -eq "$verdicts" ] && break
  done
  rm -f "$logs/seed.log"
  for log in "$copy"/build/mutant/*.log; do
    [ -f "$log" ] && keep_log "$log" "$logs/$(basename "$log")"
  done
  rm -rf "$copy"

  # A failure counts only when the test gave a verdict. A simulator killed by a signal or the
  # wall clock gave none, so such a row stays not killed. The counts are those of the last seed
  # run, over the whole log.
  timeouts=$(grep -E '^FAIL .*: timed out after' "$logs/test.log" | sed 's/^FAIL *\(.*\): timed out after \([0-9]*\) s.*/\1/' \
    | paste -sd ',' | sed 's/,/, /g')
  if [ -n "$timeouts" ]; then
    printf 'other\t%s: not killed (time-out), %s ran past %s s, %s, logs in %s\n' \
      "$where" "$timeouts" "$limit" "$at" "$logs" > "$result"
  elif [ "$failed" -gt 0 ] && [ "$failed" -eq "$verdicts" ]; then
    printf 'killed\t%s: killed by %s, %s\n' "$where" "$test" "$at" > "$result"
  elif [ "$failed" -gt 0 ]; then
    printf 'other\t%s: not killed (no result), %s ended without a verdict, %s, logs in %s\n' \
      "$where" "$test" "$at" "$logs" > "$result"
  elif [ "$(grep -c "^[1-9][0-9]* passed, 0 failed$" "$logs/test.log")" -eq "$runs" ]; then
    printf 'other\t%s: not killed (survived), %s passes with the mutant, %s\n' \
      "$where" "$test" "$at" > "$result"
  else
    printf 'other\t%s: not killed (no result), %s printed no summary, %s, logs in %s\n' \
      "$where" "$test" "$at" "$logs" > "$result"
  fi
}
run_job() {
  if [ "$1" = "baseline" ]; then
    run_baseline "$2"
  else
    run_row "$@"
  fi
}
export -f keep_log run_row run_job

# The proofs need no baseline, so they share the first pass with the baselines and start first,
# being the longest jobs. The rows with a test wait for every baseline.
proof_rows=$(awk -F '\t' '$6 == "equivalent" || $6 == "waived"' <<<"$rows")
test_rows=$(awk -F '\t' '$6 != "equivalent" && $6 != "waived"' <<<"$rows")
{
  [ -z "$proof_rows" ] || tr '\t' '\n' <<<"$proof_rows"
  awk -F '\t' '$5 != "-" && $6 != "waived" && $6 != "equivalent" {print $5}' <<<"$rows" | sort -u \
    | sed 's/^/baseline\n/; s/$/\n-\n-\n-\n-\n-/'
} | xargs -r -d '\n' -n 7 -P "$jobs" bash -c 'run_job "$@"' run_job
[ -n "${MUTANT_SIM_CACHE:-}" ] || rm -rf "$baseline_cache"

[ -z "$test_rows" ] || tr '\t' '\n' <<<"$test_rows" \
  | xargs -r -d '\n' -n 7 -P "$jobs" bash -c 'run_job "$@"' run_job

killed=0
equivalent=0
waived=0
other=0
while IFS=$'\t' read -r id _; do
  if [ ! -f "$out/results/$id" ]; then
    echo "mutant $id: not killed (no result), the row wrote no outcome"
    other=$((other + 1))
    continue
  fi
  IFS=$'\t' read -r outcome text < "$out/results/$id"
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

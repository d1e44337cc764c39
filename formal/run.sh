#!/usr/bin/env bash
# SIM_CMD is the simulator command, with {filelist}, {seed} and {plusargs} filled in per twin.
# FORMAL_JOBS proofs run at once.
set -u

cd "$(dirname "$0")/.."
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-1}
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$out"
rm -f "$out"/*.result

# one proof task or simulation twin, whose result line goes to $out/<label>.result
run_proof() {
  local sby_file=$1 task=$2 label=$3
  local start seconds result mode depth how
  [ "$task" = "-" ] && task=""
  start=$(date +%s)
  timeout "$limit" sby -f -d "$out/$label" "$sby_file" $task > "$out/$label.log" 2>&1
  seconds=$(( $(date +%s) - start ))
  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$label.log" | tail -n 1)
  mode=$(sed -n 's/^mode \([a-z]*\).*/\1/p' "$out/$label/config.sby" 2>/dev/null | head -n 1)
  depth=$(sed -n 's/^depth \([0-9]*\).*/\1/p' "$out/$label/config.sby" 2>/dev/null | head -n 1)
  case $mode in
    prove)
      if grep -q "successful proof by k-induction" "$out/$label.log"; then
        how="proved by k-induction"
      else
        how="proved by pdr"
      fi ;;
    bmc) how="bounded, depth ${depth:-unknown}" ;;
    cover)
      how="covers reached at steps $(sed -n 's/.*reached cover statement .* step \([0-9]*\)$/\1/p' \
        "$out/$label.log" | sort -n | paste -sd ' '), depth ${depth:-unknown}" ;;
    *) how="mode ${mode:-unknown}" ;;
  esac
  if [ "$result" = "PASS" ]; then
    echo "PASS   $label: $how (${seconds} s)" > "$out/$label.result"
  else
    {
      echo "FAIL   $label: ${result:-no result} (${seconds} s), log $out/$label.log"
      grep -h -e "Assert failed" -e "Unreached cover" "$out/$label.log" \
        | sed 's/^.*\(Assert failed in \|Unreached cover statement at \)/       /' | sort -u
    } > "$out/$label.result"
  fi
}

run_twin() {
  local filelist=$1 label=$2
  local command code last start seconds
  command=${SIM_CMD//\{filelist\}/$filelist}
  command=${command//\{seed\}/1}
  command=${command//\{plusargs\}/}
  start=$(date +%s)
  $command > "$out/$label.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  last=$(grep -v '^[[:space:]]*$' "$out/$label.log" | tail -n 1)
  if [ $code -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
    echo "PASS   $label: simulation twin (${seconds} s)" > "$out/$label.result"
  else
    echo "FAIL   $label: exit $code (${seconds} s), log $out/$label.log" > "$out/$label.result"
  fi
}

run_job() {
  if [ "$1" = twin ]; then
    run_twin "$2" "$4"
  else
    run_proof "$2" "$3" "$4"
  fi
}
export -f run_proof run_twin run_job
export out limit SIM_CMD

if [ -z "${SIM_CMD:-}" ]; then
  echo "FAIL   simulation twins: SIM_CMD is not set"
  exit 1
fi

# jobs as kind, file, task, label
for sby_file in formal/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$sby_file" | awk '{print $1}')
  for task in ${tasks:-"-"}; do
    label=$name
    [ "$task" != "-" ] && label=${name}_${task}
    echo "proof $sby_file $task $label"
  done
done > "$out/jobs.list"
for filelist in formal/*/sim.f; do
  echo "twin $filelist - sim_$(basename "$(dirname "$filelist")")"
done >> "$out/jobs.list"

xargs -a "$out/jobs.list" -P "$jobs" -n 4 bash -c 'run_job "$0" "$1" "$2" "$3"'

status=0
while read -r kind file task label; do
  if [ -f "$out/$label.result" ]; then
    cat "$out/$label.result"
    grep -q "^PASS" "$out/$label.result" || status=1
  else
    echo "FAIL   $label: did not run"
    status=1
  fi
done < "$out/jobs.list"

exit $status

#!/usr/bin/env bash
# SIM_CMD is the simulator command, with {filelist}, {seed} and {plusargs} filled in per twin.
# FORMAL_JOBS proofs run at once, or as many as the jobserver of a calling make -j allows.
set -u

cd "$(dirname "$0")/.."
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-1}
limit=${FORMAL_TIMEOUT:-1800}

# assertions that a task's model holds, as the smtbmc model (design_smt2.smt2, or a variant of
# it such as design_smt2_nomem.smt2) or the aiger model names them
properties() {
  local model=$out/$1/model smt2
  smt2=$(ls "$model"/design_smt2*.smt2 2>/dev/null | head -n 1)
  if [ -n "$smt2" ]; then
    sed -n 's/^; yosys-smt2-assert [0-9]* \([^ ]*\).*/\1/p' "$smt2"
  elif [ -f "$model/design_aiger.ywa" ]; then
    python3 -c 'import json, sys; print("\n".join(name[-1] for name in json.load(open(sys.argv[1]))["asserts"]))' \
      "$model/design_aiger.ywa"
  fi | sed 's/^\\//' | sort -u | paste -sd ' '
}

# one proof task or simulation twin, whose result line goes to $out/<label>.result
run_proof() {
  local sby_file=$1 task=$2 label=$3
  local start seconds result mode depth how held names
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
      # the step at which the engine first reached each cover, one per cover
      how="covers reached at steps $(sed -n 's/.* Reached cover statement in step \([0-9]*\) at .*/\1/p' \
        "$out/$label.log" | sort -n | paste -sd ' '), depth ${depth:-unknown}" ;;
    *) how="mode ${mode:-unknown}" ;;
  esac
  held=""
  names=""
  if [ "$mode" != cover ]; then
    names=$(properties "$label")
    held="
       properties: ${names:-none found in the model}"
  fi
  # a proof whose properties can't be read from its model did not check what it should
  if [ "$result" = "PASS" ] && [ "$mode" != cover ] && [ -z "$names" ]; then
    result="NO PROPERTIES"
  fi
  if [ "$result" = "PASS" ]; then
    echo "PASS   $label: $how (${seconds} s)$held" > "$out/$label.result"
  else
    {
      echo "FAIL   $label: ${result:-no result} (${seconds} s), log $out/$label.log$held"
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

if [ "${1:-}" = --job ]; then
  if [ "$2" = twin ]; then
    run_twin "$3" "$5"
  else
    run_proof "$3" "$4" "$5"
  fi
  exit 0
fi

if [ -z "${SIM_CMD:-}" ]; then
  echo "FAIL   simulation twins: SIM_CMD is not set"
  exit 1
fi
mkdir -p "$out"
rm -f "$out"/*.result
export FORMAL_OUT=$out FORMAL_TIMEOUT=$limit SIM_CMD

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

# the slowest proofs start first, so that none of them is left running alone at the end
awk -v slowest="swap_all guard replay_buffer stage_integrity rxq_queue swap_reach swap_pair" '
  BEGIN { count = split(slowest, names, " "); for (rank = 1; rank <= count; rank++) first[names[rank]] = rank }
  { print ($4 in first ? first[$4] : count + 1), NR, $0 }' "$out/jobs.list" \
  | sort -n -k1,1 -k2,2 | cut -d " " -f 3- > "$out/order.list"

# make runs the jobs, so that under make -j they share the caller's jobserver
{
  echo ".PHONY: all $(awk '{print $4}' "$out/order.list" | paste -sd ' ')"
  echo "all: $(awk '{print $4}' "$out/order.list" | paste -sd ' ')"
  while read -r kind file task label; do
    printf '%s:\n\t@bash formal/run.sh --job %s %s %s %s\n' "$label" "$kind" "$file" "$task" "$label"
  done < "$out/order.list"
} > "$out/jobs.mk"
parallel="-j $jobs"
[[ "${MAKEFLAGS:-}" == *--jobserver-auth* ]] && parallel=""
make --no-print-directory -k $parallel -f "$out/jobs.mk" all > "$out/make.log" 2>&1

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

#!/usr/bin/env bash
# SIM_CMD is the simulator command, with {filelist}, {seed} and {plusargs} filled in per twin
set -u

cd "$(dirname "$0")/.."
out=${FORMAL_OUT:-build/formal}
mkdir -p "$out"
status=0

for sby_file in formal/*/*.sby; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$sby_file" | awk '{print $1}')
  for task in ${tasks:-""}; do
    label=${task:+${name}_${task}}
    label=${label:-$name}
    start=$(date +%s)
    timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$out/$label" "$sby_file" $task > "$out/$label.log" 2>&1
    seconds=$(( $(date +%s) - start ))
    result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$label.log" | tail -n 1)
    if [ "$result" = "PASS" ]; then
      echo "PASS   $label (${seconds} s)"
    else
      echo "FAIL   $label: ${result:-no result} (${seconds} s), log $out/$label.log"
      grep -h "Assert failed" "$out/$label.log" | sed 's/^.*Assert failed in /       /' | sort -u
      status=1
    fi
  done
done

if [ -z "${SIM_CMD:-}" ]; then
  echo "FAIL   simulation twins: SIM_CMD is not set"
  exit 1
fi

for filelist in formal/*/sim.f; do
  name=sim_$(basename "$(dirname "$filelist")")
  command=${SIM_CMD//\{filelist\}/$filelist}
  command=${command//\{seed\}/1}
  command=${command//\{plusargs\}/}
  $command > "$out/$name.log" 2>&1
  code=$?
  last=$(grep -v '^[[:space:]]*$' "$out/$name.log" | tail -n 1)
  if [ $code -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
    echo "PASS   $name"
  else
    echo "FAIL   $name: exit $code, log $out/$name.log"
    status=1
  fi
done

exit $status

#!/usr/bin/env bash
# dv/mutants/equivalence/prove.sh ID..
set -u -o pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
status=0

for id in "$@"; do
  work=build/mutants/equivalence/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  if ! where=$(python3 dv/mutants/apply.py dv/mutants/table.csv "$id" "$work" --rename _mutant)
  then
    echo "FAIL   mutant $id: $where"
    status=1
    continue
  fi

  # A proof made at a call site holds only while the design calls the function there alone.
  site=dv/mutants/equivalence/mutant_$id.site
  moved=""
  if [ -f "$site" ]; then
    while read -r count pattern; do
      found=$(grep -rF -- "$pattern" rtl | wc -l)
      [ "$found" -eq "$count" ] || moved="$pattern is found $found times, not $count"
    done < "$site"
  fi
  if [ -n "$moved" ]; then
    echo "FAIL   mutant $id: the call site changed, $moved"
    status=1
    continue
  fi

  # a proof that does not end in a pass, an error or a time-out included, leaves the claim open
  start=$(date +%s)
  proof=dv/mutants/equivalence/mutant_$id
  if [ -f "$proof.sby" ]; then
    timeout "${PROOF_TIMEOUT:-900}" sby -f -d "$work/proof" "$proof.sby" > "$work/proof.log" 2>&1
    code=$?
    grep -q "DONE (PASS, rc=0)" "$work/proof.log" || code=1
  elif [ -f "$proof.eqy" ]; then
    timeout "${PROOF_TIMEOUT:-900}" eqy -j "${row_jobs:-1}" -f -d "$work/proof" "$proof.eqy" \
      > "$work/proof.log" 2>&1
    code=$?
    grep -q "Successfully proved designs equivalent" "$work/proof.log" || code=1
  else
    echo "FAIL   mutant $id: no proof file $proof.sby or $proof.eqy"
    status=1
    continue
  fi
  seconds=$(( $(date +%s) - start ))

  if [ $code -eq 0 ]; then
    echo "PASS   mutant $id ($where) proved equivalent (${seconds} s)"
  else
    echo "FAIL   mutant $id ($where) not proved equivalent (${seconds} s), log $work/proof.log"
    status=1
  fi
done

exit $status

#!/usr/bin/env bash
# Unit testbench runs
#
# usage: scripts/run_tests.sh <build-dir> <unit>        build and run one unit testbench
#        scripts/run_tests.sh <build-dir> --summary     sort the results against the known-failing list
set -u
build=${1:-build}
unit=${2:---summary}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
known=dv/tests/known_failing.txt
logs=$build/logs
mkdir -p "$logs"

# Build and run one unit testbench. Make takes the compile jobs from its job
# server when it runs under make -j.
if [[ "$unit" != --summary ]]; then
  log=$logs/unit_$unit.log
  start=$(date +%s)
  verdict=FAIL
  if make --no-print-directory unit U="$unit" BUILD="$build" > "$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    verdict=PASS
  fi
  echo "$verdict unit_$unit" > "$logs/unit_$unit.result"
  echo "$verdict unit_$unit $(( $(date +%s) - start ))s wall"
  exit 0
fi

# Check that every unit testbench has a result
failed=0
for unit in $(ls dv/unit); do
  result=$(cat "$logs/unit_$unit.result" 2>/dev/null)
  verdict=${result%% *}
  name=unit_$unit
  listed=no
  grep -qE "^$name( |$)" "$known" 2>/dev/null && listed=yes
  if [[ -z "$result" ]]; then
    echo "NO RESULT: $name did not run"
    failed=1
  elif [[ "$verdict" == FAIL && $listed == no ]]; then
    echo "NEW FAILURE: $name (log $logs/$name.log)"
    failed=1
  elif [[ "$verdict" == FAIL ]]; then
    echo "KNOWN FAIL $name"
  elif [[ $listed == yes ]]; then
    echo "*** $name PASSES but is listed in $known: remove it from the list ***"
  fi
done

count=$(ls dv/unit | wc -w)
passed=$(cat "$logs"/unit_*.result 2>/dev/null | grep -c '^PASS')
if (( failed )); then
  echo "unit: FAILED, $passed of $count passed"
  exit 1
fi
echo "unit: $passed of $count passed (known failures are listed in $known)"

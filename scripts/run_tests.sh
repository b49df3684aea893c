#!/usr/bin/env bash
# Unit and top-level tests
#
# usage: scripts/run_tests.sh [build-dir] [unit|top]
set -u
build=${1:-build}
part=${2:-all}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
known=dv/tests/known_failing.txt
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/logs"
failed=0

# Build and run every unit testbench, largest sources first, two compile
# jobs each and one testbench per two jobs
run_unit() {
  local unit=$1 build=$2
  if make --no-print-directory unit U="$unit" BUILD="$build" JOBS=2 > "$build/logs/unit_$unit.log" 2>&1 \
     && grep -q "TEST PASSED" "$build/logs/unit_$unit.log"; then
    echo "PASS unit_$unit"
  else
    echo "FAIL unit_$unit"
  fi
}
export -f run_unit

if [ "$part" != top ]; then
  parallel=$(( jobs / 2 > 1 ? jobs / 2 : 1 ))
  echo "== unit tests: $(ls dv/unit | wc -w), $parallel at a time"
  for unit in $(ls dv/unit); do
    echo "$(cat $(grep -v '^[+-]' "dv/unit/$unit/files.f") 2>/dev/null | wc -c) $unit"
  done | sort -rn | cut -d' ' -f2 | xargs -P "$parallel" -I{} bash -c "run_unit {} $build" | tee "$build/logs/unit_results.txt"

  while read -r verdict name; do
    listed=no
    grep -qE "^$name( |$)" "$known" 2>/dev/null && listed=yes
    if [ "$verdict" = FAIL ] && [ $listed = no ]; then
      echo "NEW FAILURE: $name (log $build/logs/$name.log)"
      failed=1
    elif [ "$verdict" = FAIL ]; then
      echo "KNOWN FAIL $name"
    elif [ $listed = yes ]; then
      echo "*** $name PASSES but is listed in $known: remove it from the list ***"
    fi
  done < "$build/logs/unit_results.txt"
fi

# Top-level tests, which sort their own results against the same list
if [ "$part" != unit ]; then
  echo "== top-level tests"
  if ! scripts/run_top_tests.sh "$build"; then
    failed=1
  fi
fi

if [ $failed -ne 0 ]; then
  echo "== tests ($part): FAILED"
  exit 1
fi
echo "== tests ($part): passed (known failures are listed in $known)"

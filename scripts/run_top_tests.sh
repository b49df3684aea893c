#!/usr/bin/env bash
# Top-level tests: build the testbench once, run every listed test on its seed
#
# usage: scripts/run_top_tests.sh [build-dir] [test-list] [test ...]
set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${1:-build}"
list="${2:-dv/tests/top_tests.txt}"
shift $(( $# > 2 ? 2 : $# ))
only=("$@")
cd "$root"

sim_dir="$build/top"
logs="$build/top/logs"
jobs="${JOBS:-$(nproc)}"
known="dv/tests/known_failing.txt"
mkdir -p "$logs"

# Build
echo "top: building testbench in $sim_dir"
start=$(date +%s)
obj="$sim_dir/obj"
build_top() {
  verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    --output-split 4000 --output-split-cfuncs 4000 -Mdir "$obj" -y rtl \
    -f rtl/mw.f -f dv/tb/tb.f --top-module tb_top -o ../sim || return 1
  make -C "$obj" -f Vtb_top.mk -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
}
if ! build_top > "$sim_dir/build.log" 2>&1; then
  tail -40 "$sim_dir/build.log"
  echo "top: BUILD FAILED"
  exit 1
fi
echo "top: built in $(( $(date +%s) - start )) s"

# Select tests and start the longest first, so that no long run starts last.
# Tests with a time in dv/tests/top_times.txt go longest first after those
# without one, which may be long and go first, longest time-out first.
tests=()
while read -r name seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  if (( ${#only[@]} )) && [[ ! " ${only[*]} " == *" $name "* ]]; then continue; fi
  tests+=("$name $seed${extra:+ $extra}")
done < "$list"
times="dv/tests/top_times.txt"
mapfile -t tests < <(for t in "${tests[@]}"; do
  secs=$(awk -v n="${t%% *}" '$1 == n { print $2 }' "$times" 2>/dev/null)
  limit=$(sed -n 's/.*+TIMEOUT=\([0-9]*\).*/\1/p' <<< "$t")
  if [[ -n "$secs" ]]; then echo "0 $secs $t"; else echo "1 ${limit:-1500000} $t"; fi
done | sort -s -k1,1nr -k2,2nr | cut -d' ' -f3-)

run_one() {
  local name="$1" seed="$2" extra="$3"
  local log="$logs/$name.log"
  local t0=$(date +%s)
  # Start from random initial state on the test's own seed. Verilator takes seed 0
  # as a request for a fresh random seed, so 0 is replaced by a fixed value.
  local reset_seed=$(( seed == 0 ? 1 : seed ))
  "$sim_dir/sim" +verilator+rand+reset+2 +verilator+seed+"$reset_seed" +TEST="$name" +SEED="$seed" $extra \
    > "$log" 2>&1
  local verdict="FAIL"
  grep -q "^PASS $name " "$log" && verdict="PASS"
  local cpu=$(sed -n 's/.*Verilator: cpu \([0-9.]*\) s.*/\1/p' "$log" | tail -1)
  echo "$verdict $name $seed $(( $(date +%s) - t0 ))s wall ${cpu:-?}s cpu"
}
export -f run_one
export sim_dir logs

# Run in parallel and report each test as it ends
echo "top: running ${#tests[@]} tests on $jobs jobs"
results="$sim_dir/results.txt"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "${2:-}"' | tee "$results"

# Verdict against the known-failing list
status=0
while read -r verdict name seed secs; do
  listed=0
  grep -qE "^$name([[:space:]]|$)" "$known" 2>/dev/null && listed=1
  if [[ "$verdict" == FAIL && $listed == 1 ]]; then
    echo "KNOWN FAIL $name"
  elif [[ "$verdict" == FAIL ]]; then
    echo "FAILED $name (log $logs/$name.log)"
    status=1
  elif [[ $listed == 1 ]]; then
    echo "*** $name PASSES but is listed in $known: remove it from the list ***"
  fi
done < "$results"
grep -h "^MEASURE" "$logs"/*.log 2>/dev/null
echo "top: $(grep -c '^PASS' "$results") passed, $(grep -c '^FAIL' "$results") failed"
exit $status

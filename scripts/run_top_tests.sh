#!/usr/bin/env bash
# Top-level tests
#
# usage: scripts/run_top_tests.sh [build-dir] [test-list] [test ...]
# With KNOWN=skip the tests of dv/tests/known_failing.txt are left to make regress.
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
known_mode="${KNOWN:-run}"
times="dv/tests/top_times.txt"
mkdir -p "$logs"

# Take the compile and test jobs from the job server of an outer make -j,
# which shares them with the unit tests and mutants, or run JOBS alone
parallel="-j $jobs"
[[ " ${MAKEFLAGS:-} " == *" --jobserver-auth="* ]] && parallel=""

# Build
echo "top: building testbench in $sim_dir"
start=$(date +%s)
obj="$sim_dir/obj"
# TOP_FILES and TOP_VFLAGS put a netlist in place of the RTL (make gate_top). The
# slow files hold code that runs once, at start-up, so they are compiled at -O0.
build_top() {
  verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -Mdir "$obj" -y rtl ${TOP_VFLAGS:-} \
    -f "${TOP_FILES:-rtl/mw.f}" -f dv/tb/tb.f --top-module tb_top -o ../sim || return 1
  make -C "$obj" -f Vtb_top.mk $parallel OBJCACHE="$(command -v ccache)" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
}
export -f build_top
export obj parallel TOP_FILES TOP_VFLAGS
if ! scripts/timed.sh "top-level build" top bash -c build_top > "$sim_dir/build.log" 2>&1; then
  tail -40 "$sim_dir/build.log"
  echo "top: BUILD FAILED after $(( $(date +%s) - start )) s"
  exit 1
fi
echo "top: built in $(( $(date +%s) - start )) s"

is_known() {
  grep -qE "^$1([[:space:]]|$)" "$known" 2>/dev/null
}

# Select the tests
tests=()
skipped=()
while read -r name seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  if (( ${#only[@]} )) && [[ ! " ${only[*]} " == *" $name "* ]]; then continue; fi
  if [[ "$known_mode" == skip ]] && is_known "$name"; then
    skipped+=("$name")
    continue
  fi
  tests+=("$name $seed${extra:+ $extra}")
done < "$list"
for name in "${skipped[@]}"; do
  echo "top: SKIP $name (listed in $known, runs in make regress)"
done

# Start the longest first, so that no long run starts last. Tests without a
# time in top_times.txt may be long and go ahead of the rest, longest
# time-out first. ORDER=shortest reverses this, so that a run stopped early
# has finished as many tests as it could.
order="-k1,1nr -k2,2nr"
[[ "${ORDER:-}" == shortest ]] && order="-k1,1n -k2,2n"
mapfile -t tests < <(for t in "${tests[@]}"; do
  secs=$(awk -v n="${t%% *}" '$1 == n { print $2; exit }' "$times" 2>/dev/null)
  limit=$(sed -n 's/.*+TIMEOUT=\([0-9]*\).*/\1/p' <<< "$t")
  if [[ -n "$secs" ]]; then echo "0 $secs $t"; else echo "1 ${limit:-1500000} $t"; fi
done | sort -s $order | cut -d' ' -f3-)

run_one() {
  local name="$1" seed="$2" extra="$3"
  local log="$logs/$name.log"
  local t0=$(date +%s)

  # Bound the wall time as well, against a loop that stops simulated time. The
  # limit assumes 1,000 cycles a second, several times slower than a loaded
  # machine runs, so the cycle time-out of the test always comes first. A
  # netlist runs slower and sets its own limit in WALL_LIMIT.
  local limit=$(sed -n 's/.*+TIMEOUT=\([0-9]*\).*/\1/p' <<< "$extra")
  local wall_limit=${WALL_LIMIT:-$(( 600 + ${limit:-1500000} / 1000 ))}

  # Start from random initial state on the test's own seed. Verilator takes seed 0
  # as a request for a fresh random seed, so 0 is replaced by a fixed value.
  local reset_seed=$(( seed == 0 ? 1 : seed ))
  timeout --foreground --kill-after=30 "$wall_limit" \
    "$sim_dir/sim" +verilator+rand+reset+2 +verilator+seed+"$reset_seed" +TEST="$name" +SEED="$seed" $extra \
    > "$log" 2>&1
  local code=$?
  if (( code == 124 || code == 137 )); then
    echo "killed at the wall-clock limit of $wall_limit s" >> "$log"
  fi

  local verdict="FAIL"
  grep -q "^PASS $name " "$log" && verdict="PASS"
  local cpu=$(sed -n 's/.*Verilator: cpu \([0-9.]*\) s.*/\1/p' "$log" | tail -1)
  local cycles=$(sed -n "s/^PASS $name seed [0-9]* cycles \([0-9]*\).*/\1/p" "$log" | tail -1)
  echo "$verdict $name $seed $(( $(date +%s) - t0 ))s wall ${cpu:-?}s cpu ${cycles:-?} cycles"
}
export -f run_one
export sim_dir logs

# Run the tests from a makefile of one target each, in the order above, and
# report each test as it ends
echo "top: running ${#tests[@]} tests"
start=$(date +%s)
results="$sim_dir/results.txt"
jobs_mk="$sim_dir/tests.mk"
{
  echo "SHELL := /bin/bash"
  echo "all: $(for t in "${tests[@]}"; do printf 'test_%s ' "${t%% *}"; done)"
  for t in "${tests[@]}"; do
    read -r name seed extra <<< "$t"
    printf 'test_%s:\n\t@scripts/timed.sh "top-level tests" %s bash -c %q\n' \
      "$name" "$name" "run_one $name $seed '$extra'"
  done
} > "$jobs_mk"
make --no-print-directory -s -k -f "$jobs_mk" $parallel | tee "$results"
pool_status=${PIPESTATUS[0]}
echo "top: tests ran in $(( $(date +%s) - start )) s"

# Verdict against the known-failing list. A test without a result line fails.
status=0
if (( pool_status != 0 || $(grep -cE '^(PASS|FAIL) ' "$results") != ${#tests[@]} )); then
  echo "FAILED: $(( ${#tests[@]} - $(grep -cE '^(PASS|FAIL) ' "$results") )) of ${#tests[@]} tests gave no result"
  status=1
fi
while read -r verdict name seed secs; do
  if [[ "$verdict" == FAIL ]] && is_known "$name"; then
    echo "KNOWN FAIL $name"
  elif [[ "$verdict" == FAIL ]]; then
    echo "FAILED $name (log $logs/$name.log)"
    status=1
  elif is_known "$name"; then
    echo "*** $name PASSES but is listed in $known: remove it from the list ***"
  fi
done < "$results"
grep -h "^MEASURE" "$logs"/*.log 2>/dev/null
echo "top: $(grep -c '^PASS' "$results") passed, $(grep -c '^FAIL' "$results") failed, ${#skipped[@]} skipped as known failing"
exit $status

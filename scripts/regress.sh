#!/usr/bin/env bash
# Regression outside CI
#
# usage: scripts/regress.sh [build-dir]
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
build="${1:-build/regress}"
cd "$root"
known=dv/tests/known_failing.txt
mkdir -p "$build"

# Collect the regression list and the known-failing tests of the CI list
list="$build/regress_tests.txt"
grep -vE '^[[:space:]]*(#|$)' dv/tests/regress.txt > "$list"
listed=$(wc -l < "$list")
while read -r name rest; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  grep -qE "^$name([[:space:]]|$)" "$known" && echo "$name $rest" >> "$list"
done < dv/tests/top_tests.txt

# Warn about a known failure that no list runs any more
while read -r name rest; do
  [[ -z "${name:-}" || "$name" == \#* || "$name" == unit_* ]] && continue
  grep -qE "^$name([[:space:]]|$)" dv/tests/top_tests.txt dv/tests/regress.txt \
    || echo "regress: $name is listed in $known but in no test list"
done < "$known"
echo "regress: $(wc -l < "$list") tests, $listed from dv/tests/regress.txt and the rest from $known"

# Run them
rm -f "$build/top/results.txt"
start=$(date +%s)
KNOWN=run ORDER=shortest scripts/run_top_tests.sh "$build" "$list" | tee "$build/run.log"
status=${PIPESTATUS[0]}
secs=$(( $(date +%s) - start ))

# Write the summary
commit=$(git rev-parse --short=12 HEAD 2>/dev/null || echo unknown)
git diff --quiet HEAD 2>/dev/null || commit="$commit with local changes"
summary="$build/summary.txt"
{
  echo "make regress on $(date -u '+%Y-%m-%d %H:%M UTC'), commit $commit"
  echo "$(nproc) cores, ${JOBS:-$(nproc)} jobs, $secs s wall"
  grep '^top: [0-9]* passed' "$build/run.log"
  echo
  sort -k2,2 "$build/top/results.txt" 2>/dev/null || echo "no test ran"
  echo
  grep -E '^(KNOWN FAIL|FAILED|\*\*\*)' "$build/run.log"
} > "$summary"
echo "regress: summary in $summary"
exit $status

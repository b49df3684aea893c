#!/usr/bin/env bash
# Timed CI job
#
# usage: scripts/timed.sh <stage> <job> <command ...>
#        scripts/timed.sh --report <job-file>
#
# With CI_JOBS set, each job appends its stage, name, start, end, CPU seconds
# and exit status to that file, and --report sums the file up by stage.
set -u

# Sum up the jobs by stage, in the order the stages started
if [[ "${1:-}" == --report ]]; then
  awk -F'\t' '
    !($1 in first) { order[++stages] = $1; first[$1] = $3; last[$1] = $4 }
    { jobs[$1]++; cpu[$1] += $5; failed[$1] += ($6 != 0)
      if ($3 < first[$1]) first[$1] = $3
      if ($4 > last[$1]) last[$1] = $4
      if (!start || $3 < start) start = $3
      if ($4 > end) end = $4; total += $5 }
    END {
      printf "%-16s %6s %8s %5s  %s\n", "stage", "wall", "cpu", "jobs", "verdict"
      for (i = 1; i <= stages; i++) {
        s = order[i]
        printf "%-16s %4d s %6d s %5d  %s\n", s, last[s] - first[s], cpu[s], jobs[s],
               failed[s] ? failed[s] " FAILED" : "passed"
      }
      printf "%-16s %4d s %6d s\n", "all jobs", end - start, total
    }' "$2"
  exit 0
fi

stage=$1
job=$2
shift 2

start=$(date +%s)
"$@"
status=$?
end=$(date +%s)

# Take the CPU time of every process the command started from the shell's
# children line of times, which reads like 1m2.500s 0m0.250s. The builtin
# must run in this shell, because a subshell starts with no children.
usage=$(mktemp)
times > "$usage"
cpu=$(awk 'NR == 2 {
  for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); secs += part[1] * 60 + part[2] }
  printf "%.1f", secs }' "$usage")
rm -f "$usage"

if [[ -n "${CI_JOBS:-}" ]]; then
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$stage" "$job" "$start" "$end" "$cpu" "$status" >> "$CI_JOBS"
fi
exit $status

#!/usr/bin/env bash
# Timed CI stage
#
# usage: scripts/timed.sh <stage> <command ...>
set -u
stage=$1
shift

echo "== $stage: started"
start=$(date +%s)
"$@"
status=$?
secs=$(( $(date +%s) - start ))

verdict=passed
(( status != 0 )) && verdict=FAILED
echo "== $stage: $verdict in $secs s"
if [[ -n "${CI_TIMES:-}" ]]; then
  echo "$stage $secs s $verdict" >> "$CI_TIMES"
fi
exit $status

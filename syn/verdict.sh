#!/usr/bin/env bash
# Sign-off verdict of a synthesis or layout summary
set -euo pipefail

mode=${1:-}
summary=${2:-}
[[ -r $summary ]] || { echo "verdict: no summary $summary" >&2; exit 1; }

# Check each figure against zero. A missing or non-numeric figure fails.
awk -v mode="$mode" '
  function number(text) { return text ~ /^[-+]?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$/ }
  function check(name, value, ok) {
    if (!number(value)) { printf "FAIL %s: no figure\n", name; failed = 1; return }
    printf "%s %s %s\n", (ok ? "PASS" : "FAIL"), name, value
    if (!ok) failed = 1
  }
  $1 == "worst_slack_ns" { setup["synth"] = $2 }
  /Number of violations/ { drc = $NF; sub(/\.$/, "", drc) }
  $1 == "routed" { routed = $2 }
  $1 == "slow" || $1 == "fast" {
    for (i = 2; i < NF; i += 2) {
      if ($i == "setup_worst_slack_ns") setup[$1] = $(i + 1)
      if ($i == "hold_worst_slack_ns") hold[$1] = $(i + 1)
    }
  }
  $1 == "gate_reset" { gate = $2 }
  $1 == "gate_top" { smoke = $2 }
  $1 == "gate_top_skipped" { smoke_skipped = $2 }
  END {
    if (mode == "synth") {
      check("setup slack at the slow corner", setup["synth"], setup["synth"] >= 0)
    } else if (mode == "pnr") {
      check("router DRC violations", drc, drc == 0)
      check("design routed", routed, routed == 1)
      for (c = 0; c < 2; c++) {
        corner = c ? "fast" : "slow"
        check("setup slack at the " corner " corner", setup[corner], setup[corner] >= 0)
        check("hold slack at the " corner " corner", hold[corner], hold[corner] >= 0)
      }
      check("gate-level reset from X, outputs with X", gate, gate == 0)
      if (smoke_skipped != "")
        printf "SKIP smoke test on the netlist: %s\n", smoke_skipped
      else
        check("smoke test on the netlist, tests failed", smoke, smoke == 0)
    } else if (mode == "gate_reset") {
      check("gate-level reset from X, outputs with X", gate, gate == 0)
    } else if (mode == "gate_top") {
      check("smoke test on the netlist, tests failed", smoke, smoke == 0)
    } else {
      print "FAIL unknown verdict mode " mode; failed = 1
    }
    print (failed ? "verdict: FAILED" : "verdict: passed")
    exit failed
  }' "$summary"

#!/usr/bin/env bash
# =============================================================================
# synth.sh : full-size synthesis and timing at both corners
# =============================================================================

set -euo pipefail

root=$(pwd)
work=$root/build/syn
mkdir -p "$work"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" PMC_ROOT="$root" NUM_CORES="$(nproc)")

TMPDIR=/tmp "${flow[@]}" synth > "$work/flow.log" 2>&1 || {
  tail -30 "$work/flow.log"
  echo "synth: FAIL flow synthesis, see $work/flow.log"
  exit 1
}

results=$(find "$work/results" -name 1_synth.odb -printf '%h\n' | head -1)
[[ -n $results ]] || { echo "synth: FAIL no 1_synth.odb"; exit 1; }

status=0
for corner in WC BC; do
  log=$work/timing_$corner.log
  libs=$("${flow[@]}" --no-print-directory print-${corner}_LIB_FILES | sed 's/^[^:]*: *//')
  env TIMING_CORNER="$corner" RESULTS_DIR="$results" SDC_FILE="$root/syn/constraint.sdc" \
    "${corner}_LIB_FILES=$libs" \
    openroad -no_init -exit "$root/syn/synth_timing.tcl" > "$log" 2>&1 || {
    echo "synth: FAIL timing at $corner, see $log"
    exit 1
  }
  grep '^synth:' "$log"
  slack=$(awk '/^worst slack max/ {print $4}' "$log")
  if [[ -z $slack ]]; then
    echo "synth: FAIL no worst slack in $log"
    exit 1
  fi
  echo "synth: $corner worst setup slack $slack ps"
  if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
    status=1
  fi
done

[[ $status -eq 0 ]] || echo "synth: FAIL negative setup slack"
exit $status

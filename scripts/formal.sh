#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys job and require PASS
# =============================================================================

set -euo pipefail
shopt -s nullglob

jobs=(dv/formal/*/*.sby)
if [[ ${#jobs[@]} -eq 0 ]]; then
  echo "formal: FAIL no jobs under dv/formal"
  exit 1
fi

# The equivalence miters read their mutated copies from build/equiv, made
# afresh from the mutant table and the RTL on disk
if ! python3 dv/formal/equiv/mutant_copy.py build/equiv; then
  echo "formal: FAIL mutant copies for dv/formal/equiv"
  exit 1
fi

# The jobs run side by side, each in its own folder, and are checked after
# every one has ended
prefixes=()
for job in "${jobs[@]}"; do
  directory=$(dirname "$job")
  stem=$(basename "$job" .sby)
  prefix=$PWD/build/formal/$(basename "$directory")/$stem
  mkdir -p "$(dirname "$prefix")"
  rm -rf "$prefix" "$prefix"_*
  prefixes+=("$prefix")

  # sby looks for the [files] entries relative to where it runs
  (cd "$directory" && sby -f --prefix "$prefix" "$stem.sby") > "$prefix.log" 2>&1 &
done
wait

failed=0
for index in "${!jobs[@]}"; do
  job=${jobs[$index]}
  prefix=${prefixes[$index]}

  # A job passes only if every task directory it made reports PASS
  tasks=0
  for status in "$prefix"/status "$prefix"_*/status; do
    [[ -f $status ]] || continue
    tasks=$((tasks + 1))
    result=$(head -n 1 "$status" | cut -d ' ' -f 1)
    echo "formal: $result $(dirname "$status")"
    [[ $result == PASS ]] || failed=1
  done
  if [[ $tasks -eq 0 ]]; then
    echo "formal: FAIL $job produced no status, see $prefix.log"
    failed=1
  fi
done

exit $failed

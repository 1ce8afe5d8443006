#!/usr/bin/env bash
# =============================================================================
# model.sh : build and run every Murphi model with Rumur
# =============================================================================

set -euo pipefail
shopt -s nullglob

# Each model runs on at most two threads and must finish within this limit
MODEL_TIMEOUT=${MODEL_TIMEOUT:-300}
MODEL_THREADS=${MODEL_THREADS:-2}

if ! command -v rumur > /dev/null; then
  apt-get update
  apt-get install -y rumur
fi

models=(dv/murphi/*.m)
if [[ ${#models[@]} -eq 0 ]]; then
  echo "model: FAIL no models under dv/murphi"
  exit 1
fi

mkdir -p build/murphi
failed=0
for model in "${models[@]}"; do
  stem=$(basename "$model" .m)
  prefix=build/murphi/$stem
  rm -f "$prefix" "$prefix.c" "$prefix.log"

  if ! rumur --threads "$MODEL_THREADS" "$model" -o "$prefix.c" > "$prefix.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$prefix" "$prefix.c" -lpthread >> "$prefix.log" 2>&1; then
    echo "model: FAIL $stem does not build (see $prefix.log)"
    failed=1
    continue
  fi

  start=$(date +%s.%N)
  status=0
  timeout "$MODEL_TIMEOUT" nice -n 5 "$prefix" >> "$prefix.log" 2>&1 || status=$?
  wall=$(echo "$(date +%s.%N) - $start" | bc)

  # Rumur ends with a status and a line of the form
  # "<states> states, <rules> rules fired in <time>s."
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in ' "$prefix.log" | tail -n 1 || true)
  if [[ $status -eq 124 ]]; then
    echo "model: FAIL $stem did not finish within ${MODEL_TIMEOUT} s"
    failed=1
  elif grep -q 'error(s) found' "$prefix.log"; then
    reason=$(grep -A2 'The following is the error trace for the error:' "$prefix.log" | sed -n 3p | sed 's/^[[:space:]]*//')
    echo "model: FAIL $stem ${reason:-error found} (see $prefix.log)"
    failed=1
  elif [[ $status -ne 0 || -z $summary ]] || ! grep -q 'No error found' "$prefix.log"; then
    echo "model: FAIL $stem exit $status, output not understood (see $prefix.log)"
    failed=1
  else
    read -r states _ rules _ <<< "$summary"
    printf 'model: PASS %-16s %12s states %12s rules %8.1f s\n' "$stem" "$states" "$rules" "$wall"
  fi
done

exit $failed

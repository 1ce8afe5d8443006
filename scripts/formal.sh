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

  # Every task that the job lists, or the job itself when it lists none, must
  # report PASS. The folders are named from the list, because a glob on the
  # prefix also matches a job of the same folder whose name extends it.
  if ! tasks=$(cd "$(dirname "$job")" && sby --dumptasks "$(basename "$job")"); then
    echo "formal: FAIL sby cannot read $job"
    failed=1
    continue
  fi
  folders=()
  for task in $tasks; do
    folders+=("$prefix"_"$task")
  done
  [[ ${#folders[@]} -gt 0 ]] || folders=("$prefix")

  for folder in "${folders[@]}"; do
    result=FAIL
    [[ ! -f $folder/status ]] || result=$(head -n 1 "$folder/status" | cut -d ' ' -f 1)
    echo "formal: $result $folder$([[ -f $folder/status ]] || echo " (no status, see $prefix.log)")"
    [[ $result == PASS ]] || failed=1
  done
done

exit $failed

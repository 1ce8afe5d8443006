#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of each file list
# =============================================================================

set -euo pipefail

waivers=rtl/lint/verilator.vlt

if [[ $# -eq 0 ]]; then
  echo "lint: no file list given" >&2
  exit 1
fi

failed=0
for list in "$@"; do
  # rtl/pmc_top.f builds pmc_top, rtl/<unit>/<unit>.f builds pmc_<unit>
  name=$(basename "$list" .f)
  top=$name
  [[ $top == pmc_* ]] || top=pmc_$name

  if [[ ! -f $list ]]; then
    echo "lint: FAIL $list is missing"
    failed=1
    continue
  fi

  if verilator --lint-only -Wall --quiet --top-module "$top" "$waivers" -f "$list"; then
    echo "lint: pass verilator $top ($list)"
  else
    echo "lint: FAIL verilator $top ($list)"
    failed=1
  fi

  if slang --quiet -Werror --top "$top" -f "$list"; then
    echo "lint: pass slang $top ($list)"
  else
    echo "lint: FAIL slang $top ($list)"
    failed=1
  fi
done

exit $failed

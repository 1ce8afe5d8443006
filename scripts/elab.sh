#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration and structural checks
# =============================================================================

set -euo pipefail

list=${1:-rtl/pmc_top.f}
top=${2:-pmc_top}
out=build/elab/$top

if [[ ! -f $list ]]; then
  echo "elab: FAIL $list is missing"
  exit 1
fi
mkdir -p "$out"

# read_slang ties an unassigned variable to x, where check no longer sees it,
# so slang reports undriven variables, nets and ports before Yosys runs.
if ! slang --quiet -D SYNTHESIS -Wunassigned-variable -Wundriven-net -Wundriven-port \
  -Werror --top "$top" -f "$list"; then
  echo "elab: FAIL $top ($list): undriven signal or slang error"
  exit 1
fi

# Latches are looked for after proc, and loops both by check and by scc,
# because check only reports the loops it meets while tracing drivers. scc
# works on whole cells, so the design is mapped to single-bit gates first,
# and a vector cell whose bits feed each other does not count as a loop.
script=$(cat <<YOSYS
read_slang -D SYNTHESIS -f $list --top $top
hierarchy -check -top $top
proc
flatten
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
check -assert
techmap
opt_clean
scc -select
select -assert-none %
select -clear
tee -q -o $out/stat.txt stat
YOSYS
)

if TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "$script"; then
  echo "elab: pass $top ($list): no latch, loop, undriven or multiply driven net"
else
  echo "elab: FAIL $top ($list), see $out/yosys.log"
  exit 1
fi

# Each unit is laid out alone against the port delays of the constraints, so
# a path with logic on both sides of a unit boundary must fit the budgets of
# its two ports. The units stay whole modules here, each flattened inside.
[[ $top == pmc_top ]] || exit 0
script=$(cat <<YOSYS
read_slang -D SYNTHESIS -f $list --top $top --keep-hierarchy
hierarchy -check -top $top
proc
select -set units $top/c:* %M
setattr -mod -set keep_hierarchy 1 @units
flatten
opt_clean
memory -nomap
opt_clean
write_json $out/units.json
YOSYS
)
if ! TMPDIR=/tmp yosys -q -l "$out/units.log" -p "$script"; then
  echo "elab: FAIL $top unit netlist, see $out/units.log"
  exit 1
fi
python3 scripts/port_budgets.py "$out/units.json" syn/constraint.sdc "$top"

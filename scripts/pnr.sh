#!/usr/bin/env bash
# =============================================================================
# pnr.sh : layout of each unit and its figures
# =============================================================================

set -euo pipefail

root=$(pwd)

# Size parameters per unit. A unit above about 40,000 cells is laid out at the
# reduced size given here, or module by module, and the README says which.
# pmc_pwe_mul is laid out at its largest instance, the reciprocal multiply.
declare -A params=(
  [cpm]="NumClusters 2"
  [ldo]="NumClusters 2"
  [seq]="NumDomains 2"
  [tsn]="NumSensors 32 NumDomains 2"
  [pwe_mul]="AW 56 BW 32"
)
# The register block has over 12,000 pins, so its die is sized by the pin
# ring, not by its cells. Its pins go on two layer pairs, which holds them on
# a die of a third of the area, and 16 % utilization leaves the ring 3 % more
# positions than pins. Its wiring and detailed routing grow with the empty
# area.
# pmc_bud at 40 % ended global routing with 377 overflows in local hot spots
# around its bisection datapath, so it gets more room.
declare -A core_utilization=([reg]=16 [bud]=30)
# The register block's ports face other units' flops inside the chip, and a
# buffer on each of its ports added more cells than its logic, so they are
# left bare.
declare -A bare_ports=([reg]=1)
declare -A pin_layers_horizontal=([reg]="M4 M6")
declare -A pin_layers_vertical=([reg]="M5 M7")
# pmc_tsn lost 1.5 ps of fast-corner hold in routing with the common 20 ps
# margin, so its repair aims higher.
declare -A hold_margin=([tsn]=40)

units=${PNR_UNITS:-"acc drp ddt vtr ldo bud evt cpm reg seq tsn sbx lim_pi lim_ewma lim_current
  pwe_charge pwe_coef pwe_energy pwe_leak pwe_mul pwe_point pwe_timer"}

status=0
for unit in $units; do
  work=$root/build/pnr/$unit
  mkdir -p "$work"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    WORK_HOME="$work" PMC_ROOT="$root" PMC_UNIT="$unit" PMC_PARAMS="${params[$unit]:-}"
    CORE_UTILIZATION="${core_utilization[$unit]:-40}"
    HOLD_SLACK_MARGIN="${hold_margin[$unit]:-20}"
    DONT_BUFFER_PORTS="${bare_ports[$unit]:-0}"
    NUM_CORES="${PNR_CORES:-$(nproc)}")
  if [[ -n ${pin_layers_horizontal[$unit]:-} ]]; then
    flow+=(IO_PLACER_H="${pin_layers_horizontal[$unit]}"
      IO_PLACER_V="${pin_layers_vertical[$unit]}")
  fi

  if ! TMPDIR=/tmp "${flow[@]}" > "$work/flow.log" 2>&1; then
    tail -20 "$work/flow.log"
    echo "pnr: FAIL $unit flow, see $work/flow.log"
    status=1
    continue
  fi

  results=$work/results/asap7/pmc_$unit/base
  drc_report=$work/reports/asap7/pmc_$unit/base/5_route_drc.rpt
  if [[ ! -f $results/6_final.odb || ! -f $results/6_final.spef || ! -f $drc_report ]]; then
    echo "pnr: FAIL $unit has no final database, parasitics or router DRC report"
    status=1
    continue
  fi
  drc=$(grep -c '^violation type' "$drc_report" || true)

  line="$unit cells"
  for corner in WC BC; do
    log=$work/report_$corner.log
    libs=$("${flow[@]}" --no-print-directory print-${corner}_LIB_FILES | sed 's/^[^:]*: *//')
    if ! env TIMING_CORNER="$corner" RESULTS_DIR="$results" "${corner}_LIB_FILES=$libs" \
      openroad -no_init -exit "$root/syn/pnr_report.tcl" > "$log" 2>&1; then
      echo "pnr: FAIL $unit report at $corner, see $log"
      status=1
      continue 2
    fi
    setup=$(awk '/^worst slack max/ {print $4}' "$log")
    hold=$(awk '/^worst slack min/ {print $4}' "$log")
    if [[ $corner == WC ]]; then
      read -r cells area utilization unrouted < <(awk '
        /^pnr: cells/       {c = $3}
        /^pnr: area/        {a = $3}
        /^pnr: utilization/ {u = $3}
        /^pnr: unrouted/    {r = $3}
        END {print c, a, u, r}' "$log")
      line="$unit cells $cells area $area um2 utilization $utilization % drc $drc unrouted $unrouted"
    fi
    for figure in cells area utilization unrouted setup hold; do
      if [[ -z ${!figure:-} ]]; then
        echo "pnr: FAIL $unit report at $corner has no $figure"
        status=1
        continue 3
      fi
    done
    line+=" $corner setup $setup ps hold $hold ps"
    if awk -v s="$setup" -v h="$hold" 'BEGIN {exit !(s < 0 || h < 0)}'; then
      status=1
    fi
  done
  echo "pnr: $line"
  if [[ $drc -ne 0 || $unrouted -ne 0 ]]; then
    status=1
  fi
done

[[ $status -eq 0 ]] || echo "pnr: FAIL"
exit $status

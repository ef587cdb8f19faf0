#!/usr/bin/env bash
# make synth: synthesizes and times every unit of syn/units.txt alone for one configuration
# with the stock OpenROAD flow (syn/unit_config.mk, syn/unit_constraints.sdc), then writes the
# table <build>/units-<config name>.txt: unit, cells, flip-flops, macros, area (um^2), worst
# setup slack (ps) at the slow corner before placement on core_clk and mac_clk (paths with a
# register at one end at least) and of the unit's combinational input-to-output paths ("-" when
# it has none), failing endpoints of all of them. Fails when a unit's synthesis or report fails
# (the report fails when the crossing check of a unit with both clocks fails) or a figure is
# missing.
# Use: syn/synth_units.sh <0|1> <build folder> [unit ...]
set -euo pipefail
config=$1
build=$(realpath -m "$2")
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
name=$([ "$config" = 0 ] && echo enclosure-100g || echo boot-25g)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts flow/ folder}"
table=$build/units-$name.txt
mkdir -p "$build"
printf '%-6s %9s %8s %6s %12s %10s %10s %10s %7s\n' unit cells flops macros area_um2 \
    core_ps mac_ps through_ps failing > "$table.tmp"
while read -r unit top rest; do
    case "$unit" in '#'* | '') continue ;; esac
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then continue; fi
    if [ "$config" = 0 ]; then params=${rest%%|*}; else params=${rest#*|}; fi
    params=$(echo "$params" | tr '=' ' ')
    work=$build/$name/$unit
    flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/unit_config.mk"
          WORK_HOME="$work" NUM_CORES="${SYN_NUM_CORES:-$(nproc)}" OMR_UNIT="$unit"
          OMR_UNIT_TOP="$top" OMR_UNIT_PARAMS="$params" OMR_CONFIG="$config")
    mkdir -p "$work"
    echo "synth: $unit ($top) $name"
    TMPDIR=/tmp "${flow[@]}" synth > "$work.synth.log" 2>&1 ||
        { echo "synth: $unit failed, see $work.synth.log"; exit 1; }
    TMPDIR=/tmp "${flow[@]}" run RUN_SCRIPT="$root/syn/report_unit.tcl" \
        RUN_LOG_NAME_STEM=synth_unit > "$work.report.log" 2>&1 ||
        { echo "synth: $unit report failed, see $work.report.log"; exit 1; }
    rpt=$work/reports/asap7/omr_${unit}_cfg$config/base
    stat=$rpt/synth_stat.txt
    # Figures from the last section of the statistics (the design-hierarchy totals when the
    # flow kept levels of hierarchy): count, area and cell type per line
    last=$(awk '/^=== / { n = NR } END { print n + 0 }' "$stat")
    cells=$(awk -v s="$last" 'NR > s && /cells$/ { n = $1 } END { print n }' "$stat")
    area=$(awk '/Chip area/ { a = $NF } END { print a }' "$stat")
    flops=$(awk -v s="$last" 'NR > s && $3 ~ /^(DFF|DHL|DLL|SDF|ASYNC_DFF)/ { n += $1 }
        END { print n + 0 }' "$stat")
    macros=$(awk -v s="$last" 'NR > s && $3 ~ /^fake(ram|regfile)/ { n += $1 }
        END { print n + 0 }' "$stat")
    core=$(awk '$1 == "clock" && $2 == "core_clk" { print $3 }' "$rpt/synth_unit.rpt")
    mac=$(awk '$1 == "clock" && $2 == "mac_clk" { print $3 }' "$rpt/synth_unit.rpt")
    through=$(awk '$1 == "through" { print ($2 == "none") ? "-" : $2 }' "$rpt/synth_unit.rpt")
    fail=$(awk '$1 == "clock" || $1 == "through" { n += $3 == "none" ? 0 : ($1 == "clock" ? $4 : $3) }
        END { print n + 0 }' "$rpt/synth_unit.rpt")
    [ -n "$cells" ] && [ -n "$area" ] && [ -n "$core" ] && [ -n "$through" ] ||
        { echo "synth: $unit: a figure is missing in $stat or $rpt/synth_unit.rpt"; exit 1; }
    printf '%-6s %9s %8s %6s %12s %10s %10s %10s %7s\n' "$unit" "$cells" "$flops" "$macros" \
        "$area" "$core" "${mac:--}" "$through" "$fail" | tee -a "$table.tmp"
done < "$root/syn/units.txt"
mv "$table.tmp" "$table"
echo "synth: table $table"
cat "$table"

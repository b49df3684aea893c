#!/usr/bin/env bash
# Synthesis and layout on IHP SG13G2
set -euo pipefail

cd "$(dirname "$0")/.."
root=$PWD
step=${1:-synth}
unit=${2:-}
if [[ -z $unit ]]; then
  [[ $step == pnr ]] && { echo "synth.sh: pnr needs a module name" >&2; exit 1; }
  unit=mw_top
fi

: "${FLOW_HOME:=/opt/orfs/flow}"
: "${PDK_ROOT:=/opt/pdk}"
export FLOW_HOME PDK_ROOT
# Yosys's abc can hang on a long TMPDIR
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
work=$root/build/syn
logs=$work/logs/ihp-sg13g2/$unit/base
results=$work/results/ihp-sg13g2/$unit/base
reports=$work/reports/ihp-sg13g2/$unit/base
mkdir -p "$work"

orfs() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$work" NUM_CORES="$cores" "$@"
}

# Print cells, macros and area from the synthesis statistics
cell_count() {
  awk '/^ +[0-9]+ +[0-9.eE+-]+ +cells$/ { cells = $1 }
       /^ +[0-9]+ +cells$/ { cells = $1 }
       /RM_IHPSG13_/ { macros += $1 }
       /Chip area for module/ { area = $NF }
       END { printf "cells %d\nmacros %d\narea_um2 %.0f\n", cells, macros, area }' "$reports/synth_stat.txt"
}

# Time the synthesized netlist at the slow corner
slow_timing() {
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
  local platform=$FLOW_HOME/platforms/ihp-sg13g2
  STA_TOP=$unit STA_NETLIST=$results/1_2_yosys.v STA_SDC=$root/syn/constraint.sdc \
    STA_LIBS="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(ls "$sram"/lib/*_slow_1p08V_125C.lib | tr '\n' ' ')" \
    STA_LEFS="$platform/lef/sg13g2_tech.lef $platform/lef/sg13g2_stdcell.lef $(ls "$sram"/lef/*.lef | tr '\n' ' ')" \
    STA_DONT_USE="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2" \
    STA_REPORT=$work/$unit.sta \
    openroad -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/$unit.sta.log" 2>&1
}

# Time the routed design with extracted parasitics at both corners
routed_timing() {
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
  local cells=$FLOW_HOME/platforms/ihp-sg13g2/lib
  STA_TOP=$unit STA_RESULTS=$results STA_REPORT=$work/$unit.signoff \
    STA_SLOW_LIBS="$cells/sg13g2_stdcell_slow_1p08V_125C.lib $(ls "$sram"/*_slow_1p08V_125C.lib | tr '\n' ' ')" \
    STA_FAST_LIBS="$cells/sg13g2_stdcell_fast_1p32V_m40C.lib $(ls "$sram"/*_fast_1p32V_m55C.lib | tr '\n' ' ')" \
    sta -no_init -no_splash -exit "$root/syn/signoff.tcl" > "$work/$unit.signoff.log" 2>&1
}

case $step in
  synth)
    echo "synth.sh: synthesizing $unit"
    orfs synth > "$work/$unit.synth.log" 2>&1 || { tail -30 "$work/$unit.synth.log"; exit 1; }
    echo "synth.sh: timing $unit at the slow corner"
    slow_timing || { tail -30 "$work/$unit.sta.log"; exit 1; }
    { echo "unit $unit"; cell_count; cat "$work/$unit.sta"; } | tee "$work/$unit.summary"
    syn/verdict.sh synth "$work/$unit.summary"
    ;;
  pnr)
    for stage in synth floorplan place cts route finish; do
      echo "synth.sh: $unit $stage"
      orfs "$stage" > "$work/$unit.$stage.log" 2>&1 || { tail -30 "$work/$unit.$stage.log"; exit 1; }
    done
    echo "synth.sh: timing $unit at both corners"
    routed_timing || { tail -30 "$work/$unit.signoff.log"; exit 1; }
    { echo "unit $unit"
      cell_count
      grep -h "Number of violations" "$logs/5_2_route.log" | tail -1 || true
      echo "read_db $results/6_final.odb; puts \"routed [design_is_routed -verbose]\"" \
        | openroad -no_init -no_splash -exit 2>&1 | grep "^routed" || true
      cat "$work/$unit.signoff"; } | tee "$work/$unit.pnr.summary"
    # The gate-level reset check from X and the netlist top-level test are not built yet, so
    # the verdict has no gate_reset figure and fails.
    syn/verdict.sh pnr "$work/$unit.pnr.summary"
    ;;
  macros)
    echo "synth.sh: building the SRAM macro check"
    models=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
    mkdir -p "$work/macros"
    verilator --binary --timing --assert -Wall -Wno-fatal -CFLAGS -O1 -Irtl \
      +define+MW_SRAM_MACROS +define+FUNCTIONAL -Mdir "$work/macros" -o sim \
      --top-module tb_sram_macros rtl/mw_ram_1p.sv rtl/mw_ram_1r1w.sv \
      syn/mw_sram_1p_macro.sv syn/mw_sram_2p_macro.sv \
      "$models"/RM_IHPSG13_1P_*x64_c2_bm_bist.v "$models"/RM_IHPSG13_2P_*x32_c2*.v \
      "$models"/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
      "$models"/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
      "$models"/RM_IHPSG13_2P_core_behavioral_ideal.v \
      syn/tb_sram_1p_check.sv syn/tb_sram_1r1w_check.sv syn/tb_sram_macros.sv \
      > "$work/macros/build.log" 2>&1 || { tail -30 "$work/macros/build.log"; exit 1; }
    "$work/macros/sim" +verilator+seed+1
    ;;
  *)
    echo "usage: syn/synth.sh synth [module] | pnr module | macros" >&2
    exit 1
    ;;
esac

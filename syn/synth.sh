#!/usr/bin/env bash
# Synthesis and layout on IHP SG13G2
set -euo pipefail

cd "$(dirname "$0")/.."
root=$PWD
step=${1:-synth}
unit=${2:-}
params=("${@:3}")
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

# A layout at reduced size sets top-level parameters and keeps its own results
variant=base
name=$unit
top_params=
if (( ${#params[@]} > 0 )); then
  variant=$(IFS=_; echo "${params[*]}" | tr -d '=')
  name=$unit.$variant
  for param in "${params[@]}"; do
    top_params+="${param%%=*} ${param#*=} "
  done
fi
logs=$work/logs/ihp-sg13g2/$unit/$variant
results=$work/results/ihp-sg13g2/$unit/$variant
reports=$work/reports/ihp-sg13g2/$unit/$variant
mkdir -p "$work"

orfs() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" FLOW_VARIANT="$variant" VERILOG_TOP_PARAMS="$top_params" \
    WORK_HOME="$work" NUM_CORES="$cores" "$@"
}

# Print cells, macros and area from the synthesis statistics. A hierarchical netlist gives its
# totals in the design hierarchy section, on the line of the top module.
cell_count() {
  awk '/^=== design hierarchy ===/ { hier = 1 }
       hier && !top && $1 ~ /^[0-9]+$/ && NF == 3 { cells = $1; top = 1 }
       !hier && /^ +[0-9]+ +[0-9.eE+-]+ +cells$/ { cells = $1 }
       !hier && /^ +[0-9]+ +cells$/ { cells = $1 }
       /Chip area for (top )?module/ { area = $NF }
       END { printf "cells %d\narea_um2 %.0f\n", cells, area }' "$reports/synth_stat.txt"
  echo "macros $(grep -c -E '^\s*RM_IHPSG13_\w+ ' "$results/1_2_yosys.v")"
}

# Time the synthesized netlist at the slow corner
slow_timing() {
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram
  local platform=$FLOW_HOME/platforms/ihp-sg13g2
  STA_TOP=$unit STA_NETLIST=$results/1_2_yosys.v STA_SDC=$root/syn/constraint.sdc \
    STA_LIBS="$platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(ls "$sram"/lib/*_slow_1p08V_125C.lib | tr '\n' ' ')" \
    STA_LEFS="$platform/lef/sg13g2_tech.lef $platform/lef/sg13g2_stdcell.lef $(ls "$sram"/lef/*.lef | tr '\n' ' ')" \
    STA_DONT_USE="sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2" \
    STA_REPORT=$work/$name.sta \
    openroad -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/$name.sta.log" 2>&1
}

# Time the routed design with extracted parasitics at both corners
routed_timing() {
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
  local cells=$FLOW_HOME/platforms/ihp-sg13g2/lib
  STA_TOP=$unit STA_RESULTS=$results STA_REPORT=$work/$name.signoff \
    STA_SLOW_LIBS="$cells/sg13g2_stdcell_slow_1p08V_125C.lib $(ls "$sram"/*_slow_1p08V_125C.lib | tr '\n' ' ')" \
    STA_FAST_LIBS="$cells/sg13g2_stdcell_fast_1p32V_m40C.lib $(ls "$sram"/*_fast_1p32V_m55C.lib | tr '\n' ' ')" \
    sta -no_init -no_splash -exit "$root/syn/signoff.tcl" > "$work/$name.signoff.log" 2>&1
}

# Start a netlist from X in Icarus, release reset and add the count of unknown control
# output bits to a summary. Inputs are held at zero. An output is data when a valid
# of its name's prefix qualifies it (mask_rsp_o by mask_rsp_valid_o), or a one-bit
# output named by its prefix (tag_free_tag_o by tag_free_o), when its name ends in
# _data, or when syn/gate_payload.txt lists it. An AXI struct port, known by its name
# or by its type in the RTL, is checked on its valid and ready fields.
gate_reset() {
  local netlist=$1 summary=$2
  local dir=$work/gate/$name
  local cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
  local count

  [[ -s $netlist ]] || { echo "synth.sh: no netlist $netlist" >&2; return 1; }
  rm -rf "$dir"
  mkdir -p "$dir"

  # Find the outputs that the RTL declares as AXI bundles, which the netlist keeps as plain vectors
  local rtl_file=$root/rtl/$unit.sv
  [[ -r $rtl_file ]] || rtl_file=/dev/null
  awk '$1 == "output" && $2 ~ /^(axi|axil|par)_(req|rsp)_t$/ {
         name = $NF
         sub(/[,);].*/, "", name)
         print name
       }' "$rtl_file" > "$dir/gate_axi_ports.txt"

  # List the ports of the unit
  awk -v unit="$unit" -v ports="$dir/gate_ports.svh" -v outputs="$dir/gate_outputs.svh" '
    function kind(name,   stem, prefix) {
      stem = name
      sub(/_o$/, "", stem)
      if (stem ~ /(^|_)(valid|ready)$/) return "control"
      if (stem ~ /axi/ || name in is_axi) return "axi"
      if (stem ~ /_data$/ || name in is_payload) return "data"
      for (prefix = stem; ; sub(/_[^_]*$/, "", prefix)) {
        if ((prefix "_valid_o") in is_output) return "data"
        if (prefix != stem && (prefix "_o") in is_bit) return "data"
        if (prefix !~ /_/) return "control"
      }
    }
    FILENAME ~ /gate_axi_ports/ { is_axi[$1] = 1; next }
    FILENAME ~ /gate_payload/ { if ($1 == unit) is_payload[$2 "_o"] = 1; next }
    $1 == "module" { inside = ($2 == unit || index($2, unit "(") == 1) }
    inside && ($1 == "input" || $1 == "output") {
      range = ($2 ~ /^\[/) ? $2 " " : ""
      name = ($2 ~ /^\[/) ? $3 : $2
      sub(/;.*/, "", name)
      if ($1 == "output") {
        order[count++] = name
        is_output[name] = 1
        if (range == "") is_bit[name] = 1
        print "wire " range name ";" > ports
      } else if (name != "clk_i" && name != "rst_ni") {
        print "wire " range name " = " "\x27" "0;" > ports
      }
    }
    inside && $1 == "endmodule" { exit }
    END {
      if (count == 0) { print "synth.sh: no output of " unit " in the netlist" > "/dev/stderr"; exit 1 }
      print "localparam int NumOutputs = " count ";" > ports
      for (i = 0; i < count; i++) printf "`GATE_OUTPUT(%d, %s, \"%s\")\n", i, order[i], kind(order[i]) > outputs
    }' "$dir/gate_axi_ports.txt" "$root/syn/gate_payload.txt" "$netlist" || return 1

  # Build with the cell and SRAM models
  echo "synth.sh: building the reset check of $unit on $(basename "$netlist")"
  iverilog -g2012 -gno-specify -DFUNCTIONAL -DGATE_UNIT="$unit" -I "$dir" -o "$dir/sim.vvp" \
    "$root/rtl/mw_pkg.sv" "$root/syn/tb_gate_reset.sv" "$netlist" \
    "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" -y "$sram" "$sram"/RM_IHPSG13_*_core_behavioral*.v \
    > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; return 1; }

  # Run and take the count
  echo "synth.sh: running the reset check of $unit"
  vvp -n "$dir/sim.vvp" > "$dir/sim.log" 2>&1 || { tail -30 "$dir/sim.log"; return 1; }
  grep "^gate_reset" "$dir/sim.log"
  count=$(awk '$1 == "gate_reset" && $2 ~ /^[0-9]+$/ { print $2 }' "$dir/sim.log")
  [[ -n $count ]] || { echo "synth.sh: no gate_reset figure in $dir/sim.log" >&2; return 1; }
  echo "gate_reset $count" >> "$summary"
}

# Flatten a netlist into the liberty functions of its cells, with the SRAM macros kept as
# instances. Arguments: the netlist, its top module and the output file.
flatten_cells() {
  local netlist=$1 top=$2 flat=$3
  local lib=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
  local macro

  {
    echo "read_liberty -ignore_miss_func $lib"
    for macro in $(grep -oE '^\s*RM_IHPSG13_\w+' "$netlist" | sort -u); do
      echo "read_liberty -lib $sram/${macro}_typ_1p20V_25C.lib"
    done
    echo "read_verilog $netlist"
    echo "hierarchy -top $top"
    echo "flatten"
    echo "opt_clean"
    echo "write_verilog -noattr $flat"
  } > "${flat%.v}.ys"
  echo "synth.sh: flattening $top into cell functions"
  yosys -q -l "${flat%.v}.log" -s "${flat%.v}.ys" || { tail -30 "${flat%.v}.log"; return 1; }
}

# Build the top testbench with netlists in place of their modules' RTL, run the smoke
# test and add the count of failed tests to a summary. Arguments: the summary, then
# module=netlist pairs (mw_top=... replaces every module).
gate_top() {
  local summary=$1
  shift
  local dir=$work/gate_top/$(basename "$summary" .summary)
  local cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
  local sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
  local pair module netlist index modules=() netlists=() excludes=()

  for pair in "$@"; do
    module=${pair%%=*}
    netlist=${pair#*=}
    [[ -s $netlist ]] || { echo "synth.sh: no netlist $netlist" >&2; return 1; }
    modules+=("$module")
    netlists+=("$netlist")
    excludes+=(-e "rtl/$module.sv")
  done
  mkdir -p "$dir"
  rm -f "$dir/top/results.txt"

  # Copy the cell models for Verilator. It ignores specify blocks, and only their timing
  # checks drive the delayed pin copies, so the copy reads the pins. It also updates a
  # sequential UDP at once, so that the next flop of the netlist takes the new value on
  # the same edge, so the copy delays every flop and latch state by 0.1 ns.
  sed -E -e '/^\s*specify/,/^\s*endspecify/d' -e '/^\s*wire delayed_/d' -e 's/delayed_//g' \
    -e 's/^(\s*)(ihp_(dff|latch)\w*) \((\w+), (.*)$/\1wire \4_state;\n\1\2 (\4_state, \5\n\1assign #0.1 \4 = \4_state;/' \
    "$cells/sg13g2_stdcell.v" > "$dir/sg13g2_stdcell.v"

  # List the RTL without the replaced modules, then the netlists and models. The flat
  # netlist of mw_top goes in as cell functions, because Verilator counts the instances of
  # a cell module once for every instance when it decides what to inline, which would take
  # about a day at a million cells.
  {
    if [[ " ${modules[*]} " == *" mw_top "* ]]; then
      grep -x -e '+incdir+.*' -e 'rtl/mw_pkg.sv' rtl/mw.f
      for index in "${!modules[@]}"; do
        [[ ${modules[index]} == mw_top ]] || continue
        flatten_cells "${netlists[index]}" mw_top "$dir/mw_top_flat.v" >&2 || return 1
      done
      echo "$dir/mw_top_flat.v"
    else
      grep -v -x -F "${excludes[@]}" rtl/mw.f
      printf '%s\n' "${netlists[@]}" "$dir/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"
    fi
    printf '%s\n' "$sram"/RM_IHPSG13_*_core_behavioral*.v
  } > "$dir/files.f"

  # Run smoke with a wall-clock limit for gate-level speed, which is about 200 cycles a
  # second with three unit netlists on a loaded machine
  echo "synth.sh: smoke test of the top testbench with ${modules[*]} from the netlist"
  # A netlist keeps no parameters, so the build drops the values that the RTL passes to a replaced
  # module (PINNOTFOUND). Its layout synthesized it at its defaults, which every instance of a
  # module laid out at full size in syn/layouts.txt also takes.
  TOP_FILES=$dir/files.f TOP_VFLAGS="+define+MW_NETLIST +define+FUNCTIONAL -y $sram -Wno-SPECIFYIGN -Wno-PINNOTFOUND" \
    WALL_LIMIT=${WALL_LIMIT:-14400} JOBS=${JOBS:-2} \
    scripts/run_top_tests.sh "$dir" dv/tests/top_tests.txt smoke || true
  [[ -s $dir/top/results.txt ]] || { echo "synth.sh: the smoke test gave no result" >&2; return 1; }
  echo "gate_top $(grep -c '^FAIL' "$dir/top/results.txt")" >> "$summary"
}

case $step in
  synth)
    echo "synth.sh: synthesizing $unit"
    orfs synth > "$work/$name.synth.log" 2>&1 || { tail -30 "$work/$name.synth.log"; exit 1; }
    echo "synth.sh: timing $unit at the slow corner"
    slow_timing || { tail -30 "$work/$name.sta.log"; exit 1; }
    { echo "unit $unit"; cell_count; cat "$work/$name.sta"; } | tee "$work/$name.summary"
    syn/verdict.sh synth "$work/$name.summary"
    ;;
  pnr)
    # Start the layout afresh from synthesis, because the flow rebuilds a stage only when its input
    # files are newer and would keep the results of an earlier synthesis, floorplan or repair setting
    orfs clean_synth clean_floorplan clean_place clean_cts clean_route clean_finish > "$work/$name.clean.log" 2>&1 \
      || { tail -30 "$work/$name.clean.log"; exit 1; }
    for stage in synth floorplan place cts route finish; do
      echo "synth.sh: $unit $stage"
      orfs "$stage" > "$work/$name.$stage.log" 2>&1 || { tail -30 "$work/$name.$stage.log"; exit 1; }
    done
    echo "synth.sh: timing $unit at both corners"
    routed_timing || { tail -30 "$work/$name.signoff.log"; exit 1; }
    { echo "unit $unit"
      cell_count
      grep -h "Number of violations" "$logs/5_2_route.log" | tail -1 || true
      echo "read_db $results/6_final.odb; puts \"routed [design_is_routed -verbose]\"" \
        | openroad -no_init -no_splash -exit 2>&1 | grep "^routed" || true
      cat "$work/$name.signoff"; } | tee "$work/$name.pnr.summary"
    gate_reset "$results/6_final.v" "$work/$name.pnr.summary" || echo "synth.sh: the reset check did not run"
    # A netlist at reduced size does not fit the ports of the full-size top
    if [[ $variant == base ]]; then
      gate_top "$work/$name.pnr.summary" "$unit=$results/6_final.v" || echo "synth.sh: the smoke test did not run"
    else
      echo "gate_top_skipped reduced_size" >> "$work/$name.pnr.summary"
    fi
    syn/verdict.sh pnr "$work/$name.pnr.summary"
    ;;
  layouts)
    # Lay out every unit of syn/layouts.txt, LAYOUT_JOBS at a time, and list the verdicts
    jobs=${LAYOUT_JOBS:-1}
    mkdir -p "$work/layouts"
    rm -f "$work/layouts"/*.verdict
    grep -v -e '^\s*#' -e '^\s*$' syn/layouts.txt | while read -r line; do
      echo "$line"
    done | xargs -P "$jobs" -I{} bash -c '
      read -r -a words <<< "{}"
      log=$0/layouts/$(IFS=.; echo "${words[*]}" | tr -d "=").log
      echo "synth.sh: layout of {}"
      if NUM_CORES=$1 syn/synth.sh pnr "${words[@]}" > "$log" 2>&1; then verdict=passed; else verdict=FAILED; fi
      echo "{} $verdict" > "${log%.log}.verdict"
      echo "synth.sh: layout of {} $verdict"' "$work" $(( (cores + jobs - 1) / jobs ))
    cat "$work/layouts"/*.verdict | sort | tee "$work/layouts.summary"
    expected=$(grep -c -v -e '^\s*#' -e '^\s*$' syn/layouts.txt)
    passed=$(grep -c ' passed$' "$work/layouts.summary" || true)
    echo "layouts passed $passed of $expected"
    (( passed == expected ))
    ;;
  gate_top)
    pairs=()
    for module in $unit; do
      pairs+=("$module=${NETLIST:-$work/results/ihp-sg13g2/$module/base/1_2_yosys.v}")
    done
    summary=$work/gate_top/${unit// /+}.summary
    mkdir -p "$work/gate_top"
    echo "unit $unit" > "$summary"
    gate_top "$summary" "${pairs[@]}" || echo "synth.sh: the smoke test did not run"
    syn/verdict.sh gate_top "$summary"
    ;;
  gate_reset)
    echo "unit $unit" > "$work/$name.gate.summary"
    gate_reset "${NETLIST:-$results/1_2_yosys.v}" "$work/$name.gate.summary" || echo "synth.sh: the reset check did not run"
    syn/verdict.sh gate_reset "$work/$name.gate.summary"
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
    echo "usage: syn/synth.sh synth [module] | pnr module [param=value ...] | layouts | gate_reset [module] | gate_top [modules] | macros" >&2
    exit 1
    ;;
esac

#!/usr/bin/env bash
# =============================================================================
# gate.sh
# Gate-level checks of the flow's unit netlists
# =============================================================================
# Usage: syn/gate.sh reset WORK_HOME UNIT...
#        syn/gate.sh top WORK_HOME [UNIT [RUN]]
# Prints one line per check and exits 1 when a check fails or cannot run.
set -u
cd "$(dirname "$0")/.."
root=$PWD
[ -n "${FLOW_HOME:-}" ] || { echo "GATE FAIL FLOW_HOME is not set"; exit 1; }
cells_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
jobs=${GATE_JOBS:-4}
sim_limit=${GATE_SIM_LIMIT:-1800}
run_limit=${GATE_RUN_LIMIT:-3600}

usage() {
  echo "usage: syn/gate.sh reset WORK_HOME UNIT... | syn/gate.sh top WORK_HOME [UNIT [RUN]]" >&2
  exit 2
}

[ $# -ge 2 ] || usage
mode=$1
work=$(cd "$2" 2>/dev/null && pwd) || { echo "GATE $mode FAIL no folder $2"; exit 1; }
shift 2

# Synthesized netlist of a unit (the flow's name changed from 1_synth.v)
synth_netlist() {
  local base=$work/results/asap7/$1/base
  local name
  for name in 1_synth.v 1_2_yosys.v; do
    [ -f "$base/$name" ] && { echo "$base/$name"; return 0; }
  done
  return 1
}

# =============================================================================
# Reset from X
# =============================================================================

# One netlist in Icarus with the ASAP7 cell models and the macro models.
# Prints one line and returns 1 on any failure.
reset_check() {
  local unit=$1
  local netlist=$2
  local out=$3
  local label
  label=$(basename "$netlist" .v)
  local head="GATE reset $unit $label"
  local cells=("$cells_dir"/*RVT*.v "$cells_dir/empty.v")
  local result unknown

  if ! python3 syn/gate_tb.py "$netlist" "$unit" "$out/${label}_tb.v" >"$out/$label.tb.log" 2>&1; then
    echo "$head FAIL testbench: $(tail -1 "$out/$label.tb.log")"
    return 1
  fi
  [ -f "${cells[0]}" ] || { echo "$head FAIL no cell models in $cells_dir"; return 1; }

  # The cell models' ifnone paths are refused with a "sorry" and their
  # specify blocks ignored, which zero-delay simulation does not need
  if ! iverilog -g2012 -o "$out/$label.vvp" -s thb_gate_reset_tb "$out/${label}_tb.v" "$netlist" \
    "${cells[@]}" dv/gate/*.v >"$out/$label.compile.log" 2>&1; then
    echo "$head FAIL Icarus compile, see $out/$label.compile.log"
    return 1
  fi
  if grep -q -i -E 'warning: .*port|unknown module|error' "$out/$label.compile.log"; then
    echo "$head FAIL Icarus port warning, see $out/$label.compile.log"
    return 1
  fi
  if ! timeout "$sim_limit" vvp -n "$out/$label.vvp" >"$out/$label.sim.log" 2>&1; then
    echo "$head FAIL Icarus run, see $out/$label.sim.log"
    return 1
  fi

  result=$(grep '^GATE_RESULT ' "$out/$label.sim.log")
  if [ -z "$result" ]; then
    echo "$head FAIL no result line, see $out/$label.sim.log"
    return 1
  fi
  unknown=$(awk '/^GATE_UNKNOWN /{ printf " %s", $2 }' "$out/$label.sim.log")
  read -r -a fields <<<"$result"
  if [ "${fields[8]}" != 0 ] || [ -n "$unknown" ]; then
    echo "$head FAIL unknown after reset:$unknown"
    return 1
  fi
  echo "$head PASS outputs ${fields[2]} control ${fields[4]} payload $(grep -c ' left out: ' "$out/$label.tb.log") cycles ${fields[6]}$(sed -n 's/^gate_tb: [^ ]* has no input \(.*\)/, no \1/p' "$out/$label.tb.log" | tr -d '\n')"
}

# Routed netlist, from the final result or else written from the routed
# database
routed_netlist() {
  local unit=$1
  local out=$2
  local base=$work/results/asap7/$unit/base
  if [ -f "$base/6_final.v" ]; then
    echo "$base/6_final.v"
  elif [ -f "$base/5_route.odb" ]; then
    printf 'read_db %s\nwrite_verilog %s\n' "$base/5_route.odb" "$out/5_route.v" >"$out/write_route.tcl"
    openroad -no_init -no_splash -exit "$out/write_route.tcl" >"$out/write_route.log" 2>&1 &&
      [ -s "$out/5_route.v" ] && echo "$out/5_route.v"
  fi
}

reset_unit() {
  local unit=$1
  local out=$work/gate/$unit
  local netlist status=0
  rm -rf "$out"
  mkdir -p "$out"
  if ! netlist=$(synth_netlist "$unit"); then
    echo "GATE reset $unit synth FAIL no synthesized netlist"
    return 1
  fi
  reset_check "$unit" "$netlist" "$out" || status=1
  if [ -f "$work/results/asap7/$unit/base/5_route.odb" ] || [ -f "$work/results/asap7/$unit/base/6_final.v" ]; then
    if netlist=$(routed_netlist "$unit" "$out"); then
      reset_check "$unit" "$netlist" "$out" || status=1
    else
      echo "GATE reset $unit 5_route FAIL no netlist written, see $out/write_route.log"
      status=1
    fi
  fi
  return $status
}

# The RAM wrappers on the macro models, against an array
models_check() {
  local out=$work/gate/models
  local result
  rm -rf "$out"
  mkdir -p "$out"
  if ! iverilog -g2012 -DTHB_SYNTH_MACROS -o "$out/macros.vvp" -s tb_gate_macros dv/gate/tb_gate_macros.sv \
    rtl/common/thb_ram_sp.v rtl/common/thb_ram_1r1w.v dv/gate/*.v >"$out/compile.log" 2>&1; then
    echo "GATE models FAIL Icarus compile, see $out/compile.log"
    return 1
  fi
  timeout "$sim_limit" vvp -n "$out/macros.vvp" >"$out/sim.log" 2>&1
  result=$(grep '^GATE_MACRO_RESULT ' "$out/sim.log")
  read -r -a fields <<<"$result"
  if [ "${fields[4]:-}" != 0 ] || [ "${fields[2]:-0}" = 0 ]; then
    echo "GATE models FAIL see $out/sim.log"
    return 1
  fi
  echo "GATE models PASS reads ${fields[2]}"
}

# Units side by side, GATE_JOBS at a time, lines in the order given
reset_all() {
  local unit status=0
  [ $# -gt 0 ] || usage
  command -v iverilog >/dev/null || { echo "GATE reset FAIL iverilog is not installed"; exit 1; }
  mkdir -p "$work/gate"
  models_check || status=1
  for unit in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    rm -f "$work/gate/$unit.status"
    (
      reset_unit "$unit" >"$work/gate/$unit.result" 2>&1
      echo $? >"$work/gate/$unit.status"
    ) &
  done
  wait
  for unit in "$@"; do
    cat "$work/gate/$unit.result"
    [ "$(cat "$work/gate/$unit.status" 2>/dev/null)" = 0 ] || status=1
  done
  return $status
}

# =============================================================================
# Top-level run
# =============================================================================

# The unit's netlist, flattened with the cell functions from the Liberty
# files, replaces its RTL in the top-level testbench. The testbench is built
# in a folder of links to the repository with its own file list.
top_run() {
  local unit=${1:-thb_ras}
  local run=${2:-regs}
  local out=$work/gate/top_$unit
  local tree=$out/tree
  local netlist plusargs rtl_file verdict rc entry
  local head="GATE top $unit $run"

  if ! netlist=$(synth_netlist "$unit"); then
    echo "$head FAIL no synthesized netlist"
    return 1
  fi
  plusargs=$(awk -v run="$run" '$1 == run { $1 = ""; print }' dv/top/top/runs)
  if [ -z "$plusargs" ]; then
    echo "$head FAIL no run $run in dv/top/top/runs"
    return 1
  fi
  rm -rf "$out"
  mkdir -p "$out"

  # Flat netlist
  if ! yosys -q -l "$out/flatten.log" -p "
      read_liberty -ignore_miss_func $(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_2*.lib* | tr '\n' ' ')
      read_liberty -lib $(ls "$lib_dir"/fake{ram7,regfile}_*.lib | tr '\n' ' ')
      read_verilog $netlist
      hierarchy -check -top $unit
      flatten
      opt_clean
      write_verilog -noattr $out/$unit.flat.v" >/dev/null 2>&1; then
    echo "$head FAIL yosys flatten, see $out/flatten.log"
    return 1
  fi

  # Parameters
  # The parent sets the unit's parameters, which a netlist no longer has. The
  # netlist takes them back with the values it was synthesized with (the RTL
  # defaults and the unit's THB_PARAMS line of syn/config.mk), and stops the
  # run when the parent gives other values.
  rtl_file=$(awk '!/^[-+]/ && NF' rtl/top.f | xargs grep -l -E "^module $unit( |\(|$)")
  if [ -z "$rtl_file" ]; then
    echo "$head FAIL no file of rtl/top.f holds module $unit"
    return 1
  fi
  awk -v unit="$unit" -v given="$(awk -v name="THB_PARAMS_$unit" '$1 == name { $1 = $2 = ""; print }' syn/config.mk)" '
    BEGIN { count = split(given, words, " "); for (i = 1; i < count; i += 2) value[words[i]] = words[i + 1] }
    $1 == "module" && $2 == unit { header = 1; next }
    header && /^\) \(/ { exit }
    header && $1 == "parameter" {
      line = $0
      sub(/^[ \t]*parameter[ \t]+/, "", line)
      sub(/,[ \t]*$/, "", line)
      name = line
      sub(/[ \t]*=.*/, "", name)
      sub(/^[^=]*=[ \t]*/, "", line)
      print name, (name in value) ? value[name] : line
    }' "$rtl_file" >"$out/parameters.txt"
  awk -v unit="$unit" -v parameters="$out/parameters.txt" '
    BEGIN {
      while ((getline line < parameters) > 0) {
        split(line, field, " ")
        name[++count] = field[1]
        sub(/^[^ ]+ /, "", line)
        value[count] = line
      }
    }
    { print }
    !done && $1 == "module" && index($2, unit "(") == 1 { inside = 1 }
    !done && inside && /\);[ \t]*$/ {
      guard = ""
      for (i = 1; i <= count; i++) {
        printf "  parameter %s = %s;\n", name[i], value[i]
        guard = guard (i > 1 ? " || " : "") name[i] " != (" value[i] ")"
      }
      if (count > 0) printf "  initial if (%s) $fatal(1, \"netlist synthesized with other parameters\");\n", guard
      done = 1
    }' "$out/$unit.flat.v" >"$out/$unit.v"

  # Links and file list
  mkdir -p "$tree/dv/top/top"
  ln -s "$root/rtl" "$tree/rtl"
  for entry in "$root"/dv/*; do
    [ "$(basename "$entry")" = top ] || ln -s "$entry" "$tree/dv/$(basename "$entry")"
  done
  ln -s "$root/dv/top/bfm" "$tree/dv/top/bfm"
  for entry in "$root"/dv/top/top/*; do
    [ "$(basename "$entry")" = test.f ] || ln -s "$entry" "$tree/dv/top/top/$(basename "$entry")"
  done
  {
    grep -v -x -F "$rtl_file" rtl/top.f
    echo "$out/$unit.v"
    ls "$root"/dv/gate/*.v
    grep -v -x -F -- "-f rtl/top.f" dv/top/top/test.f
  } >"$tree/dv/top/top/test.f"

  if ! (cd "$tree" && BUILD_OPT=${BUILD_OPT:--O1} BUILD_JOBS=${BUILD_JOBS:-4} "$root/scripts/build_test.sh" top "$out/obj") >"$out/build.log" 2>&1; then
    echo "$head FAIL build, see $out/build.log"
    return 1
  fi

  # shellcheck disable=SC2086
  timeout "$run_limit" stdbuf -oL "$out/obj/Vtb_top" +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
    $plusargs >"$out/$run.log" 2>&1
  rc=$?
  verdict=$(scripts/run_tests.sh --classify "top.$run" 1 "$rc" "$out/$run.log")
  case $verdict in
    PASS*) echo "$head PASS with $rtl_file replaced by $(basename "$netlist")" ;;
    *)
      echo "$head FAIL $verdict"
      return 1
      ;;
  esac
}

# The whole command is read before it runs, so an edit of this file during a
# long run cannot change what runs after it
{
  case $mode in
    reset) reset_all "$@" ;;
    top) top_run "$@" ;;
    *) usage ;;
  esac
  exit $?
}

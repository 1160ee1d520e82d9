#!/usr/bin/env bash
set -euo pipefail

top=dfh_top
list=rtl/dfh_top.f
out=${1:-build/power}
shift || true
units=("$@")
unit_root=${SYNTH_UNITS:?SYNTH_UNITS must name the unit netlists of make synth}
alone=${POWER_ALONE:-}
parts=${POWER_PARTS:-}
full_cycles=${POWER_FULL_CYCLES:-16000}
closed_cycles=${POWER_CLOSED_CYCLES:-76800}
platform=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7
mkdir -p "$out"

# The unit netlists come from make synth and are only read here, because a unit can take an
# hour to synthesize. A unit without one stops the run. POWER_ALONE names the units that are
# measured alone, and only those need a netlist.
if [ -n "$alone" ]; then
  units=()
  for unit in $alone; do
    units+=("dfh_$unit")
  done
fi
if [ ${#units[@]} -eq 0 ]; then
  echo "error: no units given"
  exit 1
fi
missing=""
for unit in "${units[@]}"; do
  dir=$unit_root/$unit
  if [ "$(cat "$dir/status" 2> /dev/null)" != 0 ] || [ ! -s "$dir/$unit.v" ] || [ ! -e "$dir/macros.txt" ]; then
    missing="$missing $unit"
  fi
done
if [ -n "$missing" ]; then
  echo "error: no finished netlist in $unit_root for$missing, run make synth or make synth-<unit> first"
  exit 1
fi

# slow corner, rvt
rm -rf "$out/lib" "$out/macros" "$out/glue"
mkdir -p "$out/lib" "$out/glue/views"
libs=""
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
           SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  source_lib=$(ls "$platform"/lib/NLDM/asap7sc7p5t_${lib}.lib* | head -n 1)
  target=$out/lib/asap7sc7p5t_${lib}.lib
  case $source_lib in
    *.gz) gunzip -c "$source_lib" > "$target" ;;
    *) cp "$source_lib" "$target" ;;
  esac
  libs="$libs $target"
done

# glue between the units, with the units as black boxes, stitched to the unit netlists
if [ -n "$alone" ] && [ -n "$parts" ]; then
  echo "error: POWER_ALONE and POWER_PARTS exclude each other"
  exit 1
fi
if [ -z "$alone" ]; then
  blackboxes=""
  for unit in "${units[@]}"; do
    blackboxes="$blackboxes --blackboxed-module $unit"
  done
  echo "synthesizing the glue of $top"
  mkdir -p "$out/glue/tmp"
  TMPDIR="$out/glue/tmp" SYNTH_TOP="$top" SYNTH_LIST="$list" SYNTH_OUT="$out/glue" SYNTH_LIBS="$libs" \
    SYNTH_READ_ARGS="$blackboxes" SYNTH_REUSE="" PLATFORM="$platform" \
    yosys -q -l "$out/glue/synth.log" -c syn/synth.tcl > /dev/null || { echo "error: synthesis of the glue failed"; exit 1; }
  rm -rf "$out/glue/tmp"
  perl -0pe 's/\n(  \S+) #\(\n.*?\n  \) (\S+ \()/\n$1 $2/gs' "$out/glue/$top.v" > "$out/glue.v"
  cp "$out/glue"/macros/*.lib "$out/glue/views/" 2> /dev/null || true
fi
if [ -z "$alone$parts" ]; then
  cp "$out/glue.v" "$out/$top.v"
fi
for unit in "${units[@]}"; do
  [ -n "$alone$parts" ] || cat "$unit_root/$unit/$unit.v" >> "$out/$top.v"
  cp "$unit_root/$unit"/macros/*.lib "$out/glue/views/" 2> /dev/null || true
done

# Each part holds the glue, the netlists of its own units and stubs of the others, and the part
# named glue holds stubs only. A part keeps its netlist file while the content is unchanged.
part_names=()
if [ -n "$parts" ]; then
  rm -f "$out/$top.v"
  mkdir -p "$out/parts/stubs"
  declare -A part_of
  part_names=(glue)
  for part in $parts; do
    part_names+=("${part//,/_}")
    for unit in ${part//,/ }; do
      if [ -n "${part_of[dfh_$unit]:-}" ] || [[ " ${units[*]} " != *" dfh_$unit "* ]]; then
        echo "error: POWER_PARTS names $unit twice or names no unit of the block"
        exit 1
      fi
      part_of[dfh_$unit]=${part//,/_}
    done
  done
  for unit in "${units[@]}"; do
    if [ -z "${part_of[$unit]:-}" ]; then
      echo "error: POWER_PARTS leaves out $unit"
      exit 1
    fi
    python3 syn/power_stub.py "$unit_root/$unit/$unit.v" "$unit" "$out/parts/stubs/$unit.v"
  done
  for name in "${part_names[@]}"; do
    netlist=$out/parts/$name.v
    {
      cat "$out/glue.v"
      for unit in "${units[@]}"; do
        if [ "${part_of[$unit]}" = "$name" ]; then
          cat "$unit_root/$unit/$unit.v"
        else
          cat "$out/parts/stubs/$unit.v"
        fi
      done
    } > "$netlist.new"
    if cmp -s "$netlist.new" "$netlist"; then
      rm "$netlist.new"
    else
      mv "$netlist.new" "$netlist"
    fi
  done
fi

# macro views with access energy and leakage, which a unit alone may lack
macro_libs=""
if [ -z "$alone" ] || ls "$out"/glue/views/*.lib > /dev/null 2>&1; then
  python3 syn/macro_power.py "$out/glue/views" "$out/macros" | tee "$out/macro_power.txt"
  macro_libs=$(ls "$out"/macros/*.lib | tr '\n' ' ')
fi

# workload driver around the rtl, tracing every signal, flop tables and small ram wrappers included
echo "building the workload driver"
verilator --cc --exe --build --trace --trace-max-array 1024 --trace-max-width 16384 -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1 -std=c++17" --top-module "$top" -Mdir "$out/obj" -o workload \
  -f "$list" "$PWD/dv/power/workload.cpp" > "$out/build.log" 2>&1 \
  || { tail -n 20 "$out/build.log"; exit 1; }

# Each workload is simulated and reduced to activity per bit. The activity is kept while the
# driver binary and the window are unchanged, because the full load runs for many minutes.
simulate() {
  local workload=$1 cycles=$2
  if [ "$out/$workload.activity" -nt "$out/obj/workload" ] && [ "$out/$workload.activity" -nt dv/power/activity.py ] \
    && [ "$(cat "$out/$workload.window" 2> /dev/null)" = "$cycles" ]; then
    echo "$workload: activity kept from the last run of the same driver"
    return 0
  fi
  rm -f "$out/$workload.activity" "$out/$workload.window" "$out/$workload.vcd"
  "$out/obj/workload" "+workload=$workload" "+window=$cycles" "+vcd=$out/$workload.vcd" \
    > "$out/$workload.run.log" 2>&1 || { cat "$out/$workload.run.log"; return 1; }
  grep -qx "PASS $workload" "$out/$workload.run.log" || { cat "$out/$workload.run.log"; return 1; }
  if [ ! -s "$out/$workload.vcd" ]; then
    echo "error: the $workload workload left no VCD"
    return 1
  fi
  python3 dv/power/activity.py "$out/$workload.vcd" "$out/$workload.activity" "$top" \
    >> "$out/$workload.run.log" 2>&1 || { cat "$out/$workload.run.log"; return 1; }
  rm -f "$out/$workload.vcd"
  echo "$cycles" > "$out/$workload.window"
  cat "$out/$workload.run.log"
}

# One report_power run, whose json report is the sign that it completed. A unit alone or a part
# keeps its report while its netlist, the activity and the power scripts are unchanged.
measure() {
  local workload=$1 module=$2 scope=$3 netlist=$4 result=$5 keep=${6:-} key
  key=$(stat -c '%n %Y' "$netlist" "$out/$workload.activity" syn/power.tcl syn/macro_power.py | md5sum)
  if [ -n "$scope$keep" ] && [ -s "$result.instances.json" ] && [ "$(cat "$result.key" 2> /dev/null)" = "$key" ]; then
    echo "$workload ${scope:-$keep}: report kept from the last run"
    return 0
  fi
  rm -f "$result.instances.json" "$result.key"
  POWER_TOP="$module" POWER_SCOPE="$scope" POWER_NETLIST="$netlist" POWER_CELL_LIBS="$libs" \
    POWER_MACRO_LIBS="$macro_libs" ACTIVITY="$out/$workload.activity" POWER_OUT="$result" \
    /usr/bin/time -v -o "$result.time" sta -no_init -no_splash -exit syn/power.tcl 2>&1 \
    | grep -v STA-1212 > "$result.power.log" || true
  grep -E '^(annotation|unit |error)' "$result.power.log" || true
  echo "$workload ${scope:-${keep:-$top}}: sta $(awk -F': ' '/Elapsed/ {print $2}' "$result.time"),\
 $(awk -F': ' '/Maximum resident/ {printf "%.1f", $2 / 1048576}' "$result.time") GB peak"
  if [ ! -s "$result.instances.json" ]; then
    echo "error: report_power of the $workload workload did not complete, see $result.power.log"
    return 1
  fi
  echo "$key" > "$result.key"
}

simulate full "$full_cycles"
simulate closed "$closed_cycles"

# The whole block, one workload after the other, because sta holds several gigabytes for it. A
# unit alone is measured in each of its instances, with its inputs and clock from the trace.
# A part holds a few gigabytes, so with POWER_JOBS at 2 or more both workloads run side by side.
if [ -n "$parts" ]; then
  for name in "${part_names[@]}"; do
    if [ "${POWER_JOBS:-2}" -lt 2 ]; then
      for workload in full closed; do
        measure "$workload" "$top" "" "$out/parts/$name.v" "$out/parts/$name.$workload" "$name"
      done
      continue
    fi
    measure full "$top" "" "$out/parts/$name.v" "$out/parts/$name.full" "$name" &
    full_job=$!
    measure closed "$top" "" "$out/parts/$name.v" "$out/parts/$name.closed" "$name" &
    closed_job=$!
    status=0
    wait $full_job || status=1
    wait $closed_job || status=1
    [ $status -eq 0 ] || exit 1
  done
  python3 dv/power/summary.py "$out" --parts "${part_names[@]}"
elif [ -z "$alone" ]; then
  for workload in full closed; do
    measure "$workload" "$top" "" "$out/$top.v" "$out/$workload"
  done
  python3 dv/power/summary.py "$out"
else
  mkdir -p "$out/alone"
  labels=()
  for unit in "${units[@]}"; do
    scopes=("u_${unit#dfh_}.")
    if [ "$unit" = dfh_rx ]; then
      scopes=()
      for port in 0 1 2 3 4 5 6 7; do
        scopes+=("g_port[$port].u_rx.")
      done
    fi
    for scope in "${scopes[@]}"; do
      labels+=("${scope%.}")
      for workload in full closed; do
        measure "$workload" "$unit" "$scope" "$unit_root/$unit/$unit.v" "$out/alone/${scope%.}.$workload"
      done
    done
  done
  python3 dv/power/summary.py "$out" "${labels[@]}"
fi

#!/usr/bin/env bash
set -euo pipefail

top=dfh_top
list=rtl/dfh_top.f
out=${1:-build/power}
shift || true
units=("$@")
full_cycles=${POWER_FULL_CYCLES:-16000}
closed_cycles=${POWER_CLOSED_CYCLES:-76800}
mkdir -p "$out"

# netlist of the synthesis flow without its timing run, units kept while their rtl is unchanged
echo "synthesizing into $out/synth"
SYNTH_TIMING=0 scripts/synth.sh "$top" "$list" "$out/synth" "${units[@]}" | tee "$out/synth_run.log"

# workload driver around the rtl, tracing the wide vectors and flop tables that the netlist keeps
echo "building the workload driver"
verilator --cc --exe --build --trace --trace-max-array 1024 --trace-max-width 16384 -j 2 \
  -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O1 -std=c++17" --top-module "$top" -Mdir "$out/obj" -o workload \
  dv/power/trace.vlt -f "$list" "$PWD/dv/power/workload.cpp" > "$out/build.log" 2>&1 \
  || { tail -n 20 "$out/build.log"; exit 1; }

# each workload is simulated, reduced to activity per bit and put through report_power
measure() {
  local workload=$1 cycles=$2
  "$out/obj/workload" "+workload=$workload" "+window=$cycles" "+vcd=$out/$workload.vcd" \
    > "$out/$workload.run.log" 2>&1 || return 1
  grep -qx "PASS $workload" "$out/$workload.run.log" || return 1
  python3 dv/power/activity.py "$out/$workload.vcd" "$out/$workload.activity" "$top" \
    >> "$out/$workload.run.log" 2>&1 || return 1
  NETLIST_DIR="$out/synth" ACTIVITY="$out/$workload.activity" POWER_OUT="$out/$workload" \
    sta -no_init -no_splash -exit syn/power.tcl > "$out/$workload.power.log" 2>&1 || return 1
  test -s "$out/$workload.instances.json"
}

# one workload after the other, because sta holds 8 to 12 GB for the whole netlist
status=0
measure full "$full_cycles" || status=1
measure closed "$closed_cycles" || status=1
for workload in full closed; do
  cat "$out/$workload.run.log"
  grep -E '^(cycles|annotated|estimated|not modelled)' "$out/$workload.power.log" || true
done
if [ $status -ne 0 ]; then
  echo "error: a workload did not complete, see $out/*.run.log and $out/*.power.log"
  exit 1
fi

python3 dv/power/summary.py "$out"

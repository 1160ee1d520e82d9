#!/usr/bin/env bash
set -euo pipefail

# a top named with its units is synthesized unit by unit and timed whole from one sdc
top=$1
list=$2
out=$3
shift 3
units=("$@")
unit_root=${SYNTH_UNITS:-$out/units}
jobs=${SYNTH_JOBS:-2}
memory_gb=${SYNTH_MEMORY_GB:-12}
platform=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7
mkdir -p "$out/lib"
start_run=$(date +%s)

megabytes() {
  du -sm "$@" 2> /dev/null | awk '{sum += $1} END {print sum + 0}'
}

# peak disk use of a folder, sampled until the sampler is stopped
sample_disk() {
  local peak=0 size
  while true; do
    size=$(megabytes "$1")
    if ((size > peak)); then
      peak=$size
      echo "$peak" > "$2"
    fi
    sleep 5
  done
}

run_watcher=""
trap '[ -z "$run_watcher" ] || kill "$run_watcher" 2> /dev/null || true' EXIT
sample_disk "$out" "$out/disk_peak" &
run_watcher=$!
disown "$run_watcher"

# slow corner, rvt
libs=""
for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
           SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  source_lib=$(ls "$platform"/lib/NLDM/asap7sc7p5t_${lib}.lib* | head -n 1)
  target=$out/lib/asap7sc7p5t_${lib}.lib
  if [ ! -f "$target" ]; then
    case $source_lib in
      *.gz) gunzip -c "$source_lib" > "$target" ;;
      *) cp "$source_lib" "$target" ;;
    esac
  fi
  libs="$libs $target"
done

# One module into its own folder, with its memory wrappers left as macros. Yosys and ABC write
# their scratch files into the folder, which is cleared when the module is done, so only the
# netlist, the macro views and the reports stay.
synthesize() {
  local module=$1 dir=$2 read_args=$3 reuse=$4
  local status=0 watcher
  mkdir -p "$dir"
  rm -rf "$dir/tmp" "$dir/status" "$dir/synth.log.gz"
  mkdir "$dir/tmp"
  sample_disk "$dir" "$dir/disk_peak" &
  watcher=$!
  TMPDIR="$dir/tmp" SYNTH_TOP="$module" SYNTH_LIST="$list" SYNTH_OUT="$dir" SYNTH_LIBS="$libs" \
    SYNTH_READ_ARGS="$read_args" SYNTH_REUSE="$reuse" PLATFORM="$platform" \
    /usr/bin/time -v -o "$dir/time.txt" yosys -q -l "$dir/synth.log" -c "${SYNTH_SCRIPT:-syn/synth.tcl}" > /dev/null || status=$?
  kill "$watcher" 2> /dev/null || true
  wait "$watcher" 2> /dev/null || true
  rm -rf "$dir/tmp" "$dir/gates.txt"
  if [ "$status" -ne 0 ]; then
    echo "error: synthesis of $module failed, see $dir/synth.log"
    echo "$status" > "$dir/status"
    return 1
  fi
  for file in "$module.v" area.rpt; do
    if [ ! -s "$dir/$file" ]; then
      echo "error: synthesis of $module left no $file"
      echo 1 > "$dir/status"
      return 1
    fi
  done
  if [ ! -e "$dir/macros.txt" ]; then
    echo "error: synthesis of $module left no macros.txt"
    echo 1 > "$dir/status"
    return 1
  fi

  local kept=""
  if grep -q "netlist kept" "$dir/synth.log"; then
    kept=", netlist kept as its elaborated rtl is unchanged"
  fi
  gzip -f "$dir/synth.log"
  if [ -s "$dir/arrays.txt" ]; then
    echo "$module: $(wc -l < "$dir/arrays.txt") arrays above 4096 bits outside the ram wrappers are flops," \
      "listed in $dir/arrays.txt"
  fi
  local wall memory
  wall=$(awk -F': ' '/Elapsed/ {print $2}' "$dir/time.txt")
  memory=$(awk -F': ' '/Maximum resident/ {printf "%.1f", $2 / 1048576}' "$dir/time.txt")
  # a netlist that keeps its hierarchy is counted whole in the design hierarchy section of its report
  local cells
  cells=$(awk -v top="$module" '/^=== design hierarchy ===/ {whole = 1}
    whole && $NF == top {count = $1; exit}
    !whole && / cells$/ && first == "" {first = $(NF - 2)}
    END {print whole ? count : first}' "$dir/area.rpt")
  echo "$module: $cells cells, $wall," \
    "$memory GB peak, disk $(cat "$dir/disk_peak" 2> /dev/null || echo 0) MB peak and" \
    "$(megabytes "$dir") MB kept$kept"
  echo 0 > "$dir/status"
}

# Units run side by side up to SYNTH_JOBS at a time. Another one starts only while SYNTH_MEMORY_GB
# are still available, because the largest units take several gigabytes each.
memory_free() {
  awk -v need="$memory_gb" '/MemAvailable/ {exit !($2 / 1048576 >= need)}' /proc/meminfo
}

reuse="syn/synth.tcl syn/ram_macros.tcl syn/macros.py syn/abc.script"
if [ ${#units[@]} -eq 0 ]; then
  # a unit alone shares its netlist with the block run when SYNTH_UNITS is given
  if [ -n "${SYNTH_UNITS:-}" ]; then
    synthesize "$top" "$unit_root/$top" "" "$reuse"
    rm -rf "$out/macros"
    cp -r "$unit_root/$top/macros" "$out/macros"
    cp "$unit_root/$top"/{"$top".v,area.rpt,macros.txt,arrays.txt} "$out/"
  else
    synthesize "$top" "$out" "" ""
  fi
  group=module
else
  blackboxes=""
  for unit in "${units[@]}"; do
    blackboxes="$blackboxes --blackboxed-module $unit"
  done
  names=("${units[@]}" "$top")
  for name in "${names[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ] || { [ "$(jobs -rp | wc -l)" -ge 1 ] && ! memory_free; }; do
      wait -n || true
    done
    if [ "$name" = "$top" ]; then
      synthesize "$top" "$out/glue" "$blackboxes" "" &
    else
      synthesize "$name" "$unit_root/$name" "" "$reuse" &
    fi
  done
  wait || true

  failed=""
  for name in "${units[@]}"; do
    if [ "$(cat "$unit_root/$name/status" 2> /dev/null)" != 0 ]; then
      failed="$failed $name"
    fi
  done
  if [ "$(cat "$out/glue/status" 2> /dev/null)" != 0 ]; then
    failed="$failed $top"
  fi
  if [ -n "$failed" ]; then
    echo "error: synthesis failed for$failed"
    exit 1
  fi

  # the top keeps its units as instances, so their netlists are stitched beneath it; the black boxes
  # carry the units' parameters, which the netlist reader of openroad does not accept
  perl -0pe 's/\n(  \S+) #\(\n.*?\n  \) (\S+ \()/\n$1 $2/gs' "$out/glue/$top.v" > "$out/$top.v"
  cat "$out/glue/macros.txt" > "$out/macros.txt"
  rm -rf "$out/macros"
  cp -r "$out/glue/macros" "$out/macros"
  for unit in "${units[@]}"; do
    cat "$unit_root/$unit/$unit.v" >> "$out/$top.v"
    cat "$unit_root/$unit/macros.txt" >> "$out/macros.txt"
    cp "$unit_root/$unit"/macros/*.{lef,lib,v} "$out/macros/" 2> /dev/null || true
  done
  group=unit
fi

# port shells of the macros for netlist readers that take no liberty
for model in "$out"/macros/*.v; do
  if [ -e "$model" ]; then
    awk '/^  reg /{exit} {print} END{print "endmodule"}' "$model"
  fi
done > "$out/macros.v"
echo "$(wc -l < "$out/macros.txt") memory wrappers kept as macros, listed in $out/macros.txt"
if [ "${SYNTH_TIMING:-1}" = 0 ]; then
  exit 0
fi

reports="unit_slack.rpt gate_slack.rpt worst_paths.rpt timing_max.rpt tns.rpt"
for report in $reports; do
  rm -f "$out/$report"
done
sta_status=0
SYNTH_TOP="$top" PLATFORM="$platform" SYNTH_LIBS="$libs" SYNTH_OUT="$out" SYNTH_SDC=syn/dfh.sdc \
  SYNTH_GROUP="$group" /usr/bin/time -v -o "$out/sta_time.txt" \
  openroad -no_init -no_splash -exit syn/sta.tcl 2>&1 | grep -v STA-1212 | tee "$out/sta.log" || sta_status=$?
for report in $reports; do
  if [ ! -s "$out/$report" ]; then
    echo "error: timing left no $report"
    exit 1
  fi
done

# the signed worst setup slack that syn/sta.tcl writes last into tns.rpt
worst=$(sed -n 's/^worst slack max \(-\{0,1\}[0-9][0-9]*\.[0-9]\)$/\1/p' "$out/tns.rpt")
if [ -z "$worst" ]; then
  echo "error: no worst setup slack in $out/tns.rpt"
  exit 1
fi
if [ "${worst#-}" != "$worst" ]; then
  echo "error: setup slack $worst ps is negative, see $out/worst_paths.rpt"
  exit 1
fi
if [ "$sta_status" -ne 0 ]; then
  echo "error: timing failed with status $sta_status, see $out/sta.log"
  exit 1
fi
if [ ${#units[@]} -eq 0 ]; then
  grep -E 'Chip area|cells$' "$out/area.rpt" | tail -n 2
fi
kill "$run_watcher" 2> /dev/null || true
echo "timing: $(awk -F': ' '/Elapsed/ {print $2}' "$out/sta_time.txt"), $(awk -F': ' '/Maximum resident/ \
  {printf "%.1f", $2 / 1048576}' "$out/sta_time.txt") GB peak"
echo "run: $(($(date +%s) - start_run)) s, disk $(cat "$out/disk_peak" 2> /dev/null || echo 0) MB peak and" \
  "$(megabytes "$out") MB kept in $out"
echo "worst setup slack $worst ps, reports in $out"

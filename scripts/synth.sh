#!/usr/bin/env bash
set -euo pipefail

# a top named with its units is synthesized unit by unit and timed whole from one sdc
top=$1
list=$2
out=$3
shift 3
units=("$@")
unit_root=${SYNTH_UNITS:-$out/units}
platform=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7
mkdir -p "$out/lib"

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

# one module into its own folder, with its memory wrappers left as macros
synthesize() {
  local module=$1 dir=$2 read_args=$3 reuse=$4
  mkdir -p "$dir"
  SYNTH_TOP="$module" SYNTH_LIST="$list" SYNTH_OUT="$dir" SYNTH_LIBS="$libs" SYNTH_READ_ARGS="$read_args" \
    SYNTH_REUSE="$reuse" PLATFORM="$platform" \
    yosys -q -l "$dir/synth.log" -c syn/synth.tcl > /dev/null
  if [ -s "$dir/arrays.txt" ]; then
    echo "$module: $(wc -l < "$dir/arrays.txt") arrays above 4096 bits outside the ram wrappers are flops," \
      "listed in $dir/arrays.txt"
  fi
}

if [ ${#units[@]} -eq 0 ]; then
  synthesize "$top" "$out" "" ""
else
  blackboxes=""
  for unit in "${units[@]}"; do
    blackboxes="$blackboxes --blackboxed-module $unit"
    dir=$unit_root/$unit
    start=$(date +%s)
    synthesize "$unit" "$dir" "" "syn/synth.tcl syn/ram_macros.tcl syn/macros.py syn/abc.script"
    if grep -q "netlist kept" "$dir/synth.log"; then
      echo "$unit: netlist kept, its elaborated rtl is unchanged"
    else
      echo "$unit: $(grep -m 1 -E 'cells$' "$dir/area.rpt" | awk '{print $(NF-2)}') cells in $(($(date +%s) - start)) s"
    fi
  done
  synthesize "$top" "$out/glue" "$blackboxes" ""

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

SYNTH_TOP="$top" PLATFORM="$platform" SYNTH_LIBS="$libs" SYNTH_OUT="$out" SYNTH_SDC=syn/dfh_top.sdc \
  openroad -no_init -no_splash -exit syn/sta.tcl | grep -v STA-1212 | tee "$out/sta.log"

# worst paths with rtl register names and logic depth, buffers and inverters not counted
python3 - "$out" <<'PYTHON' | tee "$out/worst_paths.rpt"
import re, sys
out = sys.argv[1]
names = dict(line.split(maxsplit=1) for line in open(out + "/registers.map").read().splitlines())
print("%8s %8s %5s  %s" % ("slack", "arrival", "depth", "startpoint -> endpoint"))
for block in open(out + "/timing_max.rpt").read().split("Startpoint: ")[1:]:
    start = block.split()[0]
    end = re.search(r"Endpoint: (\S+)", block).group(1)
    data = block.split("clock network delay")[1].split("data arrival time")[0]
    cells = re.findall(r"[\^v] \S+/\w+ \((\w+)\)", data)
    depth = sum(1 for cell in cells[2:-1] if not re.match(r"(BUF|INV|HB)", cell))
    arrival = float(re.search(r"([-\d.]+)\s+data arrival time", block).group(1))
    slack = float(re.search(r"([-\d.]+)\s+slack", block).group(1))
    print("%8.1f %8.1f %5d  %s -> %s" % (slack, arrival, depth, names.get(start, start), names.get(end, end)))
PYTHON
if [ ${#units[@]} -eq 0 ]; then
  grep -E 'Chip area|cells$' "$out/area.rpt" | tail -n 2
fi
echo "reports in $out"

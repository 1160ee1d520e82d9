#!/usr/bin/env bash
set -euo pipefail

top=$1
list=$2
out=$3
platform=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7
mkdir -p "$out/lib"

# slow corner, rvt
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
seq_lib=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# arrays above 4096 bits become macros, so their wrappers are black boxes
yosys -q -l "$out/memories.log" -p "
  read_slang -D SYNTHESIS --keep-hierarchy --top $top -f $list
  hierarchy -top $top
  proc
  memory_collect
  write_json $out/memories.json
"
# openroad links the netlist only with a module for every macro, so empty shells are written too
macros=$(python3 - "$out/memories.json" "$out/macros.v" <<'PYTHON'
import json, sys
design = json.load(open(sys.argv[1]))
with open(sys.argv[2], "w") as shells:
    for name, module in design["modules"].items():
        for cell in module["cells"].values():
            if cell["type"] == "$mem_v2":
                bits = int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2)
                if bits > 4096:
                    print(name)
                    ports = module["ports"]
                    shells.write("module \\%s (%s);\n" % (name, ", ".join(ports)))
                    for port, info in ports.items():
                        shells.write("  %s [%d:0] %s;\n" % (info["direction"], len(info["bits"]) - 1, port))
                    shells.write("endmodule\n")
                    break
PYTHON
)
# brackets of generate blocks are wildcards in a yosys selection
blackbox_cmd=""
for module in $macros; do
  blackbox_cmd="$blackbox_cmd blackbox ${module//[\[\]]/?};"
done
echo "$macros" | sed '/^$/d' > "$out/macros.txt"
echo "$(wc -l < "$out/macros.txt") memory wrappers kept as macros, listed in $out/macros.txt"

dont_use="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"
yosys -l "$out/synth.log" -q -p "
  read_slang -D SYNTHESIS --keep-hierarchy --top $top -f $list
  hierarchy -top $top
  $blackbox_cmd
  synth -top $top -flatten -noabc
  techmap -map $platform/yoSys/cells_latch_R.v
  dfflibmap -liberty $seq_lib $(for cell in $dont_use; do printf -- '-dont_use %s ' "$cell"; done)
  setundef -zero
  abc -D 2604 -script "$PWD/syn/abc.script" $(for lib in $libs; do printf -- '-liberty %s ' "$lib"; done) $(for cell in $dont_use; do printf -- '-dont_use %s ' "$cell"; done)
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  opt_clean -purge
  check
  tee -o $out/area.rpt stat $(for lib in $libs; do printf -- '-liberty %s ' "$lib"; done)
  write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
"
if grep -q 'did not match any module' "$out/synth.log"; then
  echo "error: a memory wrapper was not made a black box, see $out/synth.log"
  exit 1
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
grep -E 'Chip area|cells$' "$out/area.rpt" | tail -n 2
echo "reports in $out"

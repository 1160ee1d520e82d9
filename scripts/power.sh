#!/usr/bin/env bash
set -euo pipefail

top=dfh_top
list=rtl/dfh_top.f
out=${1:-build/power}
full_cycles=${POWER_FULL_CYCLES:-4000}
closed_cycles=${POWER_CLOSED_CYCLES:-76800}
mkdir -p "$out"

# netlist from the synthesis flow, made again when an rtl file is newer
synth=$out/synth
if [ ! -f "$synth/$top.v" ] || [ -n "$(find $(cat "$list") "$list" -newer "$synth/$top.v" | head -n 1)" ]; then
  echo "synthesizing into $synth"
  scripts/synth.sh "$top" "$list" "$synth" > "$out/synth_run.log"
fi

# workload driver around the rtl
echo "building the workload driver"
verilator --cc --exe --build --trace -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O1 -std=c++17" --top-module "$top" -Mdir "$out/obj" -o workload \
  -f "$list" "$PWD/dv/power/workload.cpp" > "$out/build.log" 2>&1 \
  || { tail -n 20 "$out/build.log"; exit 1; }

for workload in full closed; do
  cycles=$full_cycles
  [ "$workload" = closed ] && cycles=$closed_cycles
  "$out/obj/workload" "+workload=$workload" "+window=$cycles" "+vcd=$out/$workload.vcd" \
    | tee "$out/$workload.run.log"
  grep -qx "PASS $workload" "$out/$workload.run.log"

  # toggles and time high of every traced bit over the window, in netlist names
  python3 - "$out/$workload.vcd" "$out/$workload.activity" <<'PYTHON'
import sys
vcd, out = sys.argv[1], sys.argv[2]
signals = {}
scope = []
with open(vcd) as source:
    for line in source:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var":
            width, code, name = int(words[2]), words[3], words[4]
            low = 0
            if len(words) > 6 and words[5].startswith("["):
                bounds = words[5].strip("[]").split(":")
                low = min(int(bounds[0]), int(bounds[-1]))
            # ports come from the top scope, everything else from inside the design
            if scope == ["TOP"]:
                kind, path = "port", name
            elif scope[:2] == ["TOP", "dfh_top"]:
                kind, path = "net", ".".join(scope[2:] + [name])
            else:
                continue
            bits = [path] if width == 1 and len(words) <= 6 else ["%s[%d]" % (path, low + i) for i in range(width)]
            signals.setdefault(code, {"width": width, "names": []})["names"].append((kind, bits))
        elif words[0] == "$enddefinitions":
            break
    state = {code: [None, 0, [0] * s["width"], [0] * s["width"]] for code, s in signals.items()}
    time = start = None
    clock_toggles = 0
    clock_code = next((code for code, s in signals.items() if ("port", ["i_clk"]) in s["names"]), None)

    def change(code, value):
        entry = state.get(code)
        if entry is None:
            return
        previous, since, toggles, high = entry
        if previous is not None:
            bits = previous
            while bits:
                low = bits & -bits
                high[low.bit_length() - 1] += time - since
                bits ^= low
            bits = previous ^ value
            while bits:
                low = bits & -bits
                toggles[low.bit_length() - 1] += 1
                bits ^= low
        entry[0], entry[1] = value, time

    for line in source:
        head = line[0]
        if head == "#":
            time = int(line[1:])
            if start is None:
                start = time
        elif head == "b":
            value, code = line[1:].split()
            if code == clock_code and state[code][0] is not None and int(value, 2) != state[code][0]:
                clock_toggles += 1
            change(code, int(value, 2))
        elif head in "01":
            code = line[1:].strip()
            if code == clock_code and state[code][0] is not None and int(head) != state[code][0]:
                clock_toggles += 1
            change(code, int(head))
    stop = time
for code, entry in state.items():
    bits = entry[0] or 0
    while bits:
        low = bits & -bits
        entry[3][low.bit_length() - 1] += stop - entry[1]
        bits ^= low
cycles = clock_toggles / 2
if cycles < 1 or stop <= start:
    sys.exit("error: %s holds no clock cycles" % vcd)
with open(out, "w") as result:
    result.write("cycles %d\n" % cycles)
    for code, s in signals.items():
        toggles, high = state[code][2], state[code][3]
        for kind, bits in s["names"]:
            for index, name in enumerate(bits):
                result.write("%s %s %.6g %.6g\n" % (kind, name.replace(" ", ""), toggles[index] / cycles,
                                                   high[index] / (stop - start)))
print("%s: %d cycles, %d signals" % (vcd, cycles, len(signals)))
PYTHON

  NETLIST_DIR="$synth" ACTIVITY="$out/$workload.activity" PLATFORM="$FLOW_HOME/platforms/asap7" \
    openroad -no_init -no_splash -exit syn/power.tcl > "$out/$workload.power.log" 2>&1 \
    || { grep -v STA-1212 "$out/$workload.power.log" | tail -n 20; exit 1; }
  grep -E '^(cycles|annotated|Total)' "$out/$workload.power.log"
done

# dynamic power is internal plus switching, leakage is left out
python3 - "$out" <<'PYTHON'
import sys
out = sys.argv[1]
power = {}
for workload in ("full", "closed"):
    for line in open("%s/%s.power.log" % (out, workload)):
        words = line.split()
        if words[:1] == ["Total"] and len(words) >= 5:
            power[workload] = (float(words[1]), float(words[2]), float(words[3]))
            break
    else:
        sys.exit("error: no power report for %s" % workload)
print("%-8s %12s %12s %12s %12s" % ("workload", "internal W", "switching W", "dynamic W", "leakage W"))
for workload, (internal, switching, leakage) in power.items():
    print("%-8s %12.4g %12.4g %12.4g %12.4g" % (workload, internal, switching, internal + switching, leakage))
ratio = sum(power["closed"][:2]) / sum(power["full"][:2])
print("session closed over full load: %.1f%% (requirement: at most 10%%) %s" %
      (100 * ratio, "met" if ratio <= 0.10 else "not met"))
sys.exit(0 if ratio <= 0.10 else 1)
PYTHON

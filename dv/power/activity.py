import re
import sys

# toggles per clock cycle and time high of every traced bit, named as the netlist names it

vcd_file, activity_file, top = sys.argv[1:4]
MACRO_BITS = 4096
ARRAY_ROW = re.compile(r"^mem\[\d+\]$")

definitions = []
scope = []
source = open(vcd_file)
for line in source:
    words = line.split()
    if not words:
        continue
    if words[0] == "$scope":
        scope.append(words[2])
    elif words[0] == "$upscope":
        scope.pop()
    elif words[0] == "$var":
        definitions.append((tuple(scope), words))
    elif words[0] == "$enddefinitions":
        break

# the rows of a ram wrapper above 4096 bits sit inside a macro, which the netlist does not open
array_bits = {}
for path, words in definitions:
    if ARRAY_ROW.match(words[4]):
        array_bits[path] = array_bits.get(path, 0) + int(words[2])
macro_scopes = {path for path, bits in array_bits.items() if bits > MACRO_BITS}

signals = {}
for path, words in definitions:
    width, code, name = int(words[2]), words[3], words[4]
    if path in macro_scopes and ARRAY_ROW.match(name):
        continue
    low = 0
    if len(words) > 6 and words[5].startswith("["):
        bounds = words[5].strip("[]").split(":")
        low = min(int(bounds[0]), int(bounds[-1]))
    # ports from the harness scope, everything else from inside the design
    if len(path) == 1:
        kind, net = "port", name
    elif path[:2] == (path[0], top):
        kind, net = "net", ".".join(path[2:] + (name,))
    else:
        continue
    if width == 1 and len(words) <= 6:
        bits = [net]
    else:
        bits = ["%s[%d]" % (net, low + index) for index in range(width)]
    signals.setdefault(code, {"width": width, "names": []})["names"].append((kind, bits))


# counts are kept bit-sliced, one integer per bit of the count, so that a change of a wide
# vector costs a few integer operations rather than one per bit
def add(planes, mask, position):
    carry = mask
    while carry:
        while len(planes) <= position:
            planes.append(0)
        plane = planes[position]
        planes[position] = plane ^ carry
        carry &= plane
        position += 1


value = {}
since = {}
toggles = {code: [] for code in signals}
high = {code: [] for code in signals}
time = start = None


def settle(code, now):
    elapsed = now - since[code]
    bits = value[code]
    if bits and elapsed:
        position = 0
        while elapsed:
            if elapsed & 1:
                add(high[code], bits, position)
            elapsed >>= 1
            position += 1
    since[code] = now


clock_code = next((code for code, s in signals.items() if ("port", ["i_clk"]) in s["names"]), None)
clock_edges = 0
for line in source:
    head = line[0]
    if head == "#":
        time = int(line[1:])
        if start is None:
            start = time
        continue
    if head == "b":
        text, code = line[1:].split()
        new = int(text.replace("x", "0").replace("z", "0"), 2)
    elif head in "01xz":
        code = line[1:].strip()
        new = 1 if head == "1" else 0
    else:
        continue
    if code not in toggles:
        continue
    if code in value:
        changed = value[code] ^ new
        if changed:
            settle(code, time)
            add(toggles[code], changed, 0)
            if code == clock_code:
                clock_edges += 1
            value[code] = new
    else:
        value[code] = new
        since[code] = time
stop = time
source.close()
for code in value:
    settle(code, stop)

cycles = clock_edges / 2
if cycles < 1 or stop <= start:
    sys.exit("error: %s holds no clock cycles" % vcd_file)


def unslice(planes, width):
    counts = [0] * width
    for position, plane in enumerate(planes):
        weight = 1 << position
        while plane:
            low = plane & -plane
            counts[low.bit_length() - 1] += weight
            plane ^= low
    return counts


with open(activity_file, "w") as result:
    result.write("cycles %d\n" % cycles)
    for code, s in signals.items():
        toggle_counts = unslice(toggles[code], s["width"])
        high_counts = unslice(high[code], s["width"])
        for kind, bits in s["names"]:
            for index, name in enumerate(bits):
                result.write("%s %s %.6g %.6g\n" % (kind, name.replace(" ", ""), toggle_counts[index] / cycles,
                                                   high_counts[index] / (stop - start)))
print("%s: %d cycles, %d signals" % (vcd_file, cycles, len(signals)))

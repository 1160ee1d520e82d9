import math
import os
import re
import sys

# make synth keys its netlist reuse on syn/macros.py, so the power data goes into copies of its views
ACCESS_ENERGY = 2 * 1.345
ACCESS_BITS = 64
LEAKAGE_PER_BIT = 128.9 / (2048 * 39)
DEPTH_STEP = 0.10
WIDTH_STEP = 0.05

VIEW = re.compile(r"^fake(regfile|ram)_dfh_(\d+)x(\d+)(?:_l(\d+))?$")


def line_factor(depth, width):
    return 1 + DEPTH_STEP * math.log2(max(depth, 64) / 64) + WIDTH_STEP * math.log2(max(width, 64) / 64)


def access_energy(depth, width):
    return ACCESS_ENERGY * width / ACCESS_BITS * line_factor(depth, width)


def energy_group(when, energy):
    return [
        "            internal_power() {",
        '                when : "%s";' % when,
        '                rise_power(scalar) { values ("%.4f"); }' % energy,
        '                fall_power(scalar) { values ("0.0"); }',
        "            }",
    ]


def power_groups(kind, depth, width, lanes):
    energy = access_energy(depth, width)
    if kind == "regfile":
        read, write = "i_rd_en", "i_wr_en"
    else:
        read, write = "i_en & !i_wr", "i_en & i_wr"
    groups = energy_group(read, energy)
    if lanes == 1:
        groups += energy_group("%s & i_wr_lanes" % write, energy)
    else:
        for lane in range(lanes):
            groups += energy_group("%s & i_wr_lanes[%d]" % (write, lane), energy / lanes)
    return groups, energy


def annotate(text, view):
    match = VIEW.match(view)
    if not match:
        sys.exit("error: %s is not a macro view of syn/macros.py" % view)
    kind, depth, width = match.group(1), int(match.group(2)), int(match.group(3))
    lanes = int(match.group(4) or 1)
    groups, energy = power_groups(kind, depth, width, lanes)
    leakage = LEAKAGE_PER_BIT * depth * width

    # the access energy goes on the clock pin, one group per enable condition
    lines = text.split("\n")
    clock = [index for index, line in enumerate(lines) if line.strip() == "pin(i_clk) {"]
    cell = [index for index, line in enumerate(lines) if line.strip() == "cell(%s) {" % view]
    if len(clock) != 1 or len(cell) != 1 or "internal_power" in text or "cell_leakage_power" in text:
        sys.exit("error: %s does not have the layout that syn/macros.py writes" % view)
    end = clock[0] + 1
    while lines[end].strip() != "}":
        end += 1
    lines[end:end] = groups

    # OpenSTA ignores the activity set on an output that has no function, so the read data is
    # given the state of a flop
    output = [index for index, line in enumerate(lines) if line.strip() in ("bus(o_rd_data) {", "pin(o_rd_data) {")]
    if len(output) != 1:
        sys.exit("error: %s has no o_rd_data pin" % view)
    lines.insert(output[0] + 1, '            function : "IQ";')
    read_enable = "i_rd_en" if kind == "regfile" else "i_en"
    lines[cell[0] + 1:cell[0] + 1] = [
        "        cell_leakage_power : %.3f;" % leakage,
        "        ff(IQ, IQN) {",
        '            clocked_on : "i_clk";',
        '            next_state : "%s";' % read_enable,
        "        }",
    ]
    return "\n".join(lines), energy, leakage


def main():
    source_dir, target_dir = sys.argv[1:3]
    os.makedirs(target_dir, exist_ok=True)
    views = sorted(name[:-4] for name in os.listdir(source_dir) if name.endswith(".lib"))
    if not views:
        sys.exit("error: no macro views in %s" % source_dir)
    print("%-32s %12s %12s" % ("view", "access pJ", "leakage uW"))
    for view in views:
        with open(os.path.join(source_dir, view + ".lib")) as source:
            text, energy, leakage = annotate(source.read(), view)
        with open(os.path.join(target_dir, view + ".lib"), "w") as target:
            target.write(text)
        print("%-32s %12.3f %12.3f" % (view, energy, leakage))


if __name__ == "__main__":
    main()

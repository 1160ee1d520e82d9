import re
import sys

# A unit that a part of make power leaves out keeps its ports, and each output bit is driven by a
# buffer with an open input, whose output takes the traced activity of the port. The loads of the
# other units then see the traced activity, and the unit's own logic is not read.

BUFFER = "BUFx2_ASAP7_75t_R"
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")


def stub(text, unit):
    start = text.find("module %s(" % unit)
    if start < 0:
        sys.exit("error: no module %s in its netlist" % unit)
    header_end = text.index(";", start)
    lines = [text[start:header_end + 1]]
    buffers = []
    for line in text[header_end + 1:].split("\n"):
        if line.startswith("endmodule"):
            break
        match = PORT.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if direction == "inout":
            sys.exit("error: %s has an inout port %s" % (unit, name))
        lines.append(line.rstrip())
        if direction != "output":
            continue
        if high is None:
            buffers.append(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            for bit in range(int(low), int(high) + step, step):
                buffers.append("%s[%d]" % (name, bit))
    for index, bit in enumerate(buffers):
        lines.append("  %s stub_%d (.Y(%s));" % (BUFFER, index, bit))
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    netlist, unit, target = sys.argv[1:4]
    with open(netlist) as source:
        text = source.read()
    with open(target, "w") as result:
        result.write(stub(text, unit))


if __name__ == "__main__":
    main()

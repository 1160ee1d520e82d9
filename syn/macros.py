import json
import sys

# a ram wrapper holding more than 4096 bits becomes a macro, and gets an empty shell for openroad
MACRO_BITS = 4096
WRAPPERS = ("dfh_ram_1r1w$", "dfh_ram_1p$")

design_file, shells_file, arrays_file = sys.argv[1:4]
design = json.load(open(design_file))
macros = []
arrays = []
with open(shells_file, "w") as shells:
    for name, module in design["modules"].items():
        memories = [cell for cell in module["cells"].values() if cell["type"] == "$mem_v2"]
        bits = [int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2) for cell in memories]
        if not name.startswith(WRAPPERS):
            arrays += ["%s %d" % (name, size) for size in bits if size > MACRO_BITS]
            continue
        if not any(size > MACRO_BITS for size in bits):
            continue
        macros.append(name)
        ports = module["ports"]
        shells.write("module \\%s (%s);\n" % (name, ", ".join(ports)))
        for port, info in ports.items():
            shells.write("  %s [%d:0] %s;\n" % (info["direction"], len(info["bits"]) - 1, port))
        shells.write("endmodule\n")

# arrays outside the wrappers stay flops, so they are listed for their owners
with open(arrays_file, "w") as listing:
    listing.writelines(line + "\n" for line in arrays)
print("\n".join(macros))

import re
import sys

STANDARD_CELL = re.compile(r"_ASAP7_75t_[RLS]$")
FLOP = re.compile(r"^DFF")
MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE_LINE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")


def plain(name):
    return name[1:] if name.startswith("\\") else name


# The slang front end gives every instance a module of its own, named <module>$<unit>.<path>, and
# any other cell that is not a standard cell is a ram macro.
def read_netlist(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                current = {"cells": 0, "flops": 0, "macros": [], "children": []}
                modules[plain(match.group(1))] = current
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = INSTANCE_LINE.match(line)
            if current is None or not match:
                continue
            kind, instance = plain(match.group(1)), plain(match.group(2))
            if STANDARD_CELL.search(kind):
                current["cells"] += 1
                current["flops"] += bool(FLOP.match(kind))
            else:
                current["children"].append((kind, instance))
    for name, module in modules.items():
        children = []
        for kind, instance in module["children"]:
            if kind in modules:
                children.append((kind, instance))
            else:
                module["macros"].append((kind, instance))
        module["children"] = children
    return modules


def totals(modules, name, memo):
    if name not in memo:
        module = modules[name]
        cells, flops, macros = module["cells"], module["flops"], len(module["macros"])
        for kind, _ in module["children"]:
            child = totals(modules, kind, memo)
            cells, flops, macros = cells + child[0], flops + child[1], macros + child[2]
        memo[name] = (cells, flops, macros)
    return memo[name]


# An instance above the limit is opened into its own logic, its macros and its children. Instances
# of one generate loop with the same module share a row.
def rows_of(modules, name, prefix, limit, memo, rows):
    module = modules[name]
    base = name.split("$")[0]
    rows.append((prefix + "own logic" if prefix else "own logic", base, 1, module["cells"], module["flops"], 0))
    macros = module["macros"]
    if len(macros) == 1:
        rows.append((prefix + macros[0][1], "macro " + macros[0][0], 1, 0, 0, 1))
    elif macros:
        rows.append((prefix + "macros", "macros listed below", len(macros), 0, 0, len(macros)))

    groups = {}
    for kind, instance in module["children"]:
        key = (kind.split("$")[0], re.sub(r"\[\d+\]", "[*]", instance))
        groups.setdefault(key, []).append((kind, instance))
    for (child_base, pattern), members in groups.items():
        sizes = [totals(modules, kind, memo) for kind, _ in members]
        if len(members) == 1 and sizes[0][0] > limit and modules[members[0][0]]["children"]:
            rows_of(modules, members[0][0], prefix + members[0][1] + ".", limit, memo, rows)
            continue
        label = prefix + (members[0][1] if len(members) == 1 else pattern)
        rows.append((label, child_base, len(members), sum(size[0] for size in sizes),
                     sum(size[1] for size in sizes), sum(size[2] for size in sizes)))


def macros_of(modules, name, prefix, found):
    for view, instance in modules[name]["macros"]:
        found.append((prefix + instance, view))
    for kind, instance in modules[name]["children"]:
        macros_of(modules, kind, prefix + instance + ".", found)
    return found


def flattened_count(report):
    try:
        with open(report) as area:
            for line in area:
                if line.rstrip().endswith(" cells"):
                    return "against {:,} flattened".format(int(line.split()[0]))
    except OSError:
        pass
    return "no flattened count, as %s is missing" % report


def main():
    netlist, top, limit, flattened_report = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
    modules = read_netlist(netlist)
    if top not in modules:
        sys.exit("error: no module %s in %s" % (top, netlist))
    memo = {}
    rows = []
    rows_of(modules, top, "", limit, memo, rows)
    rows.sort(key=lambda row: -(row[3] + row[5]))

    header = ("Instance", "Module", "Count", "Cells", "Flops", "Macros")
    table = [header] + [(row[0], row[1], str(row[2]), "{:,}".format(row[3]), "{:,}".format(row[4]), str(row[5]))
                        for row in rows]
    cells, flops, macros = totals(modules, top, memo)
    table.append(("total", top, "", "{:,}".format(cells), "{:,}".format(flops), str(macros)))
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    for row in table:
        print("  ".join(text.ljust(width) if column < 2 else text.rjust(width)
                        for column, (text, width) in enumerate(zip(row, widths))))
    whole = cells + macros
    print("%s: {:,} cells with the hierarchy kept, macros included, %s".format(whole)
          % (top, flattened_count(flattened_report)))
    for path, view in macros_of(modules, top, "", []):
        print("macro %s %s" % (path, view))
    print("instances above %s cells are opened into their own logic and children, and cells, flops and"
          " macros of a repeated row are those of all its instances" % "{:,}".format(limit))


main()

import json
import re
import sys

# dynamic power is internal plus switching, leakage is left out

out = sys.argv[1]
LIMIT = 0.10
WORKLOADS = ("full", "closed")


# unit of a leaf cell from its instance path, glue logic and clock gates belong to the top
def unit(name):
    name = name.replace("\\", "")
    if "/" not in name:
        return "top"
    return re.sub(r"^g_port\[(\d+)\]\.(\w+)$", r"\2[\1]", name.split("/")[0])


units = {}
cells = {}
total = {}
for workload in WORKLOADS:
    cells[workload] = json.load(open("%s/%s.instances.json" % (out, workload)))
    total[workload] = [sum(cell[kind] for cell in cells[workload]) for kind in ("internal", "switching", "leakage")]
    for cell in cells[workload]:
        entry = units.setdefault(unit(cell["name"]), {w: 0.0 for w in WORKLOADS})
        entry[workload] += cell["internal"] + cell["switching"]

print("%-8s %12s %12s %12s %12s" % ("workload", "internal W", "switching W", "dynamic W", "leakage W"))
for workload in WORKLOADS:
    internal, switching, leakage = total[workload]
    print("%-8s %12.4g %12.4g %12.4g %12.4g" % (workload, internal, switching, internal + switching, leakage))

print("\ndynamic power per unit")
print("%-10s %12s %12s" % ("unit", "full W", "closed W"))
for name, entry in sorted(units.items(), key=lambda item: -item[1]["closed"]):
    print("%-10s %12.4g %12.4g" % (name, entry["full"], entry["closed"]))

print("\nhighest dynamic power with the session closed")
closed = sorted(cells["closed"], key=lambda cell: -(cell["internal"] + cell["switching"]))
for cell in closed[:10]:
    print("%12.4g  %s" % (cell["internal"] + cell["switching"], cell["name"]))

# registers whose output net carries no traced name, grouped by unit and by name with indices removed
missing = {}
patterns = {}
for line in open("%s/full.unannotated" % out):
    cell, name = line.split()
    missing[unit(cell)] = missing.get(unit(cell), 0) + 1
    pattern = re.sub(r"\[\d+\]", "[]", name)
    patterns[pattern] = patterns.get(pattern, 0) + 1
print("\nregister outputs not annotated, per unit: %s" %
      ", ".join("%s %d" % item for item in sorted(missing.items(), key=lambda item: -item[1])))
for pattern, count in sorted(patterns.items(), key=lambda item: -item[1])[:8]:
    print("%8d  %s" % (count, pattern))

ratio = sum(total["closed"][:2]) / sum(total["full"][:2])
print("\nsession closed over full load: %.1f%% (requirement: at most %d%%) %s" %
      (100 * ratio, 100 * LIMIT, "met" if ratio <= LIMIT else "not met"))
sys.exit(0 if ratio <= LIMIT else 1)

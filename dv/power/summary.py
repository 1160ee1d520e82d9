import json
import re
import sys

# dynamic power is internal plus switching, leakage is left out

out = sys.argv[1]
LIMIT = 0.10
WORKLOADS = ("full", "closed")


# sta escapes the brackets of instance names, which json does not allow
def load(path):
    with open(path) as source:
        text = source.read()
    return json.loads(re.sub(r'\\(?=[^"\\/bfnrtu])', "", text))


def unit_name(instance):
    return re.sub(r"^g_port\[(\d+)\]\.(\w+)$", r"\2[\1]", instance)


# the report lists every unit instance and also every leaf cell inside it, so only the
# top-level entries (unit instances and the glue between them) add up to the total
def split(entries):
    parents = {entry["name"].split("/")[0] for entry in entries if "/" in entry["name"]}
    units = {}
    leaves = []
    for entry in entries:
        power = [entry["internal"], entry["switching"], entry["leakage"]]
        name = entry["name"]
        if "/" in name:
            leaves.append((entry["internal"] + entry["switching"], name))
        elif name in parents:
            units[unit_name(name)] = power
        else:
            glue = units.setdefault("top", [0.0, 0.0, 0.0])
            for kind in range(3):
                glue[kind] += power[kind]
            leaves.append((entry["internal"] + entry["switching"], name))
    return units, leaves


units = {}
leaves = {}
total = {}
for workload in WORKLOADS:
    units[workload], leaves[workload] = split(load("%s/%s.instances.json" % (out, workload)))
    total[workload] = [sum(power[kind] for power in units[workload].values()) for kind in range(3)]

print("%-8s %12s %12s %12s %12s" % ("workload", "internal W", "switching W", "dynamic W", "leakage W"))
for workload in WORKLOADS:
    internal, switching, leakage = total[workload]
    print("%-8s %12.4g %12.4g %12.4g %12.4g" % (workload, internal, switching, internal + switching, leakage))

print("\ndynamic power per unit")
print("%-10s %12s %12s" % ("unit", "full W", "closed W"))
names = sorted(units["full"], key=lambda name: -sum(units["closed"].get(name, [0.0, 0.0])[:2]))
for name in names:
    full = sum(units["full"][name][:2])
    closed = sum(units["closed"].get(name, [0.0, 0.0])[:2])
    print("%-10s %12.4g %12.4g" % (name, full, closed))

print("\nhighest dynamic power with the session closed")
for power, name in sorted(leaves["closed"], reverse=True)[:10]:
    print("%12.4g  %s" % (power, name))

# registers whose output net carries no traced name, grouped by unit and by name with indices removed
missing = {}
patterns = {}
for line in open("%s/full.unannotated" % out):
    cell, name = line.split()
    owner = unit_name(cell.replace("\\", "").split("/")[0]) if "/" in cell else "top"
    missing[owner] = missing.get(owner, 0) + 1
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

import json
import re
import sys

# dynamic power is internal plus switching, leakage is given apart

out = sys.argv[1]
alone = sys.argv[2:]
parts = []
if alone[:1] == ["--parts"]:
    parts, alone = alone[1:], []
LIMIT = 0.10
WORKLOADS = ("full", "closed")
BANK = re.compile(r"^u_buf/g_bank\[(\d+)\]\.")
ORIGINS = ("traced", "vector", "array", "stopped", "mean", "tied", "propagated", "clock", "constant", "unknown")
NUMBER = r"[-+]?\d+(?:\.\d*)?(?:[eE][-+]?\d+)?"


def fail(message):
    sys.exit("error: %s" % message)


# sta escapes the brackets of instance names, which json does not allow
def load(path):
    try:
        with open(path) as source:
            text = source.read()
        entries = json.loads(re.sub(r'\\(?=[^"\\/bfnrtu])', "", text))
    except (OSError, ValueError) as error:
        fail("%s: %s" % (path, error))
    for entry in entries:
        if not isinstance(entry.get("name"), str) or not all(
            isinstance(entry.get(kind), (int, float)) for kind in ("internal", "switching", "leakage")
        ):
            fail("%s: unparsed entry %s" % (path, entry))
    return entries


def unit_name(instance):
    return re.sub(r"^g_port\[(\d+)\]\.(\w+)$", r"\2[\1]", instance)


# time asleep of each buffer bank, from the workload's activity
def sleep_duty(path):
    duty = {}
    with open(path) as source:
        for line in source:
            match = re.match(r"^net bank_sleep\[(\d+)\] (%s) (%s)$" % (NUMBER, NUMBER), line)
            if match:
                duty[int(match.group(1))] = float(match.group(3))
    if len(duty) != 8:
        fail("%s traces %d of the 8 bank_sleep bits" % (path, len(duty)))
    return duty


# The report lists every unit instance and also every cell inside it. Units add up from the
# top-level entries (unit instances and the glue between them), and the macros inside each unit
# are summed apart. A sleeping bank holds no cell, so it leaks nothing while asleep.
def split(entries, macros, duty):
    parents = {entry["name"].split("/")[0] for entry in entries if "/" in entry["name"]}
    units = {}
    for entry in entries:
        name = entry["name"]
        owner = unit_name(name.split("/")[0]) if "/" in name or name in parents else "glue"
        unit = units.setdefault(owner, {"dynamic": 0.0, "leakage": 0.0, "ram": 0.0, "ram_leakage": 0.0})
        dynamic = entry["internal"] + entry["switching"]
        if name in macros:
            unit["ram"] += dynamic
            bank = BANK.match(name)
            asleep = duty[int(bank.group(1))] if bank else 0.0
            saved = entry["leakage"] * asleep
            unit["ram_leakage"] += entry["leakage"] - saved
            unit["leakage"] -= saved
        elif "/" in name:
            continue
        if name in parents or "/" not in name:
            unit["dynamic"] += dynamic
            unit["leakage"] += entry["leakage"]
    return units


# the annotation lines of syn/power.tcl, every one of which must parse
def annotation(path):
    rows = {}
    traced = None
    with open(path) as source:
        for line in source:
            if line.startswith("annotation "):
                fields = line.split()
                if len(fields) != 3 + len(ORIGINS) + 1 or not all(field.isdigit() for field in fields[3:]):
                    fail("%s: unparsed line: %s" % (path, line.strip()))
                rows[(fields[1], fields[2])] = dict(zip(ORIGINS + ("other",), map(int, fields[3:])))
    if not rows:
        fail("%s holds no annotation report" % path)
    return rows


# A unit measured alone has no instance of its own in the report, so one is made from the sum of
# its cells, and its cells are put beneath it as in the block.
def nest(label, entries):
    parent = {"name": label}
    for kind in ("internal", "switching", "leakage"):
        parent[kind] = sum(entry[kind] for entry in entries)
    return [parent] + [dict(entry, name="%s/%s" % (label, entry["name"])) for entry in entries]


def results():
    if parts:
        return [("", "%s/parts/%s.%%s" % (out, name)) for name in parts]
    if not alone:
        return [("", "%s/%%s" % out)]
    return [(label, "%s/alone/%s.%%s" % (out, label)) for label in alone]


# the unit of a report entry or census row (u_rx[3] is rx), or glue
def module_of(unit):
    return re.sub(r"^u_(\w+?)(\[\d+\])?$", r"\1", unit)


# Every part but the one named glue holds some units in full and the others as stubs. A unit
# counts in full from its own part. In every other part it adds what its stub there gives over
# its stub in the glue part, which is the switching of its outputs into the units of that part.
# The glue likewise adds what it gives in each part over the glue part, for the loads of the units
# held in full there.
def combine(by_part):
    base = by_part[0]
    combined = {unit: dict(figures) if unit == "glue" else {kind: 0.0 for kind in figures}
                for unit, figures in base.items()}
    for name, part in zip(parts[1:], by_part[1:]):
        members = set(name.split("_"))
        if set(part) != set(base):
            fail("part %s does not hold the units of the glue part" % name)
        for unit, figures in part.items():
            full = unit != "glue" and module_of(unit) in members
            for kind, value in figures.items():
                combined[unit][kind] += value if full else value - base[unit][kind]
    return combined


def owned(name, unit):
    return module_of(unit) in name.split("_") if unit != "glue" else name == "glue"


units = {workload: {} for workload in WORKLOADS}
logs = {workload: [] for workload in WORKLOADS}
for workload in WORKLOADS:
    duty = sleep_duty("%s/%s.activity" % (out, workload))
    by_part = []
    for label, pattern in results():
        macros = set()
        with open(pattern % (workload + ".macros")) as listing:
            for line in listing:
                fields = line.split()
                if len(fields) != 2:
                    fail("%s: unparsed line: %s" % (pattern % (workload + ".macros"), line.strip()))
                name = fields[0].replace("\\", "")
                macros.add("%s/%s" % (label, name) if label else name)
        entries = load(pattern % (workload + ".instances.json"))
        if label:
            entries = nest(label, entries)
        if parts:
            by_part.append(split(entries, macros, duty))
        else:
            units[workload].update(split(entries, macros, duty))
        logs[workload].append(pattern % (workload + ".power.log"))
    if parts:
        units[workload] = combine(by_part)

# Pins per unit by the origin of their activity. Register and macro outputs must come from the
# trace, and no pin may be left to a default.
for workload in WORKLOADS:
    rows = {}
    for index, log in enumerate(logs[workload]):
        for (unit, group), row in annotation(log).items():
            if parts and not owned(parts[index], unit):
                if row["unknown"] + row["other"]:
                    fail("%s: %d outputs of the stub of %s have no activity" % (workload, row["unknown"] + row["other"], unit))
                continue
            rows[(unit, group)] = row
    print("%s, cell outputs by the origin of their activity" % workload)
    print("  %-10s %-8s" % ("unit", "pins") + "".join("%11s" % origin for origin in ORIGINS + ("other",)))
    for (unit, group), row in sorted(rows.items()):
        print("  %-10s %-8s" % (unit, group) + "".join("%11d" % row[origin] for origin in ORIGINS + ("other",)))
        untraced = row["propagated"] + row["clock"] + row["constant"] + row["unknown"] + row["other"]
        if group != "logic" and untraced:
            fail("%s: %d %s outputs of %s are not annotated from the trace" % (workload, untraced, group, unit))
        if row["unknown"] + row["other"]:
            fail("%s: %d outputs of %s have no activity from the trace or from propagation" %
                 (workload, row["unknown"] + row["other"], unit))

print("\n%-10s %12s %12s %12s %12s %12s" % ("unit", "full mW", "closed mW", "leak full mW", "leak closed mW",
                                            "ram of full"))
total = {workload: {"dynamic": 0.0, "leakage": 0.0, "ram": 0.0} for workload in WORKLOADS}
names = sorted(units["full"], key=lambda name: -units["full"][name]["dynamic"])
for name in names:
    full = units["full"][name]
    closed = units["closed"].get(name)
    if closed is None:
        fail("%s is missing from the closed-session report" % name)
    for workload in WORKLOADS:
        for kind in ("dynamic", "leakage", "ram"):
            total[workload][kind] += units[workload][name][kind]
    share = full["ram"] / full["dynamic"] if full["dynamic"] else 0.0
    print("%-10s %12.3f %12.4f %12.3f %12.3f %11.1f%%" % (name, 1e3 * full["dynamic"], 1e3 * closed["dynamic"],
                                                          1e3 * full["leakage"], 1e3 * closed["leakage"],
                                                          100 * share))
full, closed = total["full"], total["closed"]
print("%-10s %12.3f %12.4f %12.3f %12.3f %11.1f%%" % ("sum" if alone else "block", 1e3 * full["dynamic"], 1e3 * closed["dynamic"],
                                                      1e3 * full["leakage"], 1e3 * closed["leakage"],
                                                      100 * full["ram"] / full["dynamic"]))

ratio = closed["dynamic"] / full["dynamic"]
if alone:
    print("\nsession closed over full load, dynamic, units alone without the glue and the nets between "
          "them: %.2f%%" % (100 * ratio))
    sys.exit(0)
print("\nsession closed over full load, dynamic: %.2f%% (requirement: at most %d%%) %s" %
      (100 * ratio, 100 * LIMIT, "met" if ratio <= LIMIT else "not met"))
sys.exit(0 if ratio <= LIMIT else 1)
